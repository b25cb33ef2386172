package pho_pkg;

  // geometry
  localparam int unsigned WORD_W = 32;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned WINDOW_START_W = 6;
  localparam int unsigned MAX_LANES = 16;
  localparam int unsigned LANE_IDX_W = 4;
  localparam int unsigned LANE_COUNT_W = 5;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned GROUP_IDX_W = 2;
  localparam int unsigned MATCHERS_PER_LANE = 4;
  localparam int unsigned NUM_LANE_MATCHERS = MAX_LANES * MATCHERS_PER_LANE;
  localparam int unsigned LANE_MATCHER_IDX_W = 6;
  localparam int unsigned NUM_GROUP_MATCHERS = 8;
  localparam int unsigned GROUP_MATCHER_IDX_W = 3;
  localparam int unsigned NUM_LEVELS = 8;
  localparam int unsigned LEVEL_IDX_W = 3;
  localparam int unsigned NUM_SELECTORS = 4;
  localparam int unsigned NUM_XTRIG = 4;
  localparam int unsigned NUM_TRIG_OUT = 4;
  localparam int unsigned NUM_DICT_PORTS = 4;

  // widths
  localparam int unsigned PATTERN_W = 64;
  localparam int unsigned PATTERN_LEN_W = 7;
  localparam int unsigned PATTERN_MIN_LEN = 8;
  localparam int unsigned TIMESTAMP_W = 48;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned DISTANCE_W = 32;
  localparam int unsigned TIMEOUT_W = 32;
  localparam int unsigned DICT_ID_W = 11;
  localparam int unsigned DOWN_LIMIT_W = 8;
  localparam int unsigned MARKER_PERIOD_W = 16;
  localparam int unsigned SKEW_W = 10;

  // a chained pair compares up to 128 bits, which is also its largest span
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PAIR_PATTERN_W = 2 * PATTERN_W;
  localparam int unsigned PAIR_SPAN_W = PATTERN_LEN_W + 1;
  /* verilator lint_on UNUSEDPARAM */

  // alignment limits
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned SKEW_LIMIT_UI = 256;
  localparam int unsigned WANDER_UI = 64;
  localparam int unsigned SEARCH_WINDOW_CYCLES = (SKEW_LIMIT_UI + WANDER_UI) / WORD_W;
  localparam int unsigned MIN_MARKER_PERIOD = 2 * SEARCH_WINDOW_CYCLES;
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned MIN_DISTANCE_UI = 8;

  // stage numbers: an _sK signal holds reference cycle T between edges T+K and T+K+1
  // the budget is listed whole, though some stages are only met inside a unit
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned STAGE_INGRESS = 0;
  localparam int unsigned STAGE_ALIGNED = 3;
  localparam int unsigned STAGE_GROUP_STREAM = 4;
  localparam int unsigned STAGE_LANE_HIT = 7;
  localparam int unsigned STAGE_GROUP_HIT = 6;
  localparam int unsigned STAGE_DICT_HIT = 7;
  localparam int unsigned STAGE_EVENTS = 8;
  localparam int unsigned STAGE_LEVEL_REPORT = 16;
  localparam int unsigned STAGE_TRIG_FORMAT = 17;
  localparam int unsigned STAGE_TRIG_OUT = 18;
  localparam int unsigned TRIGGER_LATENCY = STAGE_TRIG_OUT;
  /* verilator lint_on UNUSEDPARAM */

  // lane words
  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] data;
  } pho_word_t;

  // aligned lane word; first marks the group's first aligned word after lock
  typedef struct packed {
    logic              valid;
    logic              first;
    logic [WORD_W-1:0] data;
  } pho_aligned_word_t;

  // alignment state of a group
  typedef enum logic [1:0] {
    ALIGN_DISABLED = 2'd0,
    ALIGN_SEARCH   = 2'd1,
    ALIGN_SETTLE   = 2'd2,
    ALIGN_LOCKED   = 2'd3
  } pho_align_state_e;

  // group alignment as seen by the matchers and the merge; word_valid and first_word describe the
  // aligned word popped in this cycle, start, phase and word_offset the frontier window
  typedef struct packed {
    pho_align_state_e          state;
    logic                      word_valid;
    logic                      first_word;
    logic                      lost;
    logic [OFFSET_W-1:0]       byte_phase;
    logic [LANE_IDX_W-1:0]     ref_lane;
    logic [TIMESTAMP_W-1:0]    first_lane_ui;
    logic [WINDOW_START_W-1:0] start;
    logic [OFFSET_W-1:0]       phase;
    logic [OFFSET_W-1:0]       word_offset;
    logic                      stream_first;
    logic [TIMESTAMP_W-1:0]    frontier_ui;
  } pho_group_align_t;

  // bits of one lane that end at its group's frontier; positions below start were delivered in
  // earlier cycles and read as zero
  typedef struct packed {
    logic [WINDOW_START_W-1:0] start;
    logic                      first;
    logic [WORD_W-1:0]         data;
  } pho_lane_window_t;

  // alignment status for the register file
  typedef struct packed {
    pho_align_state_e      state;
    logic [OFFSET_W-1:0]   byte_phase;
    logic [LANE_IDX_W-1:0] ref_lane;
    logic                  loss_event;
    logic                  error_event;
    logic                  period_refused;
    logic                  overlap_refused;
  } pho_group_status_t;

  // lane configuration, not shadowed
  typedef struct packed {
    logic                    invert;
    logic                    msb_first;
    logic [DOWN_LIMIT_W-1:0] down_limit;
  } pho_lane_cfg_t;

  // group configuration, not shadowed
  typedef struct packed {
    logic                       enable;
    logic                       auto_realign;
    logic [LANE_IDX_W-1:0]      first_lane;
    logic [LANE_COUNT_W-1:0]    lane_count;
    logic [PATTERN_LEN_W-1:0]   marker_len;
    logic [PATTERN_W-1:0]       marker;
    logic [PATTERN_W-1:0]       marker_mask;
    logic [MARKER_PERIOD_W-1:0] marker_period;
  } pho_group_cfg_t;

  // mask and compare matcher setup, shadowed; chain is read on odd matchers only, which it joins
  // with the even matcher below them
  typedef struct packed {
    logic [PATTERN_W-1:0]     pattern;
    logic [PATTERN_W-1:0]     mask;
    logic [PATTERN_LEN_W-1:0] length;
    logic                     not_equal;
    logic                     chain;
  } pho_match_cfg_t;

  // group matcher setup, shadowed
  typedef struct packed {
    pho_match_cfg_t         match;
    logic [GROUP_IDX_W-1:0] group;
  } pho_group_match_cfg_t;

  // event selector kinds; codes 5 to 7 are refused by the register file
  localparam int unsigned SEL_KIND_W = 3;

  typedef enum logic [SEL_KIND_W-1:0] {
    SEL_LANE_MATCH  = 3'd0,
    SEL_GROUP_MATCH = 3'd1,
    SEL_DICT        = 3'd2,
    SEL_XTRIG       = 3'd3,
    SEL_PRBS        = 3'd4
  } pho_sel_kind_e;

  typedef struct packed {
    pho_sel_kind_e                 kind;
    logic [LANE_MATCHER_IDX_W-1:0] index;
    logic [DICT_ID_W-1:0]          dict_id;
    logic [DICT_ID_W-1:0]          dict_id_mask;
  } pho_selector_cfg_t;

  // sequencer level setup, shadowed
  typedef struct packed {
    pho_selector_cfg_t [NUM_SELECTORS-1:0] selector;
    logic [(1<<NUM_SELECTORS)-1:0]         truth_table;
    logic [COUNTER_W-1:0]                  count;
    logic [DISTANCE_W-1:0]                 min_distance;
    logic [DISTANCE_W-1:0]                 max_distance;
    logic [TIMEOUT_W-1:0]                  timeout;
    logic [LEVEL_IDX_W-1:0]                restart_level;
    logic [GROUP_IDX_W-1:0]                distance_group;
  } pho_level_cfg_t;

  typedef struct packed {
    logic continuous;
    logic [LEVEL_IDX_W-1:0] final_level;
  } pho_seq_cfg_t;

  // sequencer state loop
  localparam int unsigned SEQ_TARGET_W = 11;
  localparam int unsigned SEQ_LEFT_W = 8;
  localparam int unsigned SEQ_CHAIN_ADVANCES = 3;
  localparam int unsigned SEQ_CHAIN_W = 2;
  localparam int unsigned SEQ_MODES = 3;
  localparam int unsigned SEQ_END_W = 2;

  // how the loop entered its level, also the bit of the one-hot mode
  typedef enum logic [1:0] {
    MODE_PERSIST  = 2'd0,
    MODE_FRESH    = 2'd1,
    MODE_BOUNDARY = 2'd2
  } pho_seq_mode_e;

  // how a chain of fresh entries leaves the word
  typedef enum logic [SEQ_END_W-1:0] {
    END_PERSIST  = 2'd0,
    END_RESTART  = 2'd1,
    END_TRIGGER  = 2'd2,
    END_CONTINUE = 2'd3
  } pho_seq_end_e;

  // narrow distances of one level for one word after a fresh or boundary entry
  typedef struct packed {
    logic [SEQ_LEFT_W-1:0] bound_max_left;
    logic [SEQ_LEFT_W-1:0] fresh_span_left;
    logic [SEQ_LEFT_W-1:0] fresh_max_left;
    logic [OFFSET_W:0]     fresh_low;
    logic                  fresh_near_zero;
    logic                  fresh_near_wrap;
  } pho_seq_near_t;

  // prbs checkers
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PRBS_STATE_MAX_W = 31;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned PRBS_LOCK_COUNT_W = 8;
  localparam int unsigned PRBS_THRESHOLD_W = 6;
  localparam int unsigned PRBS_BIT_COUNT_W = 64;
  localparam int unsigned PRBS_ERROR_COUNT_W = 48;
  localparam int unsigned PRBS_LOSS_COUNT_W = 16;

  typedef enum logic [2:0] {
    PRBS_7  = 3'd0,
    PRBS_9  = 3'd1,
    PRBS_11 = 3'd2,
    PRBS_15 = 3'd3,
    PRBS_23 = 3'd4,
    PRBS_31 = 3'd5
  } pho_prbs_sequence_e;

  typedef enum logic [1:0] {
    PRBS_OFF    = 2'd0,
    PRBS_SYNC   = 2'd1,
    PRBS_LOCKED = 2'd2
  } pho_prbs_state_e;

  // checker settings of one lane, not shadowed
  typedef struct packed {
    logic                         enable;
    logic                         invert;
    pho_prbs_sequence_e           polynomial;
    logic [PRBS_LOCK_COUNT_W-1:0] lock_count;
    logic [PRBS_THRESHOLD_W-1:0]  loss_threshold;
  } pho_prbs_cfg_t;

  // register file to checker, each a one-cycle pulse; restart follows a settings write
  typedef struct packed {
    logic restart;
    logic lane_changed;
    logic snapshot;
    logic clear;
  } pho_prbs_cmd_t;

  // checker to register file; loss_event is a one-cycle pulse
  typedef struct packed {
    pho_prbs_state_e               state;
    logic                          loss_event;
    logic [PRBS_BIT_COUNT_W-1:0]   bit_snapshot;
    logic [PRBS_ERROR_COUNT_W-1:0] error_snapshot;
    logic [PRBS_LOSS_COUNT_W-1:0]  loss_count;
  } pho_prbs_status_t;

  // trigger output and cross-trigger setup, shadowed
  typedef struct packed {
    logic                   enable;
    logic [LEVEL_IDX_W-1:0] level;
  } pho_trig_out_cfg_t;

  typedef struct packed {
    logic enable;
    logic invert;
    logic edge_detect;
  } pho_xtrig_cfg_t;

  // link source of a cross-trigger input, shadowed with the rest of its setup
  typedef struct packed {
    logic                    source;
    logic [NUM_TRIG_OUT-1:0] link_mask;
  } pho_xtrig_link_cfg_t;

  // cross-trigger link
  localparam int unsigned LINK_TIME_W = 8;
  localparam int unsigned LINK_SLOTS = 64;
  localparam int unsigned LINK_SLOT_W = $clog2(LINK_SLOTS);
  localparam int unsigned NUM_LINKS = NUM_XTRIG;
  localparam int unsigned LINK_RELEASE_CYCLES = 1;
  localparam int unsigned LINK_LATENCY_W = 6;
  localparam int unsigned LINK_LATENCY_MIN = LINK_RELEASE_CYCLES + 1;
  localparam int unsigned LINK_LATENCY_MAX = 63;
  localparam int unsigned LINK_LATENCY_RESET = LINK_LATENCY_MAX;
  localparam int unsigned LINK_DROP_COUNT_W = 16;

  // link settings, not shadowed
  typedef struct packed {
    logic                      sync_enable;
    logic continuous;
    logic [LINK_TIME_W-1:0]    sync_load;
    logic [LINK_LATENCY_W-1:0] latency;
    logic [NUM_LINKS-1:0]      rx_enable;
  } pho_xlink_cfg_t;

  typedef struct packed {
    logic [NUM_LINKS-1:0] clear_ages;
    logic [NUM_LINKS-1:0] clear_drops;
  } pho_xlink_cmd_t;

  // one message on a link
  typedef struct packed {
    logic                    valid;
    logic [NUM_TRIG_OUT-1:0] mask;
    logic [LINK_TIME_W-1:0]  tag;
  } pho_link_message_t;

  typedef struct packed {
    logic                   seen;
    logic [LINK_TIME_W-1:0] min_age;
    logic [LINK_TIME_W-1:0] max_age;
  } pho_link_ages_t;

  typedef struct packed {
    logic                         drop_event;
    logic [LINK_DROP_COUNT_W-1:0] drop_count;
    pho_link_ages_t               ages;
  } pho_link_status_t;

  typedef struct packed {
    logic                             synced;
    logic [LINK_TIME_W-1:0]           link_time;
    logic [LINK_TIME_W-1:0]           pulse_time;
    logic                             sync_error_event;
    pho_link_status_t [NUM_LINKS-1:0] link;
  } pho_xlink_status_t;

  // dictionary hit of one lookup port
  typedef struct packed {
    logic                 hit;
    logic [OFFSET_W-1:0]  position;
    logic [DICT_ID_W-1:0] id;
  } pho_dict_hit_t;

  // group byte stream
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned LANE_BYTES = WORD_W / BYTE_W;
  localparam int unsigned STREAM_BYTES = LANE_BYTES * MAX_LANES;
  localparam int unsigned STREAM_HISTORY_BYTES = PATTERN_W / BYTE_W - 1;
  localparam int unsigned STREAM_WINDOW_BYTES = STREAM_HISTORY_BYTES + STREAM_BYTES;
  localparam int unsigned BYTE_IDX_W = 6;
  localparam int unsigned BYTE_HITS_W = BYTE_IDX_W + 1;

  // de-striped word of one group: element k below STREAM_HISTORY_BYTES is history, the last
  // history byte being the one just before byte 0, and element STREAM_HISTORY_BYTES + j is byte j
  typedef struct packed {
    logic                                       word_valid;
    logic [GROUP_IDX_W-1:0]                     group;
    logic [LANE_COUNT_W-1:0]                    lane_count;
    logic [OFFSET_W-1:0]                        byte_phase;
    logic [STREAM_WINDOW_BYTES-1:0]             byte_valid;
    logic [STREAM_WINDOW_BYTES-1:0][BYTE_W-1:0] data;
  } pho_group_stream_t;

  // longer de-striped word seen by the group matchers, in the layout of pho_group_stream_t, whose
  // history it extends so that a chained head can reach eight bytes behind its tail's window
  localparam int unsigned PAIR_HISTORY_BYTES = PAIR_PATTERN_W / BYTE_W - 1;
  localparam int unsigned PAIR_WINDOW_BYTES = PAIR_HISTORY_BYTES + STREAM_BYTES;

  typedef struct packed {
    logic                                     word_valid;
    logic [GROUP_IDX_W-1:0]                   group;
    logic [LANE_COUNT_W-1:0]                  lane_count;
    logic [OFFSET_W-1:0]                      byte_phase;
    logic [PAIR_WINDOW_BYTES-1:0]             byte_valid;
    logic [PAIR_WINDOW_BYTES-1:0][BYTE_W-1:0] data;
  } pho_group_pair_stream_t;

  // group matcher result of one reference cycle, before suppression
  typedef struct packed {
    logic [GROUP_IDX_W-1:0] group;
    logic [BYTE_HITS_W-1:0] byte_hits;
    logic [WORD_W-1:0]      hit;
  } pho_group_hit_t;

  // dictionary
  localparam int unsigned NUM_DICT_TABLES = 4;
  localparam int unsigned DICT_TABLE_IDX_W = 2;
  localparam int unsigned DICT_HALVES = 2;
  localparam int unsigned DICT_HALF_ENTRIES = 256;
  localparam int unsigned DICT_INDEX_W = 8;
  localparam int unsigned DICT_POSITION_W = 6;
  localparam int unsigned DICT_MAX_MOVES = 32;
  localparam int unsigned DICT_MOVES_W = 7;

  typedef enum logic [1:0] {
    DICT_OP_NONE   = 2'd0,
    DICT_OP_INSERT = 2'd1,
    DICT_OP_DELETE = 2'd2,
    DICT_OP_CLEAR  = 2'd3
  } pho_dict_op_e;

  typedef enum logic [1:0] {
    DICT_RESULT_DONE      = 2'd0,
    DICT_RESULT_PRESENT   = 2'd1,
    DICT_RESULT_FAILED    = 2'd2,
    DICT_RESULT_NOT_FOUND = 2'd3
  } pho_dict_result_e;

  // dictionary search setup, shadowed
  typedef struct packed {
    logic [GROUP_IDX_W-1:0]                         group;
    logic [NUM_DICT_PORTS-1:0][DICT_POSITION_W-1:0] position;
  } pho_dict_cfg_t;

  // insert engine command, valid for one cycle
  typedef struct packed {
    logic                        valid;
    pho_dict_op_e                op;
    logic [DICT_TABLE_IDX_W-1:0] table_index;
    logic [PATTERN_W-1:0]        pattern;
    logic [DICT_ID_W-1:0]        id;
  } pho_dict_cmd_t;

  // insert engine state; done is a one-cycle pulse with the result and moves
  typedef struct packed {
    logic                    busy;
    logic                    done;
    pho_dict_result_e        result;
    logic [DICT_MOVES_W-1:0] moves;
  } pho_dict_status_t;

  // table entry, the pattern above the table's length being zero
  typedef struct packed {
    logic                 valid;
    logic [DICT_ID_W-1:0] id;
    logic [PATTERN_W-1:0] pattern;
  } pho_dict_entry_t;

  // one write, to the same index of every selected half and to every copy of each
  typedef struct packed {
    logic [NUM_DICT_TABLES-1:0][DICT_HALVES-1:0] enable;
    logic [DICT_INDEX_W-1:0]                     index;
    pho_dict_entry_t                             entry;
  } pho_dict_write_t;

  // capture
  localparam int unsigned CAPTURE_ENTRIES = 2048;
  localparam int unsigned CAPTURE_IDX_W = 11;
  localparam int unsigned CAPTURE_COUNT_W = 12;
  localparam int unsigned PRETRIGGER_MARGIN = 16;
  localparam int unsigned PRETRIGGER_MAX = CAPTURE_ENTRIES - PRETRIGGER_MARGIN;
  localparam int unsigned MAX_SEGMENTS = 32;
  localparam int unsigned SEGMENT_IDX_W = 5;
  localparam int unsigned SEGMENT_COUNT_W = SEGMENT_IDX_W + 1;
  localparam int unsigned SEGMENT_SHIFT_W = 3;
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_BURST_BEATS = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 32;
  /* verilator lint_on UNUSEDPARAM */

  // capture and DMA settings, read at arm, and the table row shown to software; the segment
  // count S is kept as log2(S)
  typedef struct packed {
    logic                       enable;
    logic [SEGMENT_SHIFT_W-1:0] segment_shift;
    logic [CAPTURE_IDX_W-1:0]   pretrigger_depth;
    logic [HOST_ADDR_W-1:0]     dma_base;
    logic [SEGMENT_IDX_W-1:0]   segment_index;
  } pho_capture_cfg_t;

  // one row of the segment table
  typedef struct packed {
    logic [CAPTURE_COUNT_W-1:0] entries_held;
    logic [CAPTURE_IDX_W-1:0]   oldest_entry;
    logic [OFFSET_W-1:0]        offset;
    logic [GROUP_IDX_W-1:0]     group;
    logic [TIMESTAMP_W-1:0]     timestamp;
  } pho_segment_row_t;

  typedef enum logic [1:0] {
    CAPTURE_IDLE     = 2'd0,
    CAPTURE_RUNNING  = 2'd1,
    CAPTURE_DRAINING = 2'd2,
    CAPTURE_DONE     = 2'd3
  } pho_capture_state_e;

  // capture status; drain_done, drain_error and segment_done are one-cycle pulses
  typedef struct packed {
    pho_capture_state_e         state;
    logic                       skipped;
    logic [CAPTURE_COUNT_W-1:0] count;
    logic [COUNTER_W-1:0]       error_count;
    logic                       drain_done;
    logic                       drain_error;
    logic                       segment_done;
    logic [SEGMENT_COUNT_W-1:0] segments_ended;
    logic [COUNTER_W-1:0]       not_captured;
    pho_segment_row_t           row;
  } pho_capture_status_t;

  // per-entry fields kept beside the lane words in the capture RAM
  typedef struct packed {
    logic [TIMESTAMP_W-1:0] cycle;
    logic [NUM_GROUPS-1:0]  lost;
    logic [NUM_GROUPS-1:0]  first;
    logic [NUM_GROUPS-1:0]  valid;
  } pho_capture_meta_t;

  // metadata beat of a host record
  localparam int unsigned META_FLAGS_W = MAX_LANES + 3 * NUM_GROUPS + 1;
  localparam int unsigned META_WORD_W = 32;

  typedef struct packed {
    logic [AXI_DATA_W-META_WORD_W-TIMESTAMP_W-1:0] reserved_high;
    logic [TIMESTAMP_W-1:0]                        cycle;
    logic                                          marker;
    logic [META_WORD_W-META_FLAGS_W-1:0]           reserved_low;
    logic [NUM_GROUPS-1:0]                         lost;
    logic [NUM_GROUPS-1:0]                         first;
    logic [NUM_GROUPS-1:0]                         valid;
    logic [MAX_LANES-1:0]                          lane_valid;
  } pho_capture_meta_beat_t;

  // per-group position for distances and timestamps; base_ui is the UI of the first new bit, at
  // window position start, and word_delivered marks the cycle in which an aligned word was popped
  typedef struct packed {
    logic [WINDOW_START_W-1:0] start;
    logic [OFFSET_W-1:0]       phase;
    logic                      word_delivered;
    logic [TIMESTAMP_W-1:0]    base_ui;
  } pho_group_position_t;

  // events of one reference cycle, by window position, after suppression
  typedef struct packed {
    logic [NUM_LANE_MATCHERS-1:0][WORD_W-1:0]  lane_hit;
    logic [NUM_GROUP_MATCHERS-1:0][WORD_W-1:0] group_hit;
    logic [MAX_LANES-1:0][WORD_W-1:0]          prbs_error;
    pho_dict_hit_t [NUM_DICT_PORTS-1:0]        dict_hit;
    logic [NUM_XTRIG-1:0]                      xtrig;
    pho_group_position_t [NUM_GROUPS-1:0]      position;
  } pho_events_t;

  // completion of one level in one reference cycle
  typedef struct packed {
    logic                   complete;
    logic                   beyond_word;
    logic [OFFSET_W-1:0]    offset;
    logic [GROUP_IDX_W-1:0] group;
    logic [TIMESTAMP_W-1:0] timestamp;
  } pho_level_report_t;

  // trigger output
  typedef struct packed {
    logic                   valid;
    logic [OFFSET_W-1:0]    offset;
    logic [TIMESTAMP_W-1:0] timestamp;
    logic [GROUP_IDX_W-1:0] group;
  } pho_trigger_t;

  // arm and commit control, each a reference-cycle pulse at stage 0
  // segmented is a level like armed, set by an arm with capture enabled and more than one
  // segment; while it is set a rearm leaves the capture and the time origin alone
  typedef struct packed {
    logic segmented;
    logic armed;
    logic arm;
    logic disarm;
    logic rearm;
    logic commit;
  } pho_ctrl_t;

endpackage
