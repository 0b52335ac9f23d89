/* Baelo-AE register map, as seen over I2C. Define BAE_SMALL for the small build. */
#ifndef BAE_REGS_H
#define BAE_REGS_H

/* Build */
#ifdef BAE_SMALL
#define BAE_LANES 1u
#define BAE_CHANNELS 16u
#define BAE_FILTERS 4u
#define BAE_POSITIONS 4u
#define BAE_LATENTS 8u
#else
#define BAE_LANES 3u
#define BAE_CHANNELS 48u
#define BAE_FILTERS 8u
#define BAE_POSITIONS 12u
#define BAE_LATENTS 16u
#endif

#define BAE_TAPS 9u
#define BAE_CONV_OUTPUTS (BAE_FILTERS * BAE_POSITIONS)

/* Identification */
#define BAE_REG_ID 0x0000u
#define BAE_REG_VERSION 0x0001u
#define BAE_REG_BUILD_LANES 0x0002u
#define BAE_REG_BUILD_LATENTS 0x0003u

#define BAE_ID_VALUE 0xBAu
#define BAE_VERSION_VALUE 0x10u

/* Control and status */
#define BAE_REG_CONTROL 0x0010u
#define BAE_REG_STATUS 0x0011u
#define BAE_REG_STICKY 0x0012u
#define BAE_REG_LANE_ENABLE 0x0013u
#define BAE_REG_LANE_LOCK 0x0014u
#define BAE_REG_LANE_DESKEW 0x0015u

#define BAE_CONTROL_SWAP_BIT 0u
#define BAE_CONTROL_CLEAR_COUNTERS_BIT 1u
#define BAE_CONTROL_CLEAR_UPSETS_BIT 2u

#define BAE_STATUS_ACTIVE_BANK_BIT 0u
#define BAE_STATUS_SWAP_PENDING_BIT 1u
#define BAE_STATUS_SEQ_RUN_BIT 2u
#define BAE_STATUS_FCMD_LOCKED_BIT 3u

#define BAE_STICKY_WRITE_REFUSED_BIT 0u
#define BAE_STICKY_LANE_ERROR_BIT 1u
#define BAE_STICKY_LANE_LOSS_BIT 2u
#define BAE_STICKY_FCMD_INVALID_BIT 3u
#define BAE_STICKY_REPHASE_BIT 4u

/* Counters. Reading a low byte snapshots the high byte. */
#define BAE_REG_LANE_BASE 0x0020u
#define BAE_REG_LANE_STRIDE 4u
#define BAE_REG_LANE_ERRORS_LO(lane) (BAE_REG_LANE_BASE + BAE_REG_LANE_STRIDE * (lane))
#define BAE_REG_LANE_ERRORS_HI(lane) (BAE_REG_LANE_ERRORS_LO(lane) + 1u)
#define BAE_REG_LANE_LOSSES(lane) (BAE_REG_LANE_ERRORS_LO(lane) + 2u)

#define BAE_REG_FCMD_ERRORS_LO 0x0030u
#define BAE_REG_FCMD_ERRORS_HI 0x0031u
#define BAE_REG_UPSETS_LO 0x0032u
#define BAE_REG_UPSETS_HI 0x0033u

/* Weight bank windows, one item per byte */
#define BAE_REG_BANK0_BASE 0x1000u
#define BAE_REG_BANK1_BASE 0x2000u
#define BAE_REG_BANK_ITEM(bank, item) \
  (((bank) ? BAE_REG_BANK1_BASE : BAE_REG_BANK0_BASE) + (item))

/* Item layout of a bank */
#define BAE_ITEM_CALIB(channel) (channel)
#define BAE_ITEM_CONV_BASE BAE_CHANNELS
#define BAE_ITEM_CONV(filter, ky, kx) \
  (BAE_ITEM_CONV_BASE + BAE_TAPS * (filter) + 3u * (ky) + (kx))
#define BAE_ITEM_DENSE_BASE (BAE_ITEM_CONV_BASE + BAE_TAPS * BAE_FILTERS)
#define BAE_ITEM_DENSE(latent, output) \
  (BAE_ITEM_DENSE_BASE + BAE_CONV_OUTPUTS * (latent) + (output))
#define BAE_ITEM_CONV_SHIFT (BAE_ITEM_DENSE_BASE + BAE_CONV_OUTPUTS * BAE_LATENTS)
#define BAE_ITEM_DENSE_SHIFT (BAE_ITEM_CONV_SHIFT + 1u)
#define BAE_ITEMS (BAE_ITEM_DENSE_SHIFT + 1u)

#define BAE_CALIB_BITS 3u
#define BAE_WEIGHT_BITS 6u
#define BAE_SHIFT_BITS 5u

#endif
