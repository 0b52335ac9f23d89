// Trigger classifier build parameters, formats, item map, registers and unit interfaces
package bae_classifier_pkg;

  // Not every unit or build uses every constant of the package
  /* verilator lint_off UNUSEDPARAM */

  // Build selection, matching the autoencoder build whose link it reads.
  // BAE_CLASSIFIER_TREES sets fewer trees for the layout at reduced size.
`ifdef BAE_CLASSIFIER_TREES
  localparam int unsigned TREES = `BAE_CLASSIFIER_TREES;
`elsif BAE_SMALL
  localparam int unsigned TREES = 16;
`else
  localparam int unsigned TREES = 32;
`endif
  localparam int unsigned FEATURES = bae_pkg::LATENTS;
  localparam int unsigned DEPTH = 3;
  localparam int unsigned NODES = 2 ** DEPTH - 1;
  localparam int unsigned LEAVES = 2 ** DEPTH;
  localparam int unsigned BANKS = 2;

  // Number formats
  localparam int unsigned FEATURE_W = bae_pkg::LATENT_W;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned THRESHOLD_W = 8;
  localparam int unsigned LEAF_W = 8;
  localparam int unsigned SCORE_W = 16;
  localparam int unsigned COUNTER_W = 16;
  localparam int unsigned LEAF_INDEX_W = DEPTH;

  typedef logic signed [FEATURE_W-1:0] bae_feature_t;
  typedef logic [INDEX_W-1:0] bae_feature_index_t;
  typedef logic signed [THRESHOLD_W-1:0] bae_node_threshold_t;
  typedef logic signed [LEAF_W-1:0] bae_leaf_t;
  typedef logic signed [SCORE_W-1:0] bae_score_t;
  typedef logic [LEAF_INDEX_W-1:0] bae_leaf_index_t;

  // Schedule. W is the cycle in which word 7 of a frame is at the port.
  localparam int unsigned LAST_WORD = bae_pkg::WORDS_PER_FRAME - 1;
  localparam int unsigned DECISION_LATENCY = 5;
  localparam int unsigned START_TO_DECISION = LAST_WORD + DECISION_LATENCY;
  // Level l of every tree compares in W + ROOT_STAGE + l, and the score and
  // trigger are computed in W + SCORE_STAGE
  localparam int unsigned ROOT_STAGE = 1;
  localparam int unsigned SCORE_STAGE = ROOT_STAGE + DEPTH;
  localparam int unsigned TOKEN_SLOTS = START_TO_DECISION - 3;
  localparam int unsigned WORD_INDEX_W = bae_pkg::PHASE_W;

  // Frame layout on the link, in bits from the start of the frame string
  localparam int unsigned FRAME_BANK_BIT = 4;
  localparam int unsigned FRAME_LANE_ERROR_BIT = 5;
  localparam int unsigned FRAME_COUNTER_BIT = 8;
  localparam int unsigned FRAME_FEATURE_BIT = 24;
  localparam int unsigned FRAME_CRC_BIT = bae_pkg::FRAME_BITS - 8;

  // Node n of a tree has children 2n+1 (left) and 2n+2 (right)
  typedef struct packed {
    bae_feature_index_t  index;
    bae_node_threshold_t threshold;
  } bae_node_t;

  typedef struct packed {
    bae_node_t [NODES-1:0]  node;
    bae_leaf_t [LEAVES-1:0] leaf;
  } bae_tree_t;

  // Voted contents of one bank, as the evaluator and score unit read them
  typedef struct packed {
    bae_tree_t [TREES-1:0] tree;
    bae_score_t            bias;
    bae_score_t            threshold;
  } bae_tree_bank_t;

  // Bank items: per tree, the index and threshold of each node, then its
  // leaves, and after the last tree the bias and decision threshold, low byte
  // first
  localparam int unsigned TREE_ITEMS = 2 * NODES + LEAVES;
  localparam int unsigned TREE_LEAF_ITEM = 2 * NODES;
  localparam int unsigned ITEM_BIAS_LOW = TREES * TREE_ITEMS;
  localparam int unsigned ITEM_BIAS_HIGH = ITEM_BIAS_LOW + 1;
  localparam int unsigned ITEM_THRESHOLD_LOW = ITEM_BIAS_LOW + 2;
  localparam int unsigned ITEM_THRESHOLD_HIGH = ITEM_BIAS_LOW + 3;
  localparam int unsigned BANK_ITEMS = ITEM_BIAS_LOW + 4;
  localparam int unsigned BANK_ITEM_ADDR_W = 12;
  localparam int unsigned SCRUB_SEGMENTS = 32;
  localparam int unsigned SCRUB_SEGMENT_W = 5;
  localparam int unsigned ITEMS_PER_SCRUB_SEGMENT = (BANK_ITEMS + SCRUB_SEGMENTS - 1) / SCRUB_SEGMENTS;

  typedef logic [BANK_ITEM_ADDR_W-1:0] bae_tree_item_t;

  // Item write from the register file, already checked against the banks in use
  typedef struct packed {
    logic           valid;
    logic           bank;
    bae_tree_item_t item;
    logic [7:0]     data;
  } bae_tree_write_t;

  // Decision at the port, all zero in a cycle without a decision
  typedef struct packed {
    logic                 valid;
    logic                 trigger;
    logic                 error;
    logic                 lane_error;
    logic                 bank;
    bae_score_t           score;
    logic [COUNTER_W-1:0] counter;
  } bae_decision_t;

  // Receiver to sequencer: the frame whose last cycle was the previous one.
  // last_word is the word index of that cycle, 7 for a complete frame and k
  // for a frame cut where its word k was due.
  typedef struct packed {
    logic                    valid;
    logic                    cut;
    logic [WORD_INDEX_W-1:0] last_word;
    logic                    bank;
    logic                    sync_error;
  } bae_frame_end_t;

  // Receiver state that the bank-in-use rule reads
  typedef struct packed {
    logic active;
    logic bank;
  } bae_receiving_t;

  // Frame contents, valid in the cycle after word 7 (stage node_load)
  typedef struct packed {
    bae_feature_t [FEATURES-1:0] feature;
    logic [COUNTER_W-1:0]        counter;
    logic                        lane_error;
    logic                        crc_ok;
  } bae_frame_data_t;

  // Per-frame token of the sequencer
  typedef struct packed {
    logic valid;
    logic bank;
    logic sync_error;
    logic crc_error;
    logic cut;
  } bae_token_t;

  // Load strobes and bank of each datapath stage, for complete frames only:
  // one per tree level, root first, then the score stage
  typedef struct packed {
    logic [DEPTH-1:0] level_load;
    logic [DEPTH-1:0] level_bank;
    logic             score_load;
    logic             score_bank;
  } bae_stage_t;

  // Register file
  localparam int unsigned REGISTER_ADDR_W = bae_pkg::REG_ADDR_W;
  localparam logic [7:0] CLASSIFIER_ID = 8'hBC;
  localparam logic [7:0] CLASSIFIER_VERSION = 8'h10;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0001;
  localparam logic [15:0] ADDR_BUILD_FEATURES = 16'h0002;
  localparam logic [15:0] ADDR_BUILD_TREES = 16'h0003;
  localparam logic [15:0] ADDR_BUILD_DEPTH = 16'h0004;
  localparam logic [15:0] ADDR_BUILD_LATENCY = 16'h0005;
  localparam logic [15:0] ADDR_CONTROL = 16'h0010;
  localparam logic [15:0] ADDR_STATUS = 16'h0011;
  localparam logic [15:0] ADDR_STICKY = 16'h0012;
  localparam logic [15:0] ADDR_CLEAR = 16'h0013;
  localparam logic [15:0] ADDR_FRAMES = 16'h0020;
  localparam logic [15:0] ADDR_TRIGGERS = 16'h0024;
  localparam logic [15:0] ADDR_ERROR_FRAMES = 16'h0030;
  localparam logic [15:0] ADDR_STRAY_WORDS = 16'h0032;
  localparam logic [15:0] ADDR_UPSETS = 16'h0034;
  localparam logic [15:0] ADDR_BANK0_BASE = 16'h1000;
  localparam logic [15:0] ADDR_BANK1_BASE = 16'h2000;

  localparam int unsigned CONTROL_TRIGGER_ENABLE = 0;
  localparam int unsigned STATUS_LATEST_BANK = 0;
  localparam int unsigned STATUS_BANK0_IN_USE = 1;
  localparam int unsigned STATUS_BANK1_IN_USE = 2;
  localparam int unsigned FLAG_WRITE_REFUSED = 0;
  localparam int unsigned FLAG_SYNC_ERROR = 1;
  localparam int unsigned FLAG_CRC_ERROR = 2;
  localparam int unsigned FLAG_CUT_FRAME = 3;
  localparam int unsigned FLAGS = 4;
  localparam int unsigned CLEAR_COUNTERS = 0;
  localparam int unsigned CLEAR_UPSETS = 1;

  // Status that units report to the register file
  typedef struct packed {
    logic             latest_bank;
    logic [BANKS-1:0] bank_in_use;
  } bae_classifier_status_t;

  // One-cycle events that advance counters or set sticky flags
  typedef struct packed {
    logic decided;
    logic trigger;
    logic error_frame;
    logic sync_error;
    logic crc_error;
    logic cut;
    logic stray;
    logic upset;
  } bae_classifier_events_t;

  // Configuration held in the register file
  typedef struct packed {logic trigger_enable;} bae_classifier_config_t;

  // Item map, for elaboration-time use
  function automatic int unsigned item_node_index(input int unsigned tree, input int unsigned node);
    return tree * TREE_ITEMS + 2 * node;
  endfunction

  function automatic int unsigned item_node_threshold(input int unsigned tree,
                                                      input int unsigned node);
    return tree * TREE_ITEMS + 2 * node + 1;
  endfunction

  function automatic int unsigned item_leaf(input int unsigned tree, input int unsigned leaf);
    return tree * TREE_ITEMS + TREE_LEAF_ITEM + leaf;
  endfunction

  // Bits an item stores, 4 for a feature index and 8 for the others
  function automatic int unsigned item_width(input int unsigned item);
    if (item < ITEM_BIAS_LOW && item % TREE_ITEMS < TREE_LEAF_ITEM && item % 2 == 0) begin
      return INDEX_W;
    end
    return 8;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
