// Baelo-AE build parameters, formats, schedule and shared types
package bae_pkg;

  // Build selection
`ifdef BAE_SMALL
  localparam int unsigned MAP_W = 4;
  localparam int unsigned MAP_H = 4;
  localparam int unsigned FILTERS = 4;
  localparam int unsigned LATENTS = 8;
`else
  localparam int unsigned MAP_W = 8;
  localparam int unsigned MAP_H = 6;
  localparam int unsigned FILTERS = 8;
  localparam int unsigned LATENTS = 16;
`endif

  // Map and lanes
  localparam int unsigned CHANNELS = MAP_W * MAP_H;
  localparam int unsigned CHANNELS_PER_LANE = 16;
  localparam int unsigned LANES = CHANNELS / CHANNELS_PER_LANE;
  localparam int unsigned WORDS_PER_FRAME = 8;
  localparam int unsigned CHANNELS_PER_WORD = 2;
  localparam int unsigned LANE_WORD_W = 32;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned PHASE_W = 3;

  // Convolution and dense geometry
  localparam int unsigned CONV_W = MAP_W / 2;
  localparam int unsigned CONV_H = MAP_H / 2;
  localparam int unsigned POSITIONS = CONV_W * CONV_H;
  localparam int unsigned TAPS = 9;
  localparam int unsigned CONV_OUTPUTS = FILTERS * POSITIONS;
  localparam int unsigned CONV_PER_CYCLE = CONV_OUTPUTS / WORDS_PER_FRAME;
  localparam int unsigned DENSE_WEIGHTS = LATENTS * CONV_OUTPUTS;

  // Number formats
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned CALIB_W = 3;
  localparam int unsigned ACT_W = 8;
  localparam int unsigned WEIGHT_W = 6;
  localparam int unsigned PRODUCT_W = ACT_W + WEIGHT_W;
  localparam int unsigned CONV_ACC_W = 18;
  localparam int unsigned DENSE_ACC_W = 21;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned LATENT_W = 8;

  typedef logic [SAMPLE_W-1:0] bae_sample_t;
  typedef logic [CALIB_W-1:0] bae_calib_t;
  typedef logic [ACT_W-1:0] bae_act_t;
  typedef logic signed [WEIGHT_W-1:0] bae_weight_t;
  typedef logic signed [PRODUCT_W-1:0] bae_product_t;
  typedef logic signed [CONV_ACC_W-1:0] bae_conv_acc_t;
  typedef logic signed [DENSE_ACC_W-1:0] bae_dense_acc_t;
  typedef logic [SHIFT_W-1:0] bae_shift_t;
  typedef logic signed [LATENT_W-1:0] bae_latent_t;

  // Weight bank items
  localparam int unsigned ITEM_W = WEIGHT_W;
  localparam int unsigned ITEM_CALIB_BASE = 0;
  localparam int unsigned ITEM_CONV_BASE = CHANNELS;
  localparam int unsigned ITEM_DENSE_BASE = ITEM_CONV_BASE + FILTERS * TAPS;
  localparam int unsigned ITEM_CONV_SHIFT = ITEM_DENSE_BASE + DENSE_WEIGHTS;
  localparam int unsigned ITEM_DENSE_SHIFT = ITEM_CONV_SHIFT + 1;
  localparam int unsigned ITEMS = ITEM_DENSE_SHIFT + 1;
  localparam int unsigned ITEM_ADDR_W = 12;
  localparam int unsigned SEGMENTS = 32;
  localparam int unsigned SEGMENT_W = 5;
  localparam int unsigned ITEMS_PER_SEGMENT = (ITEMS + SEGMENTS - 1) / SEGMENTS;

  typedef logic [ITEM_W-1:0] bae_item_t;
  typedef logic [ITEM_ADDR_W-1:0] bae_item_addr_t;

  typedef enum logic [1:0] {
    ITEM_KIND_CALIB,
    ITEM_KIND_WEIGHT,
    ITEM_KIND_SHIFT,
    ITEM_KIND_NONE
  } bae_item_kind_e;

  // Voted contents of one bank, in the layout the datapath reads
  typedef struct packed {
    bae_calib_t [CHANNELS-1:0] calib;
    bae_weight_t [FILTERS-1:0][TAPS-1:0] conv;
    bae_weight_t [LATENTS-1:0][CONV_OUTPUTS-1:0] dense;
    bae_shift_t conv_shift;
    bae_shift_t dense_shift;
  } bae_bank_t;

  // Calibration shifts of one bank, all that input capture reads
  typedef bae_calib_t [CHANNELS-1:0] bae_bank_calib_t;

  // Bank fields the MAC array reads
  typedef struct packed {
    bae_weight_t [FILTERS-1:0][TAPS-1:0] conv;
    bae_weight_t [LATENTS-1:0][CONV_OUTPUTS-1:0] dense;
    bae_shift_t conv_shift;
    bae_shift_t dense_shift;
  } bae_mac_bank_t;

  typedef bae_mac_bank_t [1:0] bae_mac_banks_t;

  // Item write from the register file, already checked against the bank in use
  typedef struct packed {
    logic valid;
    logic bank;
    bae_item_addr_t item;
    bae_item_t data;
  } bae_item_write_t;

  // Lane word fields
  localparam logic [3:0] HEADER_START = 4'b1010;
  localparam logic [3:0] HEADER_NEXT = 4'b0101;
  localparam int unsigned LOCK_HEADERS = 16;
  localparam int unsigned UNLOCK_HEADERS = 4;
  localparam int unsigned UNLOCK_FRAMES = 4;

  typedef enum logic [1:0] {
    LANE_HUNT   = 2'b01,
    LANE_LOCKED = 2'b10
  } bae_lane_state_e;

  // Lane state as it will be in the next cycle, so the sequencer can register
  // its decisions: locked, and the word index the aligned register will hold
  typedef struct packed {
    logic locked;
    logic [PHASE_W-1:0] word;
  } bae_lane_status_t;

  // Sequencer state seen by every stage
  localparam int unsigned RECORDS = 7;

  typedef enum logic [1:0] {
    SEQ_ACQUIRE = 2'b01,
    SEQ_RUN = 2'b10
  } bae_seq_state_e;

  typedef struct packed {
    logic valid;
    logic bank;
    logic frame_zero;
  } bae_record_t;

  // records[n] belongs to the frame whose phase 0 was n frame slots ago
  typedef struct packed {
    logic run;
    logic [PHASE_W-1:0] phase;
    bae_record_t [RECORDS-1:0] records;
  } bae_seq_t;

  // View in reset: ACQUIRE, phase 0, no valid record
  localparam bae_seq_t SEQ_RESET_VIEW = '0;

  // Schedule, in cycles after the frame's phase 0 (word 0 of the latest lane aligned)
  localparam int unsigned LATENCY = 40;
  localparam int unsigned LAST_WORD_TO_PHASE0 = 5;
  localparam int unsigned CAPTURE_START = 1;
  localparam int unsigned OPERAND_START = 9;
  localparam int unsigned CONV_ISSUE_START = 9;
  localparam int unsigned CONV_RESULT_START = 12;
  localparam int unsigned DENSE_ISSUE_START = 12;
  localparam int unsigned DENSE_ACC_START = 15;
  localparam int unsigned LATENT_READY = 30;
  localparam int unsigned FRAME_READY = 31;
  localparam int unsigned OUTPUT_START = LATENCY + LAST_WORD_TO_PHASE0;
  localparam int unsigned IN_USE_CYCLES = 24;

  // Output link
  localparam int unsigned LINK_W = 4 + LATENTS;
  localparam int unsigned FRAME_BITS = 32 + LATENT_W * LATENTS;
  localparam logic [3:0] FRAME_SYNC = 4'b1010;
  localparam logic [3:0] IDLE_SYNC = 4'b0101;
  localparam logic [LINK_W-1:0] IDLE_WORD = {IDLE_SYNC, {LATENTS{1'b0}}};
  localparam logic [7:0] CRC_POLY = 8'h07;

  typedef logic [LINK_W-1:0] bae_link_word_t;

  typedef struct packed {
    logic [3:0] sync;
    logic bank;
    logic lane_error;
    logic [1:0] reserved;
  } bae_frame_header_t;

  // Fast commands
  localparam logic [7:0] FCMD_IDLE = 8'h5A;
  localparam logic [7:0] FCMD_RESET = 8'h81;
  localparam logic [7:0] FCMD_RESYNC = 8'h37;
  localparam logic [7:0] FCMD_FRAME_ZERO = 8'hEC;
  localparam int unsigned FCMD_LOCK_WORDS = 4;
  localparam int unsigned FCMD_UNLOCK_WORDS = 8;
  localparam int unsigned FCMD_EFFECT_DELAY = 4;
  localparam int unsigned FAST_RESET_CYCLES = 16;

  typedef struct packed {
    logic reset;
    logic resync;
    logic frame_zero;
  } bae_fcmd_t;

  // Register file
  localparam int unsigned REG_ADDR_W = 16;
  localparam logic [7:0] ID_VALUE = 8'hBA;
  localparam logic [7:0] VERSION_VALUE = 8'h10;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0001;
  localparam logic [15:0] REG_BUILD_LANES = 16'h0002;
  localparam logic [15:0] REG_BUILD_LATENTS = 16'h0003;
  localparam logic [15:0] REG_CONTROL = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0011;
  localparam logic [15:0] REG_STICKY = 16'h0012;
  localparam logic [15:0] REG_LANE_ENABLE = 16'h0013;
  localparam logic [15:0] REG_LANE_LOCK = 16'h0014;
  localparam logic [15:0] REG_LANE_DESKEW = 16'h0015;
  localparam logic [15:0] REG_LANE_BASE = 16'h0020;
  localparam int unsigned REG_LANE_STRIDE = 4;
  localparam logic [15:0] REG_FCMD_ERRORS = 16'h0030;
  localparam logic [15:0] REG_UPSETS = 16'h0032;
  localparam logic [15:0] REG_BANK0_BASE = 16'h1000;
  localparam logic [15:0] REG_BANK1_BASE = 16'h2000;

  localparam int unsigned CONTROL_SWAP = 0;
  localparam int unsigned CONTROL_CLEAR_COUNTERS = 1;
  localparam int unsigned CONTROL_CLEAR_UPSETS = 2;
  localparam int unsigned STICKY_WRITE_REFUSED = 0;
  localparam int unsigned STICKY_LANE_ERROR = 1;
  localparam int unsigned STICKY_LANE_LOSS = 2;
  localparam int unsigned STICKY_FCMD_INVALID = 3;
  localparam int unsigned STICKY_REPHASE = 4;

  // Status that units report to the register file
  typedef struct packed {
    logic [LANES-1:0] lane_locked;
    logic [LANES-1:0] lane_deskew;
    logic seq_run;
    logic fcmd_locked;
    logic active_bank;
    logic swap_pending;
  } bae_status_t;

  // One-cycle events that advance counters or set sticky flags
  typedef struct packed {
    logic [LANES-1:0] lane_error;
    logic [LANES-1:0] lane_loss;
    logic fcmd_invalid;
    logic rephase;
    logic upset;
  } bae_events_t;

  // Configuration held in the register file
  typedef struct packed {logic [LANES-1:0] lane_enable;} bae_config_t;

  // Helpers
  function automatic logic [7:0] crc8_update(input logic [7:0] crc, input logic bit_in);
    logic feedback;
    feedback = crc[7] ^ bit_in;
    return {crc[6:0], 1'b0} ^ (feedback ? CRC_POLY : 8'h00);
  endfunction

  function automatic bae_item_kind_e item_kind(input bae_item_addr_t item);
    if (item < ITEM_ADDR_W'(ITEM_CONV_BASE)) return ITEM_KIND_CALIB;
    if (item < ITEM_ADDR_W'(ITEM_CONV_SHIFT)) return ITEM_KIND_WEIGHT;
    if (item < ITEM_ADDR_W'(ITEMS)) return ITEM_KIND_SHIFT;
    return ITEM_KIND_NONE;
  endfunction

  // Item value as stored, upper bits cleared for narrow items
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bae_item_t item_mask(input bae_item_addr_t item, input logic [7:0] data);
    bae_item_kind_e kind;
    kind = item_kind(item);
    case (kind)
      ITEM_KIND_CALIB: return bae_item_t'(data[CALIB_W-1:0]);
      ITEM_KIND_WEIGHT: return data[ITEM_W-1:0];
      ITEM_KIND_SHIFT: return bae_item_t'(data[SHIFT_W-1:0]);
      default: return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte read back for an item, weights sign-extended
  function automatic logic [7:0] item_readback(input bae_item_addr_t item, input bae_item_t value);
    if (item_kind(item) == ITEM_KIND_WEIGHT) return {{(8 - ITEM_W) {value[ITEM_W-1]}}, value};
    if (item_kind(item) == ITEM_KIND_NONE) return 8'h00;
    return {{(8 - ITEM_W) {1'b0}}, value};
  endfunction

  // Both banks without the calibration shifts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bae_mac_banks_t mac_banks(input bae_bank_t [1:0] banks);
    for (int b = 0; b < 2; b++) begin
      mac_banks[b].conv = banks[b].conv;
      mac_banks[b].dense = banks[b].dense;
      mac_banks[b].conv_shift = banks[b].conv_shift;
      mac_banks[b].dense_shift = banks[b].dense_shift;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Units per group, as even as the load limit allows
  function automatic int unsigned group_size(input int unsigned count, input int unsigned loads,
                                             input int unsigned limit);
    int unsigned most;
    int unsigned groups;
    most   = (limit / loads > 0) ? limit / loads : 1;
    groups = (count + most - 1) / most;
    return (count + groups - 1) / groups;
  endfunction

  // Units in group index, of which only the last may be short
  function automatic int unsigned group_count(input int unsigned index, input int unsigned size,
                                              input int unsigned count);
    return (count - index * size < size) ? count - index * size : size;
  endfunction

  // Record of the frame a stage works on, for a stage that takes 8 cycles
  // starting START cycles after the frame's phase 0. Both helpers take the
  // whole sequencer state and use only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bae_record_t stage_record(input bae_seq_t seq, input int unsigned start);
    int unsigned step;
    step = (int'(seq.phase) - int'(start % WORDS_PER_FRAME) + WORDS_PER_FRAME) % WORDS_PER_FRAME;
    return seq.records[(start+step)/WORDS_PER_FRAME];
  endfunction

  // Cycle of that stage within its frame, 0 to 7
  function automatic logic [PHASE_W-1:0] stage_step(input bae_seq_t seq, input int unsigned start);
    return PHASE_W'((int'(seq.phase) - int'(start % WORDS_PER_FRAME) + WORDS_PER_FRAME) % WORDS_PER_FRAME);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
