/* Register header values, read by the I2C unit testbench through DPI */
#include <string.h>

#include "bae_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct header_entry {
  const char *name;
  unsigned value;
};

static const struct header_entry entries[] = {
    {"REG_ID", BAE_REG_ID},
    {"REG_VERSION", BAE_REG_VERSION},
    {"REG_BUILD_LANES", BAE_REG_BUILD_LANES},
    {"REG_BUILD_LATENTS", BAE_REG_BUILD_LATENTS},
    {"REG_CONTROL", BAE_REG_CONTROL},
    {"REG_STATUS", BAE_REG_STATUS},
    {"REG_STICKY", BAE_REG_STICKY},
    {"REG_LANE_ENABLE", BAE_REG_LANE_ENABLE},
    {"REG_LANE_LOCK", BAE_REG_LANE_LOCK},
    {"REG_LANE_DESKEW", BAE_REG_LANE_DESKEW},
    {"REG_LANE_BASE", BAE_REG_LANE_BASE},
    {"REG_LANE_STRIDE", BAE_REG_LANE_STRIDE},
    {"REG_FCMD_ERRORS_LO", BAE_REG_FCMD_ERRORS_LO},
    {"REG_FCMD_ERRORS_HI", BAE_REG_FCMD_ERRORS_HI},
    {"REG_UPSETS_LO", BAE_REG_UPSETS_LO},
    {"REG_UPSETS_HI", BAE_REG_UPSETS_HI},
    {"REG_BANK0_BASE", BAE_REG_BANK0_BASE},
    {"REG_BANK1_BASE", BAE_REG_BANK1_BASE},
    {"ID_VALUE", BAE_ID_VALUE},
    {"VERSION_VALUE", BAE_VERSION_VALUE},
    {"CONTROL_SWAP_BIT", BAE_CONTROL_SWAP_BIT},
    {"CONTROL_CLEAR_COUNTERS_BIT", BAE_CONTROL_CLEAR_COUNTERS_BIT},
    {"CONTROL_CLEAR_UPSETS_BIT", BAE_CONTROL_CLEAR_UPSETS_BIT},
    {"STATUS_ACTIVE_BANK_BIT", BAE_STATUS_ACTIVE_BANK_BIT},
    {"STATUS_SWAP_PENDING_BIT", BAE_STATUS_SWAP_PENDING_BIT},
    {"STATUS_SEQ_RUN_BIT", BAE_STATUS_SEQ_RUN_BIT},
    {"STATUS_FCMD_LOCKED_BIT", BAE_STATUS_FCMD_LOCKED_BIT},
    {"STICKY_WRITE_REFUSED_BIT", BAE_STICKY_WRITE_REFUSED_BIT},
    {"STICKY_LANE_ERROR_BIT", BAE_STICKY_LANE_ERROR_BIT},
    {"STICKY_LANE_LOSS_BIT", BAE_STICKY_LANE_LOSS_BIT},
    {"STICKY_FCMD_INVALID_BIT", BAE_STICKY_FCMD_INVALID_BIT},
    {"STICKY_REPHASE_BIT", BAE_STICKY_REPHASE_BIT},
    {"LANES", BAE_LANES},
    {"CHANNELS", BAE_CHANNELS},
    {"FILTERS", BAE_FILTERS},
    {"LATENTS", BAE_LATENTS},
    {"CONV_OUTPUTS", BAE_CONV_OUTPUTS},
    {"ITEM_CONV_BASE", BAE_ITEM_CONV_BASE},
    {"ITEM_DENSE_BASE", BAE_ITEM_DENSE_BASE},
    {"ITEM_CONV_SHIFT", BAE_ITEM_CONV_SHIFT},
    {"ITEM_DENSE_SHIFT", BAE_ITEM_DENSE_SHIFT},
    {"ITEMS", BAE_ITEMS},
    {"CALIB_BITS", BAE_CALIB_BITS},
    {"WEIGHT_BITS", BAE_WEIGHT_BITS},
    {"SHIFT_BITS", BAE_SHIFT_BITS},
};

/* -1 for a name the header does not define */
int bae_header_value(const char *name) {
  for (size_t i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) return (int)entries[i].value;
  }
  return -1;
}

int bae_header_lane(int lane, int offset) {
  switch (offset) {
    case 0: return (int)BAE_REG_LANE_ERRORS_LO(lane);
    case 1: return (int)BAE_REG_LANE_ERRORS_HI(lane);
    case 2: return (int)BAE_REG_LANE_LOSSES(lane);
    default: return -1;
  }
}

int bae_header_conv(int filter, int ky, int kx) {
  return (int)BAE_ITEM_CONV((unsigned)filter, (unsigned)ky, (unsigned)kx);
}

int bae_header_dense(int latent, int output_index) {
  return (int)BAE_ITEM_DENSE((unsigned)latent, (unsigned)output_index);
}

#ifdef __cplusplus
}
#endif
