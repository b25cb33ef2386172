package pho_regs_pkg;

  import pho_pkg::*;

  // bus
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;
  localparam logic [APB_DATA_W-1:0] REGS_ID = 32'h5048_4F54;

  // commit token lifetime, and so the latest edge a unit may load its active copy
  localparam int unsigned COMMIT_FLIGHT_CYCLES = 20;
  localparam int unsigned COMMIT_COUNT_W = $clog2(COMMIT_FLIGHT_CYCLES + 1);

  // register banks
  typedef enum logic [3:0] {
    BANK_NONE        = 4'd0,
    BANK_GLOBAL      = 4'd1,
    BANK_LANE        = 4'd2,
    BANK_GROUP       = 4'd3,
    BANK_MATCH       = 4'd4,
    BANK_LEVEL       = 4'd5,
    BANK_IO          = 4'd6,
    BANK_GROUP_MATCH = 4'd7,
    BANK_DICT        = 4'd8,
    BANK_CAPTURE     = 4'd9,
    BANK_PRBS        = 4'd10,
    BANK_XLINK       = 4'd11
  } pho_regs_bank_e;

  // address windows in bits 15:12, and the blocks of the first window in bits 11:8
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned WINDOW_LSB = 12;
  localparam int unsigned BLOCK_LSB = 8;

  typedef enum logic [WINDOW_W-1:0] {
    WINDOW_BASE        = 4'h0,
    WINDOW_MATCH       = 4'h1,
    WINDOW_LEVEL       = 4'h2,
    WINDOW_IO          = 4'h3,
    WINDOW_GROUP_MATCH = 4'h4,
    WINDOW_DICT        = 4'h5,
    WINDOW_CAPTURE     = 4'h6,
    WINDOW_PRBS        = 4'h7,
    WINDOW_XLINK       = 4'h8
  } pho_regs_window_e;

  typedef enum logic [WINDOW_W-1:0] {
    BLOCK_GLOBAL = 4'h0,
    BLOCK_LANE   = 4'h1,
    BLOCK_GROUP  = 4'h2
  } pho_regs_block_e;

  localparam int unsigned NUM_READ_BANKS = 1 << $bits(pho_regs_bank_e);
  localparam int unsigned FIRST_FREE_BANK = 32'(BANK_XLINK) + 1;
  localparam int unsigned BANK_INDEX_W = 6;
  localparam int unsigned BANK_WORD_W = 4;

  // word offsets in the global bank
  localparam logic [BANK_WORD_W-1:0] GLOBAL_ID = 4'd0;
  localparam logic [BANK_WORD_W-1:0] GLOBAL_BUILD = 4'd1;
  localparam logic [BANK_WORD_W-1:0] GLOBAL_CONTROL = 4'd2;
  localparam logic [BANK_WORD_W-1:0] GLOBAL_STATUS = 4'd3;
  localparam logic [BANK_WORD_W-1:0] GLOBAL_IRQ_STATUS = 4'd4;
  localparam logic [BANK_WORD_W-1:0] GLOBAL_IRQ_ENABLE = 4'd5;
  localparam logic [BANK_WORD_W-1:0] GLOBAL_SEQ_CONFIG = 4'd6;
  localparam int unsigned GLOBAL_WORDS = 7;

  // word offsets in a lane block
  localparam logic [BANK_WORD_W-1:0] LANE_CONFIG = 4'd0;
  localparam logic [BANK_WORD_W-1:0] LANE_STATUS = 4'd1;
  localparam int unsigned LANE_WORDS = 2;

  // word offsets in a group block
  localparam logic [BANK_WORD_W-1:0] GROUP_CONFIG = 4'd0;
  localparam logic [BANK_WORD_W-1:0] GROUP_MARKER_LO = 4'd1;
  localparam logic [BANK_WORD_W-1:0] GROUP_MARKER_HI = 4'd2;
  localparam logic [BANK_WORD_W-1:0] GROUP_MARKER_MASK_LO = 4'd3;
  localparam logic [BANK_WORD_W-1:0] GROUP_MARKER_MASK_HI = 4'd4;
  localparam logic [BANK_WORD_W-1:0] GROUP_MARKER_PERIOD = 4'd5;
  localparam logic [BANK_WORD_W-1:0] GROUP_STATUS = 4'd6;
  localparam logic [BANK_WORD_W-1:0] GROUP_EVENTS = 4'd7;
  localparam logic [BANK_WORD_W-1:0] GROUP_REALIGN = 4'd8;
  localparam logic [BANK_WORD_W-1:0] GROUP_SUPPRESSED_COUNT = 4'd9;
  localparam int unsigned GROUP_WORDS = 10;

  // word offsets in a lane matcher block
  localparam logic [BANK_WORD_W-1:0] MATCH_PATTERN_LO = 4'd0;
  localparam logic [BANK_WORD_W-1:0] MATCH_PATTERN_HI = 4'd1;
  localparam logic [BANK_WORD_W-1:0] MATCH_MASK_LO = 4'd2;
  localparam logic [BANK_WORD_W-1:0] MATCH_MASK_HI = 4'd3;
  localparam logic [BANK_WORD_W-1:0] MATCH_CONFIG = 4'd4;
  localparam logic [BANK_WORD_W-1:0] MATCH_HIT_COUNT = 4'd5;
  localparam int unsigned MATCH_WORDS = 6;

  // word offsets in the dictionary block
  localparam logic [BANK_WORD_W-1:0] DICT_COMMAND = 4'd0;
  localparam logic [BANK_WORD_W-1:0] DICT_TABLE = 4'd1;
  localparam logic [BANK_WORD_W-1:0] DICT_PATTERN_LO = 4'd2;
  localparam logic [BANK_WORD_W-1:0] DICT_PATTERN_HI = 4'd3;
  localparam logic [BANK_WORD_W-1:0] DICT_ID = 4'd4;
  localparam logic [BANK_WORD_W-1:0] DICT_STATUS = 4'd5;
  localparam logic [BANK_WORD_W-1:0] DICT_SEARCH = 4'd6;
  localparam logic [BANK_WORD_W-1:0] DICT_POSITION = 4'd7;
  localparam logic [BANK_WORD_W-1:0] DICT_HIT_COUNT0 = 4'd8;
  localparam int unsigned DICT_WORDS = 32'(DICT_HIT_COUNT0) + NUM_DICT_PORTS;

  // word offsets in the capture block
  localparam logic [BANK_WORD_W-1:0] CAPTURE_CONFIG = 4'd0;
  localparam logic [BANK_WORD_W-1:0] CAPTURE_PRETRIGGER_DEPTH = 4'd1;
  localparam logic [BANK_WORD_W-1:0] CAPTURE_DMA_BASE_LO = 4'd2;
  localparam logic [BANK_WORD_W-1:0] CAPTURE_DMA_BASE_HI = 4'd3;
  localparam logic [BANK_WORD_W-1:0] CAPTURE_STATUS = 4'd4;
  localparam logic [BANK_WORD_W-1:0] CAPTURE_DMA_ERROR_COUNT = 4'd5;
  localparam int unsigned CAPTURE_WORDS = 6;

  // word offsets in a PRBS checker block
  localparam logic [BANK_WORD_W-1:0] PRBS_CONFIG = 4'd0;
  localparam logic [BANK_WORD_W-1:0] PRBS_COMMAND = 4'd1;
  localparam logic [BANK_WORD_W-1:0] PRBS_STATUS = 4'd2;
  localparam logic [BANK_WORD_W-1:0] PRBS_EVENTS = 4'd3;
  localparam logic [BANK_WORD_W-1:0] PRBS_BITS_LO = 4'd4;
  localparam logic [BANK_WORD_W-1:0] PRBS_BITS_HI = 4'd5;
  localparam logic [BANK_WORD_W-1:0] PRBS_ERRORS_LO = 4'd6;
  localparam logic [BANK_WORD_W-1:0] PRBS_ERRORS_HI = 4'd7;
  localparam logic [BANK_WORD_W-1:0] PRBS_LOSS_COUNT = 4'd8;
  localparam int unsigned PRBS_WORDS = 9;

  // word offsets in the link block, the last eight two registers per receive link
  localparam logic [BANK_WORD_W-1:0] XLINK_SYNC = 4'd0;
  localparam logic [BANK_WORD_W-1:0] XLINK_LATENCY = 4'd1;
  localparam logic [BANK_WORD_W-1:0] XLINK_RX_ENABLE = 4'd2;
  localparam logic [BANK_WORD_W-1:0] XLINK_STATUS = 4'd3;
  localparam logic [BANK_WORD_W-1:0] XLINK_EVENTS = 4'd4;
  localparam logic [BANK_WORD_W-1:0] XLINK_COMMAND = 4'd5;
  localparam logic [BANK_WORD_W-1:0] XLINK_DROP_COUNT0 = 4'd8;
  localparam logic [BANK_WORD_W-1:0] XLINK_AGES0 = 4'd12;
  localparam int unsigned XLINK_WORDS = 16;

  // polynomial codes from here up are refused
  localparam int unsigned PRBS_POLYNOMIAL_W = $bits(pho_prbs_sequence_e);
  localparam logic [PRBS_POLYNOMIAL_W-1:0] PRBS_POLYNOMIAL_LIMIT = 3'd6;

  // the DMA base must be aligned to this many bytes
  localparam int unsigned DMA_BASE_ALIGN_W = 8;

  // word offsets in a sequencer level block
  localparam logic [BANK_WORD_W-1:0] LEVEL_SELECT0 = 4'd0;
  localparam logic [BANK_WORD_W-1:0] LEVEL_TRUTH_TABLE = 4'd4;
  localparam logic [BANK_WORD_W-1:0] LEVEL_COUNT = 4'd5;
  localparam logic [BANK_WORD_W-1:0] LEVEL_MIN_DISTANCE = 4'd6;
  localparam logic [BANK_WORD_W-1:0] LEVEL_MAX_DISTANCE = 4'd7;
  localparam logic [BANK_WORD_W-1:0] LEVEL_TIMEOUT = 4'd8;
  localparam logic [BANK_WORD_W-1:0] LEVEL_CONFIG = 4'd9;
  localparam int unsigned LEVEL_WORDS = 10;

  // word offsets in the trigger output block
  localparam logic [BANK_WORD_W-1:0] IO_TRIG_OUT_CONFIG0 = 4'd0;
  localparam logic [BANK_WORD_W-1:0] IO_XTRIG_CONFIG0 = 4'd4;
  localparam int unsigned IO_WORDS = NUM_TRIG_OUT + NUM_XTRIG;

  // one register access, decoded
  typedef struct packed {
    pho_regs_bank_e          bank;
    logic [BANK_INDEX_W-1:0] index;
    logic [BANK_WORD_W-1:0]  offset;
  } pho_regs_select_t;

  // register write, valid in the completion cycle of the transfer
  typedef struct packed {
    logic                  valid;
    pho_regs_select_t      select;
    logic [APB_DATA_W-1:0] data;
  } pho_regs_write_t;

  // register layouts
  typedef struct packed {
    logic [21:0]             reserved;
    logic                    capture_en;
    logic                    dict_en;
    logic [2:0]              reserved_lanes;
    logic [LANE_COUNT_W-1:0] num_lanes;
  } pho_regs_build_t;

  typedef struct packed {
    logic [25:0] reserved;
    logic        clear_suppressed_counters;
    logic        clear_hit_counters;
    logic        commit;
    logic        rearm;
    logic        disarm;
    logic        arm;
  } pho_regs_control_t;

  typedef struct packed {
    logic [20:0]            reserved_high;
    logic [LEVEL_IDX_W-1:0] level;
    logic [4:0]             reserved_low;
    logic                   commit_busy;
    logic                   stopped;
    logic                   armed;
  } pho_regs_status_t;

  typedef struct packed {
    logic                    link_drop;
    logic                    sync_error;
    logic                    segment_done;
    logic                    prbs_loss;
    logic                    drain_error;
    logic                    drain_done;
    logic                    dict_done;
    logic                    seq_stopped;
    logic [NUM_GROUPS-1:0]   group_error;
    logic [NUM_GROUPS-1:0]   group_loss;
    logic [NUM_TRIG_OUT-1:0] trigger;
  } pho_regs_irq_t;

  typedef struct packed {
    logic [22:0]            reserved_high;
    logic continuous;
    logic [4:0]             reserved_low;
    logic [LEVEL_IDX_W-1:0] final_level;
  } pho_regs_seq_config_t;

  typedef struct packed {
    logic [15:0]             reserved_high;
    logic [DOWN_LIMIT_W-1:0] down_limit;
    logic [5:0]              reserved_low;
    logic                    msb_first;
    logic                    invert;
  } pho_regs_lane_config_t;

  typedef struct packed {
    logic [14:0]       reserved_high;
    logic              down;
    logic [5:0]        reserved_low;
    logic [SKEW_W-1:0] skew;
  } pho_regs_lane_status_t;

  typedef struct packed {
    logic [8:0]               reserved_len;
    logic [PATTERN_LEN_W-1:0] marker_len;
    logic [2:0]               reserved_count;
    logic [LANE_COUNT_W-1:0]  lane_count;
    logic [LANE_IDX_W-1:0]    first_lane;
    logic [1:0]               reserved_low;
    logic                     auto_realign;
    logic                     enable;
  } pho_regs_group_config_t;

  typedef struct packed {
    logic [11:0]           reserved_high;
    logic [LANE_IDX_W-1:0] ref_lane;
    logic [2:0]            reserved_phase;
    logic [OFFSET_W-1:0]   byte_phase;
    logic [5:0]            reserved_low;
    pho_align_state_e      state;
  } pho_regs_group_status_t;

  typedef struct packed {
    logic [27:0] reserved;
    logic        overlap_refused;
    logic        period_refused;
    logic        align_error;
    logic        loss;
  } pho_regs_group_events_t;

  // the group field is reserved in the lane matcher bank
  typedef struct packed {
    logic [13:0]              reserved_high;
    logic [GROUP_IDX_W-1:0]   group;
    logic [2:0]               reserved_chain;
    logic                     chain;
    logic [2:0]               reserved_mode;
    logic                     not_equal;
    logic                     reserved_low;
    logic [PATTERN_LEN_W-1:0] length;
  } pho_regs_match_config_t;

  typedef struct packed {
    logic [29:0]  reserved;
    pho_dict_op_e op;
  } pho_regs_dict_command_t;

  typedef struct packed {
    logic [8:0]              reserved_high;
    logic [DICT_MOVES_W-1:0] moves;
    logic [5:0]              reserved_result;
    pho_dict_result_e        result;
    logic [6:0]              reserved_low;
    logic                    busy;
  } pho_regs_dict_status_t;

  typedef struct packed {
    logic [1:0]                 reserved;
    logic [DICT_POSITION_W-1:0] position;
  } pho_regs_dict_position_t;

  typedef pho_regs_dict_position_t [NUM_DICT_PORTS-1:0] pho_regs_dict_positions_t;

  typedef struct packed {
    logic [3:0]                 reserved_high;
    logic [CAPTURE_COUNT_W-1:0] count;
    logic [12:0]                reserved_low;
    logic                       skipped;
    pho_capture_state_e         state;
  } pho_regs_capture_status_t;

  typedef struct packed {
    logic [9:0]                   reserved_high;
    logic [PRBS_THRESHOLD_W-1:0]  loss_threshold;
    logic [PRBS_LOCK_COUNT_W-1:0] lock_count;
    logic                         reserved_polynomial;
    logic [PRBS_POLYNOMIAL_W-1:0] polynomial;
    logic [1:0]                   reserved_low;
    logic                         invert;
    logic                         enable;
  } pho_regs_prbs_config_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        clear;
    logic        snapshot;
  } pho_regs_prbs_command_t;

  typedef struct packed {
    logic [29:0]     reserved;
    pho_prbs_state_e state;
  } pho_regs_prbs_status_t;

  typedef struct packed {
    logic [30:0] reserved;
    logic        loss;
  } pho_regs_prbs_events_t;

  // the third kind bit took a reserved bit, so the released fields keep their places
  typedef struct packed {
    logic                          reserved;
    logic                          kind_high;
    logic [DICT_ID_W-1:0]          dict_id_mask;
    logic [DICT_ID_W-1:0]          dict_id;
    logic [LANE_MATCHER_IDX_W-1:0] index;
    logic [SEL_KIND_W-2:0]         kind_low;
  } pho_regs_select_word_t;

  typedef struct packed {
    logic [21:0]            reserved_high;
    logic [GROUP_IDX_W-1:0] distance_group;
    logic [4:0]             reserved_low;
    logic [LEVEL_IDX_W-1:0] restart_level;
  } pho_regs_level_config_t;

  typedef struct packed {
    logic [20:0]            reserved_high;
    logic [LEVEL_IDX_W-1:0] level;
    logic [6:0]             reserved_low;
    logic                   enable;
  } pho_regs_trig_out_config_t;

  typedef struct packed {
    logic [23:0]             reserved;
    logic [NUM_TRIG_OUT-1:0] link_mask;
    logic                    source;
    logic                    edge_detect;
    logic                    invert;
    logic                    enable;
  } pho_regs_xtrig_config_t;

  typedef struct packed {
    logic [15:0]            reserved_high;
    logic [LINK_TIME_W-1:0] sync_load;
    logic [5:0]             reserved_low;
    logic continuous;
    logic                   sync_enable;
  } pho_regs_xlink_sync_t;

  typedef struct packed {
    logic [25:0]               reserved;
    logic [LINK_LATENCY_W-1:0] latency;
  } pho_regs_xlink_latency_t;

  typedef struct packed {
    logic [27:0]          reserved;
    logic [NUM_LINKS-1:0] rx_enable;
  } pho_regs_xlink_rx_enable_t;

  typedef struct packed {
    logic [7:0]             reserved_high;
    logic [LINK_TIME_W-1:0] pulse_time;
    logic [LINK_TIME_W-1:0] link_time;
    logic [6:0]             reserved_low;
    logic                   synced;
  } pho_regs_xlink_status_t;

  typedef struct packed {
    logic [23:0]          reserved_high;
    logic [NUM_LINKS-1:0] drop;
    logic [2:0]           reserved_low;
    logic                 sync_error;
  } pho_regs_xlink_events_t;

  typedef struct packed {
    logic [19:0]          reserved_high;
    logic [NUM_LINKS-1:0] clear_drops;
    logic [3:0]           reserved_low;
    logic [NUM_LINKS-1:0] clear_ages;
  } pho_regs_xlink_command_t;

  typedef struct packed {
    logic [14:0]            reserved;
    logic                   age_seen;
    logic [LINK_TIME_W-1:0] max_age;
    logic [LINK_TIME_W-1:0] min_age;
  } pho_regs_xlink_ages_t;

endpackage
