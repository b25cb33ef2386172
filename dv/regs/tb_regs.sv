module tb_regs
  import pho_pkg::*;
#(
  parameter int unsigned NUM_LANES = 16,
  parameter bit DICT_EN = 1'b1,
  parameter bit CAPTURE_EN = 1'b1
);

  // figures from the register map
  localparam int unsigned NUM_MATCHERS = 4 * NUM_LANES;
  localparam int unsigned FLIGHT = 20;
  localparam int unsigned ACCESS_CYCLES = 3;
  localparam logic [31:0] ID_VALUE = 32'h5048_4F54;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned BUFFER_ENTRIES = 2048;
  localparam int unsigned DEPTH_MARGIN = 16;
  localparam logic [31:0] POSITION_RESET = 32'h0302_0100;
  localparam logic [19:0] IRQ_MASK = {2'b11, CAPTURE_EN, 1'b1, CAPTURE_EN, CAPTURE_EN, DICT_EN,
                                      13'h1FFF};
  localparam int unsigned UNIT_PULSES = 5 + NUM_LINKS;
  localparam int unsigned IRQ_PRBS_LOSS = 16;
  localparam int unsigned PRBS_KINDS = 4;
  localparam int unsigned PRBS_RESTART = 0;
  localparam int unsigned PRBS_LANE_CHANGED = 1;
  localparam int unsigned PRBS_SNAPSHOT = 2;
  localparam int unsigned PRBS_CLEAR = 3;
  localparam int unsigned VIEW_DEPTH = 64;

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_CONTROL = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] A_SEQ_CONFIG = 16'h0018;
  localparam logic [15:0] A_DICT_COMMAND = 16'h5000;
  localparam logic [15:0] A_DICT_TABLE = 16'h5004;
  localparam logic [15:0] A_DICT_PATTERN_LO = 16'h5008;
  localparam logic [15:0] A_DICT_PATTERN_HI = 16'h500C;
  localparam logic [15:0] A_DICT_ID = 16'h5010;
  localparam logic [15:0] A_DICT_STATUS = 16'h5014;
  localparam logic [15:0] A_DICT_SEARCH = 16'h5018;
  localparam logic [15:0] A_DICT_POSITION = 16'h501C;
  localparam logic [15:0] A_DICT_HIT_COUNT0 = 16'h5020;
  localparam logic [15:0] A_CAPTURE_CONFIG = 16'h6000;
  localparam logic [15:0] A_PRETRIGGER_DEPTH = 16'h6004;
  localparam logic [15:0] A_DMA_BASE_LO = 16'h6008;
  localparam logic [15:0] A_DMA_BASE_HI = 16'h600C;
  localparam logic [15:0] A_CAPTURE_STATUS = 16'h6010;
  localparam logic [15:0] A_DMA_ERROR_COUNT = 16'h6014;
  localparam logic [15:0] A_SEGMENT_COUNT = 16'h6018;
  localparam logic [15:0] A_SEGMENT_STATUS = 16'h601C;
  localparam logic [15:0] A_TRIGGERS_NOT_CAPTURED = 16'h6020;
  localparam logic [15:0] A_SEGMENT_INDEX = 16'h6024;
  localparam logic [15:0] A_SEGMENT_ENTRIES = 16'h6028;
  localparam logic [15:0] A_SEGMENT_TRIGGER = 16'h602C;
  localparam logic [15:0] A_SEGMENT_TIMESTAMP_LO = 16'h6030;
  localparam logic [15:0] A_SEGMENT_TIMESTAMP_HI = 16'h6034;
  localparam logic [15:0] A_CAPTURE_END = 16'h6038;
  localparam logic [15:0] A_PRBS = 16'h7000;
  localparam logic [15:0] A_PRBS_END = 16'h7400;
  localparam logic [15:0] A_LINK = 16'h8000;
  localparam logic [15:0] A_LINK_LATENCY = 16'h8004;
  localparam logic [15:0] A_LINK_RX_ENABLE = 16'h8008;
  localparam logic [15:0] A_LINK_STATUS = 16'h800C;
  localparam logic [15:0] A_LINK_EVENTS = 16'h8010;
  localparam logic [15:0] A_LINK_COMMAND = 16'h8014;
  localparam logic [5:0] O_PRBS_CONFIG = 6'h00;
  localparam logic [5:0] O_PRBS_COMMAND = 6'h04;
  localparam logic [5:0] O_PRBS_STATUS = 6'h08;
  localparam logic [5:0] O_PRBS_EVENTS = 6'h0C;
  localparam logic [5:0] O_PRBS_BITS_LO = 6'h10;
  localparam logic [5:0] O_PRBS_BITS_HI = 6'h14;
  localparam logic [5:0] O_PRBS_ERRORS_LO = 6'h18;
  localparam logic [5:0] O_PRBS_ERRORS_HI = 6'h1C;
  localparam logic [5:0] O_PRBS_LOSS_COUNT = 6'h20;

  localparam logic [31:0] C_ARM = 32'h01;
  localparam logic [31:0] C_DISARM = 32'h02;
  localparam logic [31:0] C_REARM = 32'h04;
  localparam logic [31:0] C_COMMIT = 32'h08;
  localparam logic [31:0] C_CLEAR_HITS = 32'h10;
  localparam logic [31:0] C_CLEAR_SUPPRESSED = 32'h20;

  typedef enum int {
    ACC_NONE,
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C
  } access_e;

  typedef struct {
    access_e     access;
    logic [31:0] mask;
    bit          shadowed;
    bit          group_setup;
  } reg_info_t;

  // clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // APB
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = '0;
  logic [2:0]  pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // unit outputs
  pho_lane_cfg_t [NUM_LANES-1:0]               regs_ingress_lane_cfg;
  pho_group_cfg_t [NUM_GROUPS-1:0]             regs_deskew_group_cfg;
  logic [NUM_GROUPS-1:0]                       regs_deskew_realign;
  pho_match_cfg_t [NUM_LANE_MATCHERS-1:0]      regs_match_shadow_cfg;
  pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_group_shadow_cfg;
  pho_dict_cfg_t                               regs_dict_shadow_cfg;
  pho_dict_cmd_t                               regs_dict_cmd;
  pho_capture_cfg_t                            regs_capture_cfg;
  pho_level_cfg_t [NUM_LEVELS-1:0]             regs_seq_shadow_level_cfg;
  pho_seq_cfg_t                                regs_seq_shadow_cfg;
  pho_trig_out_cfg_t [NUM_TRIG_OUT-1:0]        regs_io_shadow_trig_cfg;
  pho_xtrig_cfg_t [NUM_XTRIG-1:0]              regs_io_shadow_xtrig_cfg;
  pho_xtrig_link_cfg_t [NUM_XTRIG-1:0]         regs_io_shadow_xtrig_link_cfg;
  pho_xlink_cfg_t                              regs_xlink_cfg;
  pho_xlink_cmd_t                              regs_xlink_cmd;
  pho_prbs_cfg_t [MAX_LANES-1:0]               regs_prbs_cfg;
  pho_prbs_cmd_t [MAX_LANES-1:0]               regs_prbs_cmd;
  pho_ctrl_t                                   regs_all_ctrl_s0;
  logic                                        regs_merge_clear_hits;
  logic                                        regs_merge_clear_suppressed;
  logic                                        irq;

  // unit inputs
  logic [NUM_LANES-1:0]                        ingress_regs_down = '0;
  pho_group_status_t [NUM_GROUPS-1:0]          deskew_regs_status;
  logic [NUM_LANES-1:0][SKEW_W-1:0]            deskew_regs_skew = '0;
  logic [NUM_LANE_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_hit_count = '0;
  logic [NUM_GROUPS-1:0][COUNTER_W-1:0]        merge_regs_suppressed_count = '0;
  logic [NUM_GROUP_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_group_hit_count = '0;
  logic [NUM_DICT_PORTS-1:0][COUNTER_W-1:0]    merge_regs_dict_hit_count = '0;
  pho_dict_status_t                            dict_regs_status;
  pho_capture_status_t                         capture_regs_status;
  logic [LEVEL_IDX_W-1:0]                      seq_regs_level = '0;
  logic                                        seq_regs_stopped = 1'b0;
  logic [NUM_TRIG_OUT-1:0]                     io_regs_trigger;
  pho_prbs_status_t [MAX_LANES-1:0]            prbs_regs_status;
  pho_xlink_status_t                           xlink_regs_status;

  // PRBS checker status, set by the tests, and loss pulses placed on chosen cycles
  logic [MAX_LANES-1:0][1:0]                   prbs_state = '0;
  logic [MAX_LANES-1:0][63:0]                  prbs_bits = '0;
  logic [MAX_LANES-1:0][47:0]                  prbs_errors = '0;
  logic [MAX_LANES-1:0][15:0]                  prbs_loss_count = '0;
  logic [MAX_LANES-1:0]                        prbs_loss_pulse = '0;
  logic [MAX_LANES-1:0]                        inject_prbs = '0;

  // group status levels, and event pulses placed on chosen cycles
  pho_align_state_e [NUM_GROUPS-1:0]           group_state = '0;
  logic [NUM_GROUPS-1:0][OFFSET_W-1:0]         group_phase = '0;
  logic [NUM_GROUPS-1:0][LANE_IDX_W-1:0]       group_ref_lane = '0;
  logic [NUM_GROUPS-1:0][3:0]                  group_pulse = '0;
  logic [NUM_TRIG_OUT-1:0]                     trigger_pulse = '0;

  int unsigned                                 inject_cycle = 0;
  logic [NUM_GROUPS-1:0][3:0]                  inject_group = '0;
  logic [NUM_TRIG_OUT-1:0]                     inject_trigger = '0;

  // unit pulses: dict_done, drain_done, drain_error, segment_done, sync_error, then the drop
  // of each receive link
  logic [UNIT_PULSES-1:0]                      unit_pulse = '0;
  logic [UNIT_PULSES-1:0]                      inject_unit = '0;

  // capture state, set by the tests
  pho_capture_state_e                          capture_state = CAPTURE_IDLE;
  logic [CAPTURE_COUNT_W-1:0]                  capture_count = '0;
  logic                                        capture_skipped = 1'b0;
  logic [COUNTER_W-1:0]                        capture_errors = '0;
  logic [SEGMENT_COUNT_W-1:0]                  segments_ended = '0;
  logic [COUNTER_W-1:0]                        not_captured = '0;
  pho_segment_row_t                            segment_rows[MAX_SEGMENTS] = '{default: '0};

  // link unit status, set by the tests
  logic                                        link_synced = 1'b0;
  logic [LINK_TIME_W-1:0]                      link_time = '0;
  logic [LINK_TIME_W-1:0]                      link_pulse_time = '0;
  logic [NUM_LINKS-1:0][LINK_DROP_COUNT_W-1:0] link_drop_count = '0;
  pho_link_ages_t [NUM_LINKS-1:0]              link_ages = '0;

  // dictionary engine: busy through its clear after reset and for engine_cycles after each
  // command pulse, then one done pulse with the chosen result in the first idle cycle
  int unsigned                                 engine_clear_cycles = 40;
  int unsigned                                 engine_cycles = 6;
  pho_dict_result_e                            engine_result = DICT_RESULT_DONE;
  logic [DICT_MOVES_W-1:0]                     engine_moves = '0;
  pho_dict_result_e                            engine_status_result = DICT_RESULT_DONE;
  logic [DICT_MOVES_W-1:0]                     engine_status_moves = '0;
  int unsigned                                 engine_delay = 0;
  int unsigned                                 engine_start = 0;
  int unsigned                                 engine_end = 0;
  bit                                          engine_busy = 1'b1;
  bit                                          engine_done = 1'b0;
  bit                                          engine_command = 1'b0;
  bit                                          command_seen = 1'b0;
  pho_dict_cmd_t                               command_log[$];
  int unsigned                                 command_cycle_log[$];

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      deskew_regs_status[group].state           = group_state[group];
      deskew_regs_status[group].byte_phase      = group_phase[group];
      deskew_regs_status[group].ref_lane        = group_ref_lane[group];
      deskew_regs_status[group].loss_event      = group_pulse[group][0];
      deskew_regs_status[group].error_event     = group_pulse[group][1];
      deskew_regs_status[group].period_refused  = group_pulse[group][2];
      deskew_regs_status[group].overlap_refused = group_pulse[group][3];
    end
    io_regs_trigger = trigger_pulse;

    dict_regs_status        = '0;
    dict_regs_status.busy   = engine_busy;
    dict_regs_status.done   = engine_done || unit_pulse[0];
    dict_regs_status.result = engine_status_result;
    dict_regs_status.moves  = engine_status_moves;

    capture_regs_status             = '0;
    capture_regs_status.state       = capture_state;
    capture_regs_status.count       = capture_count;
    capture_regs_status.skipped     = capture_skipped;
    capture_regs_status.error_count = capture_errors;
    capture_regs_status.drain_done  = unit_pulse[1];
    capture_regs_status.drain_error = unit_pulse[2];
    capture_regs_status.segment_done   = unit_pulse[3];
    capture_regs_status.segments_ended = segments_ended;
    capture_regs_status.not_captured   = not_captured;
    capture_regs_status.row            = segment_rows[regs_capture_cfg.segment_index];

    xlink_regs_status                  = '0;
    xlink_regs_status.synced           = link_synced;
    xlink_regs_status.link_time        = link_time;
    xlink_regs_status.pulse_time       = link_pulse_time;
    xlink_regs_status.sync_error_event = unit_pulse[4];
    for (int link = 0; link < NUM_LINKS; link++) begin
      xlink_regs_status.link[link].drop_event = unit_pulse[5+link];
      xlink_regs_status.link[link].drop_count = link_drop_count[link];
      xlink_regs_status.link[link].ages       = link_ages[link];
    end

    for (int lane = 0; lane < MAX_LANES; lane++) begin
      prbs_regs_status[lane].state          = pho_prbs_state_e'(prbs_state[lane]);
      prbs_regs_status[lane].loss_event     = prbs_loss_pulse[lane];
      prbs_regs_status[lane].bit_snapshot   = prbs_bits[lane];
      prbs_regs_status[lane].error_snapshot = prbs_errors[lane];
      prbs_regs_status[lane].loss_count     = prbs_loss_count[lane];
    end
  end

  // commands as the engine takes them, one cycle after the pulse
  always @(negedge clk) begin
    command_seen = rst_n && regs_dict_cmd.valid;
    if (command_seen) begin
      command_log.push_back(regs_dict_cmd);
      command_cycle_log.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    #1;
    engine_done = 1'b0;
    if (!rst_n) begin
      engine_busy    = 1'b1;
      engine_command = 1'b0;
      engine_status_result = DICT_RESULT_DONE;
      engine_status_moves  = '0;
      engine_start   = 0;
      engine_end     = cycle + engine_clear_cycles;
    end else begin
      if (command_seen) begin
        engine_command = 1'b1;
        engine_start   = cycle + engine_delay;
        engine_end     = engine_start + engine_cycles;
      end
      // like the engine, the outcome is loaded at the edge at which busy falls
      if (engine_busy && cycle >= engine_end) begin
        engine_done    = engine_command;
        engine_command = 1'b0;
        if (engine_done) begin
          engine_status_result = engine_result;
          engine_status_moves  = engine_moves;
        end
      end
      engine_busy = cycle >= engine_start && cycle < engine_end;
    end
  end

  always @(posedge clk) begin
    #1;
    if (cycle == inject_cycle && inject_cycle != 0) begin
      group_pulse     = inject_group;
      trigger_pulse   = inject_trigger;
      unit_pulse      = inject_unit;
      prbs_loss_pulse = inject_prbs;
    end else begin
      group_pulse     = '0;
      trigger_pulse   = '0;
      unit_pulse      = '0;
      prbs_loss_pulse = '0;
    end
  end

  pho_regs #(
    .NUM_LANES (NUM_LANES),
    .DICT_EN   (DICT_EN),
    .CAPTURE_EN(CAPTURE_EN)
  ) u_dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .psel                       (psel),
    .penable                    (penable),
    .pwrite                     (pwrite),
    .paddr                      (paddr),
    .pwdata                     (pwdata),
    .pstrb                      (pstrb),
    .pprot                      (pprot),
    .prdata                     (prdata),
    .pready                     (pready),
    .pslverr                    (pslverr),
    .regs_ingress_lane_cfg      (regs_ingress_lane_cfg),
    .regs_deskew_group_cfg      (regs_deskew_group_cfg),
    .regs_deskew_realign        (regs_deskew_realign),
    .regs_match_shadow_cfg      (regs_match_shadow_cfg),
    .regs_group_shadow_cfg      (regs_group_shadow_cfg),
    .regs_dict_shadow_cfg       (regs_dict_shadow_cfg),
    .regs_seq_shadow_level_cfg  (regs_seq_shadow_level_cfg),
    .regs_seq_shadow_cfg        (regs_seq_shadow_cfg),
    .regs_io_shadow_trig_cfg    (regs_io_shadow_trig_cfg),
    .regs_io_shadow_xtrig_cfg   (regs_io_shadow_xtrig_cfg),
    .regs_io_shadow_xtrig_link_cfg(regs_io_shadow_xtrig_link_cfg),
    .regs_dict_cmd              (regs_dict_cmd),
    .regs_capture_cfg           (regs_capture_cfg),
    .regs_prbs_cfg              (regs_prbs_cfg),
    .regs_prbs_cmd              (regs_prbs_cmd),
    .regs_xlink_cfg             (regs_xlink_cfg),
    .regs_xlink_cmd             (regs_xlink_cmd),
    .regs_all_ctrl_s0           (regs_all_ctrl_s0),
    .regs_merge_clear_hits      (regs_merge_clear_hits),
    .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
    .ingress_regs_down          (ingress_regs_down),
    .deskew_regs_status         (deskew_regs_status),
    .deskew_regs_skew           (deskew_regs_skew),
    .merge_regs_hit_count       (merge_regs_hit_count),
    .merge_regs_suppressed_count(merge_regs_suppressed_count),
    .merge_regs_group_hit_count (merge_regs_group_hit_count),
    .merge_regs_dict_hit_count  (merge_regs_dict_hit_count),
    .dict_regs_status           (dict_regs_status),
    .capture_regs_status        (capture_regs_status),
    .seq_regs_level             (seq_regs_level),
    .seq_regs_stopped           (seq_regs_stopped),
    .io_regs_trigger            (io_regs_trigger),
    .prbs_regs_status           (prbs_regs_status),
    .xlink_regs_status          (xlink_regs_status),
    .irq                        (irq)
  );

  // checks
  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // command pulse log
  localparam int unsigned P_ARM = 0;
  localparam int unsigned P_DISARM = 1;
  localparam int unsigned P_REARM = 2;
  localparam int unsigned P_COMMIT = 3;
  localparam int unsigned P_CLEAR_HITS = 4;
  localparam int unsigned P_CLEAR_SUPPRESSED = 5;
  localparam int unsigned P_REALIGN = 6;
  localparam int unsigned P_CLEAR_AGES = P_REALIGN + NUM_GROUPS;
  localparam int unsigned P_CLEAR_DROPS = P_CLEAR_AGES + NUM_LINKS;
  localparam int unsigned PULSE_KINDS = P_CLEAR_DROPS + NUM_LINKS;

  int unsigned pulse_log[PULSE_KINDS][$];
  int unsigned prbs_log[MAX_LANES][PRBS_KINDS][$];
  int unsigned absent_prbs_outputs = 0;
  int unsigned pready_in_reset = 0;

  always @(negedge clk) begin
    if (!rst_n && pready) pready_in_reset++;
    if (rst_n) begin
      if (regs_all_ctrl_s0.arm) pulse_log[P_ARM].push_back(cycle);
      if (regs_all_ctrl_s0.disarm) pulse_log[P_DISARM].push_back(cycle);
      if (regs_all_ctrl_s0.rearm) pulse_log[P_REARM].push_back(cycle);
      if (regs_all_ctrl_s0.commit) pulse_log[P_COMMIT].push_back(cycle);
      if (regs_merge_clear_hits) pulse_log[P_CLEAR_HITS].push_back(cycle);
      if (regs_merge_clear_suppressed) pulse_log[P_CLEAR_SUPPRESSED].push_back(cycle);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (regs_deskew_realign[group]) pulse_log[P_REALIGN+group].push_back(cycle);
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (regs_xlink_cmd.clear_ages[link]) pulse_log[P_CLEAR_AGES+link].push_back(cycle);
        if (regs_xlink_cmd.clear_drops[link]) pulse_log[P_CLEAR_DROPS+link].push_back(cycle);
      end
      for (int lane = 0; lane < MAX_LANES; lane++) begin
        if (regs_prbs_cmd[lane].restart) prbs_log[lane][PRBS_RESTART].push_back(cycle);
        if (regs_prbs_cmd[lane].lane_changed) prbs_log[lane][PRBS_LANE_CHANGED].push_back(cycle);
        if (regs_prbs_cmd[lane].snapshot) prbs_log[lane][PRBS_SNAPSHOT].push_back(cycle);
        if (regs_prbs_cmd[lane].clear) prbs_log[lane][PRBS_CLEAR].push_back(cycle);
        if (lane >= NUM_LANES && (regs_prbs_cmd[lane] != '0 || regs_prbs_cfg[lane] != '0)) begin
          absent_prbs_outputs++;
        end
      end
    end
  end

  function automatic void clear_logs();
    for (int kind = 0; kind < PULSE_KINDS; kind++) pulse_log[kind].delete();
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      for (int kind = 0; kind < PRBS_KINDS; kind++) prbs_log[lane][kind].delete();
    end
  endfunction

  task automatic step(input int unsigned count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  // APB host: the setup phase is the current cycle
  int unsigned last_setup_cycle;
  int unsigned last_complete_cycle;

  // one transfer at a time, run by a single process so that callers stay small
  event        apb_start;
  bit          apb_busy = 1'b0;
  bit          apb_request_write;
  logic [15:0] apb_request_addr;
  logic [31:0] apb_request_data;
  logic [3:0]  apb_request_strb;
  logic [31:0] apb_response_data;
  bit          apb_response_err;

  always begin
    int unsigned waited;
    @(apb_start);
    last_setup_cycle = cycle;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = apb_request_write;
    paddr   = apb_request_addr;
    pwdata  = apb_request_write ? apb_request_data : 32'(0);
    pstrb   = apb_request_write ? apb_request_strb : 4'h0;
    pprot   = 3'(cycle);
    step();
    penable = 1'b1;
    waited  = 0;
    while (!pready) begin
      step();
      waited++;
      if (waited > 200) $fatal(1, "pready never came for address %h", apb_request_addr);
    end
    apb_response_data   = prdata;
    apb_response_err    = pslverr;
    last_complete_cycle = cycle;
    step();
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    apb_busy = 1'b0;
  end

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    apb_request_write = write;
    apb_request_addr  = addr;
    apb_request_data  = data;
    apb_request_strb  = strb;
    apb_busy          = 1'b1;
    ->apb_start;
    wait (!apb_busy);
    rdata = apb_response_data;
    err   = apb_response_err;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data, output bit err);
    apb(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    write_reg(addr, data, err);
    check(!err, $sformatf("write %h got pslverr", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    bit err;
    read_reg(addr, data, err);
    check(!err, $sformatf("%s: read %h got pslverr", what, addr));
    check(data == expected, $sformatf("%s: read %h gave %h, expected %h", what, addr, data,
                                      expected));
  endtask

  // register map model
  logic [31:0] model_value[int];
  bit          model_armed;
  bit          model_segmented;
  logic [19:0] model_irq_status;
  logic [7:0]  model_link_events;
  logic [NUM_GROUPS-1:0][3:0] model_group_events;
  logic [MAX_LANES-1:0] model_prbs_events;

  function automatic logic [15:0] prbs_addr(input int unsigned lane, input logic [5:0] offset);
    return A_PRBS + 16'(64 * lane) + 16'(offset);
  endfunction

  function automatic reg_info_t info(input logic [15:0] addr);
    reg_info_t result;
    int unsigned offset;
    result = '{access: ACC_NONE, mask: '0, shadowed: 1'b0, group_setup: 1'b0};
    if (addr[1:0] != 0) return result;
    if (addr < 16'h0100) begin
      unique case (addr)
        16'h0000: result.access = ACC_RO;
        16'h0004: result.access = ACC_RO;
        16'h0008: result = '{access: ACC_WO, mask: 32'h3F, shadowed: 1'b0, group_setup: 1'b0};
        16'h000C: result.access = ACC_RO;
        16'h0010: result = '{access: ACC_W1C, mask: 32'(IRQ_MASK), shadowed: 1'b0,
                             group_setup: 1'b0};
        16'h0014: result = '{access: ACC_RW, mask: 32'(IRQ_MASK), shadowed: 1'b0,
                             group_setup: 1'b0};
        16'h0018: result = '{access: ACC_RW, mask: 32'h107, shadowed: 1'b1, group_setup: 1'b0};
        default: result.access = ACC_NONE;
      endcase
    end else if (addr < 16'h0200) begin
      if (int'(addr[7:4]) < NUM_LANES) begin
        if (addr[3:0] == 4'h0) result.access = ACC_RW;
        if (addr[3:0] == 4'h0) result.mask = 32'h0000_FF03;
        if (addr[3:0] == 4'h4) result.access = ACC_RO;
      end
    end else if (addr < 16'h0300) begin
      offset = int'(addr[5:0]);
      result.group_setup = offset <= 'h14;
      unique case (offset)
        'h00: result.mask = 32'h007F_1FF3;
        'h04, 'h08, 'h0C, 'h10: result.mask = '1;
        'h14: result.mask = 32'h0000_FFFF;
        'h1C: result.mask = 32'h0000_000F;
        'h20: result.mask = 32'h0000_0001;
        default: result.mask = '0;
      endcase
      if (offset <= 'h14) result.access = ACC_RW;
      else if (offset == 'h18 || offset == 'h24) result.access = ACC_RO;
      else if (offset == 'h1C) result.access = ACC_W1C;
      else if (offset == 'h20) result.access = ACC_WO;
    end else if (addr >= 16'h1000 && addr < 16'h1800) begin
      if (int'(addr[10:5]) < NUM_MATCHERS) begin
        offset = int'(addr[4:0]);
        result.shadowed = 1'b1;
        if (offset <= 'h0C) result = '{access: ACC_RW, mask: '1, shadowed: 1'b1, group_setup: 1'b0};
        if (offset == 'h10) result = '{access: ACC_RW, mask: addr[5] ? 32'h117F : 32'h017F,
                                       shadowed: 1'b1, group_setup: 1'b0};
        if (offset == 'h14) result.access = ACC_RO;
      end
    end else if (addr >= 16'h2000 && addr < 16'h2200) begin
      offset = int'(addr[5:0]);
      result.shadowed = 1'b1;
      if (offset <= 'h0C) result.mask = 32'h7FFF_FFFF;
      if (offset == 'h10) result.mask = 32'h0000_FFFF;
      if (offset >= 'h14 && offset <= 'h20) result.mask = '1;
      if (offset == 'h24) result.mask = 32'h0000_0307;
      if (offset <= 'h24) result.access = ACC_RW;
    end else if (addr >= 16'h3000 && addr < 16'h3020) begin
      result.shadowed = 1'b1;
      result.access   = ACC_RW;
      result.mask     = (addr < 16'h3010) ? 32'h0000_0701 : 32'h0000_00FF;
    end else if (addr >= 16'h4000 && addr < 16'h4100) begin
      offset = int'(addr[4:0]);
      if (offset <= 'h0C) result = '{access: ACC_RW, mask: '1, shadowed: 1'b1, group_setup: 1'b0};
      if (offset == 'h10) result = '{access: ACC_RW, mask: addr[5] ? 32'h0003_117F : 32'h0003_017F,
                                     shadowed: 1'b1, group_setup: 1'b0};
      if (offset == 'h14) result.access = ACC_RO;
    end else if (DICT_EN && addr >= 16'h5000 && addr < 16'h5030) begin
      unique case (addr)
        A_DICT_COMMAND: result = '{access: ACC_WO, mask: 32'h3, shadowed: 1'b0, group_setup: 1'b0};
        A_DICT_TABLE: result = '{access: ACC_RW, mask: 32'h3, shadowed: 1'b0, group_setup: 1'b0};
        A_DICT_PATTERN_LO, A_DICT_PATTERN_HI: result = '{access: ACC_RW, mask: '1, shadowed: 1'b0,
                                                         group_setup: 1'b0};
        A_DICT_ID: result = '{access: ACC_RW, mask: 32'h7FF, shadowed: 1'b0, group_setup: 1'b0};
        A_DICT_SEARCH: result = '{access: ACC_RW, mask: 32'h3, shadowed: 1'b1, group_setup: 1'b0};
        A_DICT_POSITION: result = '{access: ACC_RW, mask: 32'h3F3F_3F3F, shadowed: 1'b1,
                                    group_setup: 1'b0};
        default: result.access = ACC_RO;
      endcase
    end else if (CAPTURE_EN && addr >= 16'h6000 && addr < A_CAPTURE_END) begin
      unique case (addr)
        A_CAPTURE_CONFIG: result = '{access: ACC_RW, mask: 32'h1, shadowed: 1'b0,
                                     group_setup: 1'b0};
        A_PRETRIGGER_DEPTH: result = '{access: ACC_RW, mask: 32'h7FF, shadowed: 1'b0,
                                       group_setup: 1'b0};
        A_DMA_BASE_LO, A_DMA_BASE_HI: result = '{access: ACC_RW, mask: '1, shadowed: 1'b0,
                                                 group_setup: 1'b0};
        A_SEGMENT_COUNT: result = '{access: ACC_RW, mask: 32'h3F, shadowed: 1'b0,
                                    group_setup: 1'b0};
        A_SEGMENT_INDEX: result = '{access: ACC_RW, mask: 32'h1F, shadowed: 1'b0,
                                    group_setup: 1'b0};
        default: result.access = ACC_RO;
      endcase
    end else if (addr >= A_PRBS && addr < A_PRBS_END && int'(addr[9:6]) < NUM_LANES) begin
      unique case (addr[5:0])
        O_PRBS_CONFIG: result.access = ACC_RW;
        O_PRBS_COMMAND: result.access = ACC_WO;
        O_PRBS_EVENTS: result.access = ACC_W1C;
        O_PRBS_STATUS, O_PRBS_BITS_LO, O_PRBS_BITS_HI, O_PRBS_ERRORS_LO, O_PRBS_ERRORS_HI,
            O_PRBS_LOSS_COUNT:
        result.access = ACC_RO;
        default: result.access = ACC_NONE;
      endcase
      if (addr[5:0] == O_PRBS_CONFIG) result.mask = 32'h003F_FF73;
      if (addr[5:0] == O_PRBS_COMMAND) result.mask = 32'h0000_0003;
      if (addr[5:0] == O_PRBS_EVENTS) result.mask = 32'h0000_0001;
    end else if (addr >= A_LINK && addr < 16'h8040) begin
      unique case (addr[5:0])
        6'h00: result = '{access: ACC_RW, mask: 32'h0000_FF03, shadowed: 1'b0, group_setup: 1'b0};
        6'h04: result = '{access: ACC_RW, mask: 32'h0000_003F, shadowed: 1'b0, group_setup: 1'b0};
        6'h08: result = '{access: ACC_RW, mask: 32'h0000_000F, shadowed: 1'b0, group_setup: 1'b0};
        6'h10: result = '{access: ACC_W1C, mask: 32'h0000_00F1, shadowed: 1'b0, group_setup: 1'b0};
        6'h14: result = '{access: ACC_WO, mask: 32'h0000_0F0F, shadowed: 1'b0, group_setup: 1'b0};
        6'h18, 6'h1C: result.access = ACC_NONE;
        default: result.access = ACC_RO;
      endcase
    end
    return result;
  endfunction

  // deepest pretrigger_depth that S segments leave room for
  function automatic logic [31:0] depth_limit(input logic [31:0] segments);
    return 32'(BUFFER_ENTRIES) / segments - 32'(DEPTH_MARGIN);
  endfunction

  // first index that each selector kind refuses; kinds 5 to 7 refuse every index
  function automatic int unsigned selector_limit(input logic [2:0] kind);
    unique case (kind)
      3'd0: return NUM_MATCHERS;
      3'd1: return NUM_GROUP_MATCHERS;
      3'd2: return 64;
      3'd3: return NUM_XTRIG;
      3'd4: return NUM_LANES;
      default: return 0;
    endcase
  endfunction

  // the last wait cycle of the transfer decides the refusals that depend on a unit state
  function automatic bit refused(input logic [15:0] addr, input logic [31:0] data);
    int unsigned index;
    if (addr == A_CONTROL) begin
      if (data[1] && (data[0] || data[2])) return 1'b1;
      return CAPTURE_EN && (data[0] || data[2]) && capture_state == CAPTURE_DRAINING;
    end
    if (addr == A_PRETRIGGER_DEPTH) return data > depth_limit(stored(A_SEGMENT_COUNT));
    if (addr == A_SEGMENT_COUNT) begin
      if (!(data inside {32'd1, 32'd2, 32'd4, 32'd8, 32'd16, 32'd32})) return 1'b1;
      return depth_limit(data) < stored(A_PRETRIGGER_DEPTH);
    end
    if (addr == A_DMA_BASE_LO) return data[7:0] != '0;
    if (addr == A_DICT_COMMAND) return data[1:0] != 2'd0 && dict_busy_view();
    if (addr >= 16'h2000 && addr < 16'h2200 && addr[5:0] <= 6'h0C) begin
      index = int'(data[7:2]);
      return index >= selector_limit({data[30], data[1:0]});
    end
    if (addr >= A_PRBS && addr < A_PRBS_END && addr[5:0] == O_PRBS_CONFIG) return data[6:4] >= 3'd6;
    if (addr == A_LINK_LATENCY) return data < 2 || data > 63 || stored(A_LINK_RX_ENABLE) != '0;
    return 1'b0;
  endfunction

  function automatic bit expect_error(input bit write, input logic [15:0] addr,
                                      input logic [31:0] data, input logic [3:0] strb);
    reg_info_t reg_info;
    reg_info = info(addr);
    if (reg_info.access == ACC_NONE) return 1'b1;
    if (!write) return 1'b0;
    if (reg_info.access == ACC_RO) return 1'b1;
    if (strb != 4'hF) return 1'b1;
    return refused(addr, data);
  endfunction

  function automatic logic [31:0] stored(input logic [15:0] addr);
    if (model_value.exists(int'(addr))) return model_value[int'(addr)];
    if (addr == A_DICT_POSITION && DICT_EN) return POSITION_RESET;
    if (addr == A_LINK_LATENCY) return 32'd63;
    if (addr == A_SEGMENT_COUNT) return 32'd1;
    return '0;
  endfunction

  // DICT_STATUS as the register file shows it in each cycle, kept for the last cycles
  logic [31:0] dict_view[VIEW_DEPTH];
  bit          engine_view[VIEW_DEPTH];
  bit          command_valid_before = 1'b0;
  pho_dict_result_e model_result;
  logic [DICT_MOVES_W-1:0] model_moves;

  always @(negedge clk) begin
    logic busy;
    busy = engine_busy || regs_dict_cmd.valid || command_valid_before;
    if (rst_n && engine_done) begin
      model_result = engine_result;
      model_moves  = engine_moves;
    end
    if (!rst_n) begin
      model_result = DICT_RESULT_DONE;
      model_moves  = '0;
      busy         = 1'b0;
    end
    dict_view[cycle % VIEW_DEPTH] = {9'd0, model_moves, 6'd0, model_result, 7'd0, busy};
    engine_view[cycle % VIEW_DEPTH] = engine_busy;
    command_valid_before = rst_n && regs_dict_cmd.valid;
  end

  function automatic bit dict_busy_view();
    return engine_busy || regs_dict_cmd.valid || command_valid_before;
  endfunction

  function automatic logic [31:0] model_read(input logic [15:0] addr);
    int unsigned index;
    reg_info_t reg_info;
    reg_info = info(addr);
    if (addr == A_ID) return ID_VALUE;
    if (addr == A_BUILD) return {22'd0, CAPTURE_EN, DICT_EN, 3'd0, 5'(NUM_LANES)};
    if (addr == A_STATUS) return {21'd0, seq_regs_level, 5'd0, 1'b0, seq_regs_stopped,
                                  model_armed};
    if (addr == A_IRQ_STATUS) return 32'(model_irq_status);
    if (addr >= 16'h0100 && addr < 16'h0200 && addr[3:0] == 4'h4) begin
      index = int'(addr[7:4]);
      return {15'd0, ingress_regs_down[index], 6'd0, deskew_regs_skew[index]};
    end
    if (addr >= 16'h0200 && addr < 16'h0300) begin
      index = int'(addr[7:6]);
      if (addr[5:0] == 6'h18) return {12'd0, group_ref_lane[index], 3'd0, group_phase[index],
                                      6'd0, group_state[index]};
      if (addr[5:0] == 6'h1C) return 32'(model_group_events[index]);
      if (addr[5:0] == 6'h24) return merge_regs_suppressed_count[index];
    end
    if (addr >= 16'h1000 && addr < 16'h1800 && addr[4:0] == 5'h14) begin
      return merge_regs_hit_count[int'(addr[10:5])];
    end
    if (addr >= 16'h4000 && addr < 16'h4100 && addr[4:0] == 5'h14) begin
      return merge_regs_group_hit_count[int'(addr[7:5])];
    end
    if (addr == A_DICT_STATUS) return dict_view[(last_setup_cycle + 1) % VIEW_DEPTH];
    if (addr >= A_DICT_HIT_COUNT0 && addr < 16'h5030) begin
      return merge_regs_dict_hit_count[int'(addr[3:2])];
    end
    if (addr == A_CAPTURE_STATUS) return {4'd0, capture_count, 13'd0, capture_skipped, capture_state};
    if (addr == A_DMA_ERROR_COUNT) return capture_errors;
    if (CAPTURE_EN && addr >= A_SEGMENT_STATUS && addr < A_CAPTURE_END) begin
      pho_segment_row_t row;
      row = segment_rows[stored(A_SEGMENT_INDEX)];
      unique case (addr)
        A_SEGMENT_STATUS: return 32'(segments_ended);
        A_TRIGGERS_NOT_CAPTURED: return not_captured;
        A_SEGMENT_ENTRIES: return {5'd0, row.oldest_entry, 4'd0, row.entries_held};
        A_SEGMENT_TRIGGER: return {22'd0, row.group, 3'd0, row.offset};
        A_SEGMENT_TIMESTAMP_LO: return row.timestamp[31:0];
        A_SEGMENT_TIMESTAMP_HI: return {16'd0, row.timestamp[47:32]};
        default: ;
      endcase
    end
    if (addr == A_LINK_STATUS) return {8'd0, link_pulse_time, link_time, 7'd0, link_synced};
    if (addr == A_LINK_EVENTS) return 32'(model_link_events);
    if (addr >= 16'h8020 && addr < 16'h8030) return 32'(link_drop_count[int'(addr[3:2])]);
    if (addr >= 16'h8030 && addr < 16'h8040) begin
      index = int'(addr[3:2]);
      return {15'd0, link_ages[index].seen, link_ages[index].max_age, link_ages[index].min_age};
    end
    if (addr >= A_PRBS && addr < A_PRBS_END) begin
      index = int'(addr[9:6]);
      unique case (addr[5:0])
        O_PRBS_STATUS: return {30'd0, prbs_state[index]};
        O_PRBS_EVENTS: return {31'd0, model_prbs_events[index]};
        O_PRBS_BITS_LO: return prbs_bits[index][31:0];
        O_PRBS_BITS_HI: return prbs_bits[index][63:32];
        O_PRBS_ERRORS_LO: return prbs_errors[index][31:0];
        O_PRBS_ERRORS_HI: return {16'd0, prbs_errors[index][47:32]};
        O_PRBS_LOSS_COUNT: return {16'd0, prbs_loss_count[index]};
        default: ;
      endcase
    end
    if (reg_info.access == ACC_WO) return '0;
    return stored(addr);
  endfunction

  // a write as the map describes it, for registers without side effects
  function automatic void model_write(input logic [15:0] addr, input logic [31:0] data);
    reg_info_t reg_info;
    logic [15:0] config_addr;
    logic [31:0] group_config;
    reg_info = info(addr);
    if (reg_info.access != ACC_RW) return;
    if (reg_info.group_setup) begin
      config_addr  = {addr[15:6], 6'h00};
      group_config = stored(config_addr);
      if (group_config[0]) begin
        if (addr == config_addr) model_value[int'(addr)] = {group_config[31:1], data[0]};
        return;
      end
    end
    model_value[int'(addr)] = data & reg_info.mask;
  endfunction

  // outputs the map predicts for the stored values, checked by one process
  event  outputs_check_start;
  bit    outputs_check_busy = 1'b0;
  string outputs_check_what;

  task automatic check_outputs(input string what);
    outputs_check_what = what;
    outputs_check_busy = 1'b1;
    ->outputs_check_start;
    wait (!outputs_check_busy);
  endtask

  always begin
    string what;
    logic [31:0] word;
    logic [31:0] extra;
    logic [15:0] base;
    pho_match_cfg_t match;
    pho_level_cfg_t level;
    @(outputs_check_start);
    what = outputs_check_what;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      word = stored(16'(16'h0100 + 16 * lane));
      check(regs_ingress_lane_cfg[lane].invert == word[0]
            && regs_ingress_lane_cfg[lane].msb_first == word[1]
            && regs_ingress_lane_cfg[lane].down_limit == word[15:8],
            $sformatf("%s: lane %0d setup", what, lane));
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      base = 16'(16'h0200 + 64 * group);
      word = stored(base);
      check(regs_deskew_group_cfg[group].enable == word[0]
            && regs_deskew_group_cfg[group].auto_realign == word[1]
            && regs_deskew_group_cfg[group].first_lane == word[7:4]
            && regs_deskew_group_cfg[group].lane_count == word[12:8]
            && regs_deskew_group_cfg[group].marker_len == word[22:16]
            && regs_deskew_group_cfg[group].marker == {stored(base + 8), stored(base + 4)}
            && regs_deskew_group_cfg[group].marker_mask == {stored(base + 16), stored(base + 12)}
            && regs_deskew_group_cfg[group].marker_period == 16'(stored(base + 20)),
            $sformatf("%s: group %0d setup", what, group));
    end
    for (int matcher = 0; matcher < NUM_LANE_MATCHERS; matcher++) begin
      base = 16'(16'h1000 + 32 * matcher);
      match.pattern   = {stored(base + 4), stored(base)};
      match.mask      = {stored(base + 12), stored(base + 8)};
      word            = stored(base + 16);
      match.length    = word[6:0];
      match.not_equal = word[8];
      match.chain     = (matcher % 2 == 1) && word[12];
      check(regs_match_shadow_cfg[matcher] == match,
            $sformatf("%s: matcher %0d setup", what, matcher));
    end
    for (int index = 0; index < NUM_LEVELS; index++) begin
      base = 16'(16'h2000 + 64 * index);
      for (int selector = 0; selector < NUM_SELECTORS; selector++) begin
        word = stored(16'(base + 4 * selector));
        level.selector[selector].kind         = pho_sel_kind_e'({word[30], word[1:0]});
        level.selector[selector].index        = word[7:2];
        level.selector[selector].dict_id      = word[18:8];
        level.selector[selector].dict_id_mask = word[29:19];
      end
      level.truth_table    = 16'(stored(base + 16));
      level.count          = stored(base + 20);
      level.min_distance   = stored(base + 24);
      level.max_distance   = stored(base + 28);
      level.timeout        = stored(base + 32);
      extra                = stored(base + 36);
      level.restart_level  = extra[2:0];
      level.distance_group = extra[9:8];
      check(regs_seq_shadow_level_cfg[index] == level,
            $sformatf("%s: level %0d setup", what, index));
    end
    word = stored(A_SEQ_CONFIG);
    check(regs_seq_shadow_cfg.final_level == word[2:0] && regs_seq_shadow_cfg.continuous == word[8],
          $sformatf("%s: sequencer setup", what));
    for (int index = 0; index < NUM_TRIG_OUT; index++) begin
      word = stored(16'(16'h3000 + 4 * index));
      check(regs_io_shadow_trig_cfg[index].enable == word[0]
            && regs_io_shadow_trig_cfg[index].level == word[10:8],
            $sformatf("%s: trigger output %0d setup", what, index));
    end
    for (int index = 0; index < NUM_XTRIG; index++) begin
      word = stored(16'(16'h3010 + 4 * index));
      check(regs_io_shadow_xtrig_cfg[index].enable == word[0]
            && regs_io_shadow_xtrig_cfg[index].invert == word[1]
            && regs_io_shadow_xtrig_cfg[index].edge_detect == word[2]
            && regs_io_shadow_xtrig_link_cfg[index].source == word[3]
            && regs_io_shadow_xtrig_link_cfg[index].link_mask == word[7:4],
            $sformatf("%s: cross-trigger %0d setup", what, index));
    end
    for (int matcher = 0; matcher < NUM_GROUP_MATCHERS; matcher++) begin
      pho_group_match_cfg_t group_match;
      base = 16'(16'h4000 + 32 * matcher);
      group_match.match.pattern   = {stored(base + 4), stored(base)};
      group_match.match.mask      = {stored(base + 12), stored(base + 8)};
      word                        = stored(base + 16);
      group_match.match.length    = word[6:0];
      group_match.match.not_equal = word[8];
      group_match.match.chain     = (matcher % 2 == 1) && word[12];
      group_match.group           = word[17:16];
      check(regs_group_shadow_cfg[matcher] == group_match,
            $sformatf("%s: group matcher %0d setup", what, matcher));
    end
    if (DICT_EN) begin
      word = stored(A_DICT_POSITION);
      check(regs_dict_shadow_cfg.group == stored(A_DICT_SEARCH) && regs_dict_shadow_cfg.position
            == {word[29:24], word[21:16], word[13:8], word[5:0]},
            $sformatf("%s: dictionary search setup", what));
      check(regs_dict_cmd.table_index == stored(A_DICT_TABLE)
            && regs_dict_cmd.pattern == {stored(A_DICT_PATTERN_HI), stored(A_DICT_PATTERN_LO)}
            && regs_dict_cmd.id == stored(A_DICT_ID),
            $sformatf("%s: dictionary command operands", what));
    end else begin
      check(regs_dict_shadow_cfg == '0 && regs_dict_cmd == '0,
            $sformatf("%s: dictionary outputs of the trigger-only build", what));
    end
    if (CAPTURE_EN) begin
      check(regs_capture_cfg.enable == stored(A_CAPTURE_CONFIG)
            && regs_capture_cfg.pretrigger_depth == stored(A_PRETRIGGER_DEPTH)
            && regs_capture_cfg.dma_base == {stored(A_DMA_BASE_HI), stored(A_DMA_BASE_LO)}
            && (32'd1 << regs_capture_cfg.segment_shift) == stored(A_SEGMENT_COUNT)
            && regs_capture_cfg.segment_index == stored(A_SEGMENT_INDEX),
            $sformatf("%s: capture setup", what));
    end else begin
      check(regs_capture_cfg == '0, $sformatf("%s: capture outputs of the trigger-only build",
                                              what));
    end
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      word = (lane < NUM_LANES) ? stored(prbs_addr(lane, O_PRBS_CONFIG)) : '0;
      check(regs_prbs_cfg[lane].enable == word[0]
            && regs_prbs_cfg[lane].invert == word[1]
            && regs_prbs_cfg[lane].polynomial == word[6:4]
            && regs_prbs_cfg[lane].lock_count == word[15:8]
            && regs_prbs_cfg[lane].loss_threshold == word[21:16],
            $sformatf("%s: PRBS checker %0d settings", what, lane));
    end
    word = stored(A_LINK);
    check(regs_xlink_cfg.sync_enable == word[0] && regs_xlink_cfg.continuous == word[1]
          && regs_xlink_cfg.sync_load == word[15:8]
          && regs_xlink_cfg.latency == stored(A_LINK_LATENCY)
          && regs_xlink_cfg.rx_enable == stored(A_LINK_RX_ENABLE),
          $sformatf("%s: link settings", what));
    check(regs_all_ctrl_s0.armed == model_armed, $sformatf("%s: armed level", what));
    check(regs_all_ctrl_s0.segmented == model_segmented, $sformatf("%s: segmented level", what));
    outputs_check_busy = 1'b0;
  end

  // every mapped address, in order
  function automatic void mapped_addresses(ref logic [15:0] list[$]);
    list.delete();
    for (int addr = 0; addr < 32'h1_0000; addr += 4) begin
      if (info(16'(addr)).access != ACC_NONE) list.push_back(16'(addr));
    end
  endfunction

  task automatic randomize_inputs();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ingress_regs_down[lane] = 1'($urandom);
      deskew_regs_skew[lane]  = SKEW_W'($urandom);
    end
    for (int matcher = 0; matcher < NUM_LANE_MATCHERS; matcher++) begin
      merge_regs_hit_count[matcher] = $urandom;
    end
    for (int matcher = 0; matcher < NUM_GROUP_MATCHERS; matcher++) begin
      merge_regs_group_hit_count[matcher] = $urandom;
    end
    for (int port = 0; port < NUM_DICT_PORTS; port++) begin
      merge_regs_dict_hit_count[port] = $urandom;
    end
    capture_state  = pho_capture_state_e'(2'($urandom));
    capture_count  = CAPTURE_COUNT_W'($urandom);
    capture_skipped = 1'($urandom);
    capture_errors = $urandom;
    segments_ended = SEGMENT_COUNT_W'($urandom % (MAX_SEGMENTS + 1));
    not_captured   = $urandom;
    foreach (segment_rows[row]) begin
      segment_rows[row] = $bits(pho_segment_row_t)'({$urandom, $urandom, $urandom});
      if (row >= segments_ended) segment_rows[row] = '0;
    end
    link_synced     = 1'($urandom);
    link_time       = LINK_TIME_W'($urandom);
    link_pulse_time = LINK_TIME_W'($urandom);
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_drop_count[link] = LINK_DROP_COUNT_W'($urandom);
      link_ages[link]       = 1'($urandom) ? {1'b1, 16'($urandom)} : '0;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      merge_regs_suppressed_count[group] = $urandom;
      group_state[group]    = pho_align_state_e'(2'($urandom));
      group_phase[group]    = OFFSET_W'($urandom);
      group_ref_lane[group] = LANE_IDX_W'($urandom);
    end
    seq_regs_level = LEVEL_IDX_W'($urandom);
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      prbs_state[lane]      = 2'($urandom);
      prbs_bits[lane]       = {$urandom, $urandom};
      prbs_errors[lane]     = 48'({$urandom, $urandom});
      prbs_loss_count[lane] = 16'($urandom);
    end
  endtask

  function automatic void model_arm();
    model_armed     = 1'b1;
    model_segmented = CAPTURE_EN && stored(A_CAPTURE_CONFIG)[0] && stored(A_SEGMENT_COUNT) > 1;
  endfunction

  function automatic void model_disarm();
    model_armed     = 1'b0;
    model_segmented = 1'b0;
  endfunction

  function automatic void reset_model();
    model_value.delete();
    model_armed        = 1'b0;
    model_segmented    = 1'b0;
    model_irq_status   = '0;
    model_link_events  = '0;
    model_group_events = '0;
    model_prbs_events  = '0;
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    step(cycles);
    rst_n = 1'b1;
    reset_model();
  endtask

  // a value that the register takes, close to the one given
  function automatic logic [31:0] acceptable(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] value;
    value = data;
    if (addr == A_PRETRIGGER_DEPTH) value = data % (depth_limit(stored(A_SEGMENT_COUNT)) + 1);
    if (addr == A_SEGMENT_COUNT) begin
      value = 32'd1 << (data % 6);
      while (refused(addr, value)) value >>= 1;
    end
    if (addr == A_DMA_BASE_LO) value[7:0] = '0;
    if (addr == A_LINK_LATENCY) value = 32'(2 + data % 62);
    if (refused(addr, value) && addr >= A_PRBS && addr < A_PRBS_END) value[6] = 1'b0;
    if (refused(addr, value)) {value[30], value[1:0]} = 3'd2;
    return value;
  endfunction

  // a read whose expected value is taken from the model once the transfer is over
  task automatic check_read(input logic [15:0] addr, input string what);
    logic [31:0] data;
    bit err;
    read_reg(addr, data, err);
    check(!err, $sformatf("%s: read %h got pslverr", what, addr));
    check(data == model_read(addr), $sformatf("%s: read %h gave %h, expected %h", what, addr,
                                              data, model_read(addr)));
  endtask

  // reset values, access types and error responses over the whole map
  task automatic test_map();
    logic [15:0] list[$];
    logic [31:0] data;
    logic [31:0] pattern;
    bit err;
    reg_info_t reg_info;

    randomize_inputs();
    check_outputs("reset");
    mapped_addresses(list);
    foreach (list[position]) begin
      check_read(list[position], "reset value");
      check(last_complete_cycle - last_setup_cycle == ACCESS_CYCLES, "read wait states");
    end

    // stored registers take the written bits
    foreach (list[position]) begin
      reg_info = info(list[position]);
      if (reg_info.access != ACC_RW) continue;
      pattern = acceptable(list[position], $urandom);
      write_reg(list[position], pattern, err);
      check(!err, $sformatf("write %h got pslverr", list[position]));
      check(last_complete_cycle - last_setup_cycle == ACCESS_CYCLES, "write wait states");
      model_write(list[position], pattern);
      check_read(list[position], "read back");
    end
    check_outputs("after writes");

    // read-only registers refuse writes and keep their value
    foreach (list[position]) begin
      reg_info = info(list[position]);
      if (reg_info.access != ACC_RO) continue;
      write_reg(list[position], $urandom, err);
      check(err, $sformatf("write to read-only %h accepted", list[position]));
      check_read(list[position], "read-only after write");
    end

    // every word address of the space, read
    for (int addr = 0; addr < 32'h1_0000; addr += 4) begin
      read_reg(16'(addr), data, err);
      check(err == expect_error(1'b0, 16'(addr), '0, 4'h0),
            $sformatf("read %h pslverr %0d", addr, err));
      if (!err) check(data == model_read(16'(addr)), $sformatf("read %h data %h", addr, data));
      else check(data == '0, $sformatf("read %h with error gave data", addr));
    end

    // writes to unmapped and reserved words change nothing
    for (int addr = 0; addr < 32'h1_0000; addr += 4) begin
      if (info(16'(addr)).access != ACC_NONE) continue;
      if (addr >= 32'h7000 && (addr % 32'h40) != 0) continue;
      write_reg(16'(addr), $urandom, err);
      check(err, $sformatf("write to unmapped %h accepted", addr));
    end
    check_outputs("after unmapped writes");
    clear_logs();
  endtask

  // PSLVERR cases named one by one
  task automatic test_errors();
    logic [31:0] data;
    bit err;
    logic [15:0] rw_addr[$];
    logic [15:0] unit_holes[$];

    unit_holes = '{16'h4018, 16'h401C, 16'h40F8, 16'h4100, 16'h4FFC, 16'h7024, 16'h703C, 16'h73FC,
                   16'h7400, 16'h7FFC, 16'h8018, 16'h801C, 16'h8040, 16'h8FFC, 16'h9000,
                   16'hFFFC};
    if (NUM_LANES < MAX_LANES) begin
      unit_holes = {unit_holes, prbs_addr(NUM_LANES, O_PRBS_CONFIG),
                    prbs_addr(NUM_LANES, O_PRBS_STATUS), prbs_addr(NUM_LANES, O_PRBS_LOSS_COUNT)};
    end
    if (DICT_EN) unit_holes = {unit_holes, 16'h5030, 16'h503C, 16'h5100, 16'h5FFC};
    if (CAPTURE_EN) unit_holes = {unit_holes, 16'h6038, 16'h603C, 16'h6100, 16'h6FFC};

    rw_addr = '{16'h0014, 16'h0100, 16'h0204, 16'h1000, 16'h2014, 16'h3000, 16'h4010, 16'h7000};
    if (DICT_EN) rw_addr.push_back(A_DICT_POSITION);
    if (CAPTURE_EN) rw_addr.push_back(A_DMA_BASE_LO);

    // misaligned addresses
    foreach (rw_addr[position]) begin
      for (int low = 1; low < 4; low++) begin
        read_reg(rw_addr[position] + 16'(low), data, err);
        check(err, $sformatf("misaligned read %h accepted", rw_addr[position] + 16'(low)));
        write_reg(rw_addr[position] + 16'(low), 32'hFFFF_FFFF, err);
        check(err, $sformatf("misaligned write %h accepted", rw_addr[position] + 16'(low)));
      end
    end

    // partial strobes
    foreach (rw_addr[position]) begin
      for (int strb = 0; strb < 15; strb++) begin
        logic [31:0] unused;
        apb(1'b1, rw_addr[position], $urandom, 4'(strb), unused, err);
        check(err, $sformatf("write %h with strobe %h accepted", rw_addr[position], strb));
      end
      check_read(rw_addr[position], "after partial strobe");
    end
    check_outputs("after refused strobes");

    // unmapped words of the unit windows, and every word of a window whose unit is not built
    foreach (unit_holes[position]) begin
      read_reg(unit_holes[position], data, err);
      check(err && data == '0, $sformatf("unmapped %h read accepted", unit_holes[position]));
      write_reg(unit_holes[position], 32'h1, err);
      check(err, $sformatf("unmapped %h write accepted", unit_holes[position]));
    end
    for (int addr = 32'h5000; addr < 32'h7000; addr += 4) begin
      if ((addr < 32'h6000 && DICT_EN) || (addr >= 32'h6000 && CAPTURE_EN)) continue;
      if ((addr % 32'h100) >= 32'h40) continue;
      read_reg(16'(addr), data, err);
      check(err && data == '0, $sformatf("window of a unit not built: read %h accepted", addr));
      write_reg(16'(addr), 32'h0000_0101, err);
      check(err, $sformatf("window of a unit not built: write %h accepted", addr));
    end
    check_outputs("after unit window errors");
    if (!CAPTURE_EN) test_capture_absent();

    // refused selector indexes, with the highest accepted ones
    write_reg(16'h2000, {24'd0, 6'd8, 2'd1}, err);
    check(err, "group matcher selector 8 accepted");
    write_reg(16'h2004, {24'd0, 6'd4, 2'd3}, err);
    check(err, "cross-trigger selector 4 accepted");
    write_reg(16'h2008, {24'd0, 6'd7, 2'd1}, err);
    check(!err, "group matcher selector 7 refused");
    model_write(16'h2008, {24'd0, 6'd7, 2'd1});
    write_reg(16'h200C, {24'd0, 6'd3, 2'd3}, err);
    check(!err, "cross-trigger selector 3 refused");
    model_write(16'h200C, {24'd0, 6'd3, 2'd3});
    write_reg(16'h2040, {24'd0, 6'(NUM_MATCHERS - 1), 2'd0}, err);
    check(!err, "last lane matcher selector refused");
    model_write(16'h2040, {24'd0, 6'(NUM_MATCHERS - 1), 2'd0});
    if (NUM_MATCHERS < 64) begin
      write_reg(16'h2044, {24'd0, 6'(NUM_MATCHERS), 2'd0}, err);
      check(err, "absent lane matcher selector accepted");
    end
    write_reg(16'h2048, {2'd0, 11'h7FF, 11'h7FF, 6'h3F, 2'd2}, err);
    check(!err, "dictionary selector refused");
    model_write(16'h2048, {2'd0, 11'h7FF, 11'h7FF, 6'h3F, 2'd2});
    check_read(16'h2000, "refused selector kept");
    step(FLIGHT);
    check_outputs("after selector writes");

    // refused command combinations do nothing
    clear_logs();
    write_reg(A_CONTROL, C_ARM | C_DISARM, err);
    check(err, "arm with disarm accepted");
    write_reg(A_CONTROL, C_REARM | C_DISARM | C_COMMIT, err);
    check(err, "rearm with disarm accepted");
    step(2);
    check(pulse_log[P_ARM].size() == 0 && pulse_log[P_DISARM].size() == 0 && pulse_log[P_REARM].size() == 0
          && pulse_log[P_COMMIT].size() == 0, "refused command pulsed");
    check(!regs_all_ctrl_s0.armed, "refused command armed");

    // write-only registers read as zero
    expect_read(A_CONTROL, '0, "CONTROL read");
    expect_read(16'h0220, '0, "GROUP_REALIGN read");
  endtask

  // group setup is frozen while the group is enabled
  task automatic test_group_gate();
    logic [15:0] base;
    base = 16'h0240;
    write_ok(base, 32'h0000_0000);
    model_write(base, 32'h0000_0000);
    write_ok(base, 32'h0000_0000);
    model_write(base, 32'h0000_0000);
    expect_read(base, 32'h0000_0000, "group disabled and cleared");
    write_ok(base, 32'h0040_0400);
    model_write(base, 32'h0040_0400);
    write_ok(base + 4, 32'h1234_5678);
    model_write(base + 4, 32'h1234_5678);
    write_ok(base + 20, 32'h0000_0030);
    model_write(base + 20, 32'h0000_0030);
    write_ok(base, 32'h0040_0401);
    model_write(base, 32'h0040_0401);
    write_ok(base + 4, 32'h8765_4321);
    model_write(base + 4, 32'h8765_4321);
    write_ok(base + 20, 32'h0000_0040);
    model_write(base + 20, 32'h0000_0040);
    write_ok(base, 32'h0020_0813);
    model_write(base, 32'h0020_0813);
    check(stored(base) == 32'h0040_0401, "model keeps the frozen setup");
    expect_read(base, 32'h0040_0401, "enabled group setup frozen");
    expect_read(base + 4, 32'h1234_5678, "enabled group marker frozen");
    expect_read(base + 20, 32'h0000_0030, "enabled group period frozen");
    check_outputs("enabled group");

    // disable through the same register, other fields stay
    write_ok(base, 32'h0020_0812);
    model_write(base, 32'h0020_0812);
    expect_read(base, 32'h0040_0400, "disable keeps setup");
    write_ok(base + 4, 32'hCAFE_F00D);
    model_write(base + 4, 32'hCAFE_F00D);
    expect_read(base + 4, 32'hCAFE_F00D, "disabled group marker written");
    check_outputs("disabled group");
  endtask

  // sticky events and their clear
  task automatic clear_with_event(input logic [15:0] addr, input logic [31:0] data,
                                  input int offset, input logic [NUM_GROUPS-1:0][3:0] groups,
                                  input logic [NUM_TRIG_OUT-1:0] triggers);
    bit err;
    inject_group   = groups;
    inject_trigger = triggers;
    inject_cycle   = cycle + ACCESS_CYCLES + 32'(offset);
    write_reg(addr, data, err);
    check(!err, $sformatf("clear %h got pslverr", addr));
    check(last_complete_cycle == last_setup_cycle + ACCESS_CYCLES, "clear wait states");
    step(2);
    inject_cycle = 0;
  endtask

  task automatic pulse_events(input logic [NUM_GROUPS-1:0][3:0] groups,
                              input logic [NUM_TRIG_OUT-1:0] triggers);
    inject_group   = groups;
    inject_trigger = triggers;
    inject_cycle   = cycle + 1;
    step(3);
    inject_cycle = 0;
  endtask

  function automatic logic [12:0] irq_bits(input logic [NUM_GROUPS-1:0][3:0] groups,
                                           input logic [NUM_TRIG_OUT-1:0] triggers,
                                           input bit stopped);
    logic [12:0] bits;
    bits = '0;
    bits[3:0] = triggers;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      bits[4+group] = groups[group][0];
      bits[8+group] = |groups[group][3:1];
    end
    bits[12] = stopped;
    return bits;
  endfunction

  task automatic test_w1c();
    logic [NUM_GROUPS-1:0][3:0] groups;
    logic [NUM_TRIG_OUT-1:0] triggers;
    int unsigned event_cycle;

    // every source sets its bits
    expect_read(A_IRQ_STATUS, '0, "irq status idle");
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int kind = 0; kind < 4; kind++) begin
        groups = '0;
        groups[group][kind] = 1'b1;
        pulse_events(groups, '0);
        model_group_events[group][kind] = 1'b1;
        model_irq_status |= irq_bits(groups, '0, 1'b0);
        expect_read(16'(16'h021C + 64 * group), 32'(model_group_events[group]), "group event set");
        expect_read(A_IRQ_STATUS, 32'(model_irq_status), "irq status set by group");
      end
    end
    for (int index = 0; index < NUM_TRIG_OUT; index++) begin
      pulse_events('0, 4'(1 << index));
      model_irq_status |= irq_bits('0, 4'(1 << index), 1'b0);
      expect_read(A_IRQ_STATUS, 32'(model_irq_status), "irq status set by trigger");
    end
    seq_regs_stopped = 1'b1;
    step(2);
    model_irq_status[12] = 1'b1;
    expect_read(A_IRQ_STATUS, 32'(model_irq_status), "irq status set by stop");
    check_read(A_STATUS, "status stopped");

    // writing zeros clears nothing
    clear_with_event(A_IRQ_STATUS, '0, 0, '0, '0);
    expect_read(A_IRQ_STATUS, 32'(model_irq_status), "zero write");

    // the clear of a stopped flag that stays high does not bring it back
    clear_with_event(A_IRQ_STATUS, 32'h1000, 0, '0, '0);
    model_irq_status[12] = 1'b0;
    expect_read(A_IRQ_STATUS, 32'(model_irq_status), "stop cleared while stopped");
    seq_regs_stopped = 1'b0;
    step(2);

    // an event in the clear cycle wins, one cycle earlier it does not
    for (int offset = -1; offset <= 1; offset++) begin
      for (int index = 0; index < NUM_TRIG_OUT; index++) begin
        clear_with_event(A_IRQ_STATUS, 32'(1 << index), offset, '0, 4'(1 << index));
        model_irq_status[index] = (offset >= 0);
        expect_read(A_IRQ_STATUS, 32'(model_irq_status),
                    $sformatf("trigger %0d event at clear offset %0d", index, offset));
      end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        groups = '0;
        groups[group] = 4'b0101;
        clear_with_event(16'(16'h021C + 64 * group), 32'hF, offset, groups, '0);
        model_group_events[group] = (offset >= 0) ? 4'b0101 : 4'b0000;
        model_irq_status |= irq_bits(groups, '0, 1'b0);
        expect_read(16'(16'h021C + 64 * group), 32'(model_group_events[group]),
                    $sformatf("group %0d event at clear offset %0d", group, offset));
        clear_with_event(A_IRQ_STATUS, {19'd0, irq_bits(groups, '0, 1'b0)}, offset, groups, '0);
        if (offset < 0) model_irq_status &= ~irq_bits(groups, '0, 1'b0);
        model_group_events[group] = 4'b0101;
        expect_read(A_IRQ_STATUS, 32'(model_irq_status),
                    $sformatf("group %0d irq at clear offset %0d", group, offset));
      end
    end

    // interrupt follows status and enable
    clear_with_event(A_IRQ_STATUS, 32'hFFFF, -5, '0, '0);
    model_irq_status = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      clear_with_event(16'(16'h021C + 64 * group), 32'hF, -5, '0, '0);
      model_group_events[group] = '0;
    end
    expect_read(A_IRQ_STATUS, '0, "all cleared");
    write_ok(A_IRQ_ENABLE, 32'h0000_0004);
    model_write(A_IRQ_ENABLE, 32'h0000_0004);
    step(3);
    check(!irq, "irq without status");
    triggers = 4'b0010;
    inject_trigger = triggers;
    inject_group   = '0;
    inject_cycle   = cycle + 1;
    event_cycle    = cycle + 1;
    while (cycle < event_cycle + 4) begin
      check(!irq, "irq from a disabled source");
      step();
    end
    inject_cycle = 0;
    triggers = 4'b0100;
    inject_trigger = triggers;
    inject_cycle   = cycle + 1;
    event_cycle    = cycle + 1;
    while (cycle < event_cycle + 4) begin
      check(irq == (cycle >= event_cycle + 2), $sformatf("irq timing, event in %0d", event_cycle));
      step();
    end
    inject_cycle = 0;
    clear_with_event(A_IRQ_STATUS, 32'h4, -5, '0, '0);
    event_cycle = last_complete_cycle;
    check(!irq, "irq after clear");
    model_irq_status = 13'b0_0000_0000_0010;
    expect_read(A_IRQ_STATUS, 32'(model_irq_status), "other status kept");
    write_ok(A_IRQ_ENABLE, 32'h0000_0002);
    model_write(A_IRQ_ENABLE, 32'h0000_0002);
    step();
    check(irq, "irq after enable");
    clear_with_event(A_IRQ_STATUS, 32'h2, -5, '0, '0);
    model_irq_status = '0;
    step();
    check(!irq, "irq after last clear");
  endtask

  // command pulses, armed level and the commit token
  task automatic expect_pulse(input int unsigned kind, input int unsigned expected,
                              input string what);
    step();
    check(pulse_log[kind].size() == 1, $sformatf("%s: %0d pulses", what, pulse_log[kind].size()));
    if (pulse_log[kind].size() > 0) begin
      check(pulse_log[kind][0] == expected,
            $sformatf("%s: pulse in %0d, expected %0d", what, pulse_log[kind][0], expected));
    end
    pulse_log[kind].delete();
  endtask

  task automatic test_commands();
    int unsigned complete;

    clear_logs();
    write_ok(A_CONTROL, C_ARM);
    complete = last_complete_cycle;
    model_arm();
    step(2);
    expect_pulse(P_ARM, complete + 1, "arm");
    check(regs_all_ctrl_s0.armed, "armed after arm");
    check_read(A_STATUS, "status armed");

    write_ok(A_CONTROL, C_REARM);
    expect_pulse(P_REARM, last_complete_cycle + 1, "rearm while armed");
    write_ok(A_CONTROL, C_ARM);
    expect_pulse(P_ARM, last_complete_cycle + 1, "arm while armed");

    write_ok(A_CONTROL, C_DISARM);
    complete = last_complete_cycle;
    model_disarm();
    expect_pulse(P_DISARM, complete + 1, "disarm");
    check(!regs_all_ctrl_s0.armed, "disarmed");

    write_ok(A_CONTROL, C_REARM);
    step(2);
    check(pulse_log[P_REARM].size() == 0, "rearm while disarmed pulsed");

    write_ok(A_CONTROL, C_CLEAR_HITS);
    expect_pulse(P_CLEAR_HITS, last_complete_cycle + 1, "clear hit counters");
    write_ok(A_CONTROL, C_CLEAR_SUPPRESSED);
    expect_pulse(P_CLEAR_SUPPRESSED, last_complete_cycle + 1, "clear suppressed counters");
    write_ok(A_CONTROL, C_CLEAR_HITS | C_CLEAR_SUPPRESSED);
    expect_pulse(P_CLEAR_HITS, last_complete_cycle + 1, "both clears, hits");
    expect_pulse(P_CLEAR_SUPPRESSED, last_complete_cycle + 1, "both clears, suppressed");

    // arm and commit together pulse in one cycle
    write_ok(A_CONTROL, C_ARM | C_COMMIT);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "arm with commit");
    expect_pulse(P_COMMIT, last_complete_cycle + 1, "commit with arm");
    step(FLIGHT);

    // realign commands
    for (int group = 0; group < NUM_GROUPS; group++) begin
      write_ok(16'(16'h0220 + 64 * group), 32'h1);
      expect_pulse(P_REALIGN + group, last_complete_cycle + 1, "realign");
      write_ok(16'(16'h0220 + 64 * group), 32'h0);
      step(2);
      check(pulse_log[P_REALIGN+group].size() == 0, "realign with zero pulsed");
    end
    check(pulse_log[P_ARM].size() == 0 && pulse_log[P_DISARM].size() == 0 && pulse_log[P_REARM].size() == 0
          && pulse_log[P_COMMIT].size() == 0, "stray pulses");
    check_outputs("after commands");

    write_ok(A_CONTROL, C_DISARM);
    model_disarm();
    expect_pulse(P_DISARM, last_complete_cycle + 1, "final disarm");
  endtask

  task automatic test_commit();
    int unsigned token;
    logic [31:0] data;
    logic [15:0] shadow_addr;
    bit err;

    // token cycle and busy flag
    clear_logs();
    write_ok(A_CONTROL, C_COMMIT);
    token = last_complete_cycle + 1;
    expect_pulse(P_COMMIT, token, "commit");
    read_reg(A_STATUS, data, err);
    check(data[2], "commit_busy after commit");
    step(FLIGHT);
    read_reg(A_STATUS, data, err);
    check(!data[2], "commit_busy after token");

    // shadow writes started at every point of the flight
    for (int start = 0; start <= FLIGHT; start++) begin
      clear_logs();
      write_ok(A_CONTROL, C_COMMIT);
      token = last_complete_cycle + 1;
      while (cycle < token + 32'(start)) step();
      shadow_addr = 16'(16'h1000 + 32 * ($urandom % NUM_MATCHERS));
      data = $urandom;
      write_ok(shadow_addr, data);
      model_write(shadow_addr, data);
      check(last_complete_cycle == ((token + 32'(start) + ACCESS_CYCLES > token + FLIGHT)
                                    ? token + 32'(start) + ACCESS_CYCLES : token + FLIGHT),
            $sformatf("shadow write started at Tc+%0d completed at Tc+%0d", start,
                      last_complete_cycle - token));
      check_outputs("shadow write after token");
      expect_pulse(P_COMMIT, token, "commit before shadow write");
    end

    // the output holds its old value until the write completes
    clear_logs();
    write_ok(A_CONTROL, C_COMMIT);
    token = last_complete_cycle + 1;
    fork
      begin
        write_ok(16'h2014, 32'h0BAD_CAFE);
      end
      begin
        while (cycle <= token + FLIGHT) begin
          check(regs_seq_shadow_level_cfg[0].count == stored(16'h2014), "shadow changed early");
          step();
        end
        check(regs_seq_shadow_level_cfg[0].count == 32'h0BAD_CAFE, "shadow not written");
      end
    join
    model_write(16'h2014, 32'h0BAD_CAFE);
    check(last_complete_cycle == token + FLIGHT, "held level write");

    // other accesses pass a token in flight
    write_ok(A_CONTROL, C_COMMIT);
    token = last_complete_cycle + 1;
    write_ok(16'h0100, 32'h0000_1203);
    model_write(16'h0100, 32'h0000_1203);
    check(last_complete_cycle == token + ACCESS_CYCLES, "lane write held by token");
    expect_read(16'h2014, 32'h0BAD_CAFE, "shadow read during flight");
    check(last_complete_cycle < token + FLIGHT, "shadow read held by token");
    write_ok(A_SEQ_CONFIG, 32'h105);
    model_write(A_SEQ_CONFIG, 32'h105);
    check(last_complete_cycle == token + FLIGHT, "SEQ_CONFIG write not held");
    write_ok(16'h3000, 32'h301);
    model_write(16'h3000, 32'h301);
    write_ok(16'h301C, 32'h7);
    model_write(16'h301C, 32'h7);
    check_outputs("after trigger output writes");

    // a second commit waits for the first token
    clear_logs();
    write_ok(A_CONTROL, C_COMMIT);
    token = last_complete_cycle + 1;
    write_ok(A_CONTROL, C_COMMIT);
    check(last_complete_cycle == token + FLIGHT, "second commit completion");
    step(2);
    check(pulse_log[P_COMMIT].size() == 2, "two commit pulses");
    if (pulse_log[P_COMMIT].size() == 2) begin
      check(pulse_log[P_COMMIT][0] == token && pulse_log[P_COMMIT][1] == token + FLIGHT + 1,
            "second commit pulse cycle");
    end

    // a refused shadow write is held the same way and changes nothing
    write_ok(A_CONTROL, C_COMMIT);
    token = last_complete_cycle + 1;
    write_reg(16'h2000, {24'd0, 6'd9, 2'd1}, err);
    check(err, "refused selector during flight accepted");
    check(last_complete_cycle == token + FLIGHT, "refused shadow write hold");
    step(FLIGHT);
    check_outputs("after commit tests");
    clear_logs();
  endtask

  // group matcher, dictionary and capture setup waits for the token like the other shadows
  task automatic test_unit_commit();
    logic [15:0] held[$];
    logic [15:0] passing[$];
    logic [31:0] data;
    int unsigned token;
    int unsigned start;

    for (int word = 0; word < 5; word++) begin
      held.push_back(16'(16'h4000 + 32 * ($urandom % NUM_GROUP_MATCHERS) + 4 * word));
    end
    if (DICT_EN) held = {held, A_DICT_SEARCH, A_DICT_POSITION};
    passing = '{};
    if (DICT_EN) passing = {passing, A_DICT_TABLE, A_DICT_PATTERN_LO, A_DICT_ID};
    if (CAPTURE_EN) begin
      passing = {passing, A_CAPTURE_CONFIG, A_PRETRIGGER_DEPTH, A_DMA_BASE_HI, A_SEGMENT_COUNT,
                 A_SEGMENT_INDEX};
    end

    foreach (held[position]) begin
      write_ok(A_CONTROL, C_COMMIT);
      token = last_complete_cycle + 1;
      step(3);
      data = acceptable(held[position], $urandom);
      write_ok(held[position], data);
      model_write(held[position], data);
      check(last_complete_cycle == token + FLIGHT,
            $sformatf("shadow write %h completed at Tc+%0d", held[position],
                      last_complete_cycle - token));
      check_outputs("unit shadow write after token");
    end

    foreach (passing[position]) begin
      write_ok(A_CONTROL, C_COMMIT);
      token = last_complete_cycle + 1;
      step(3);
      start = cycle;
      data = acceptable(passing[position], $urandom);
      write_ok(passing[position], data);
      model_write(passing[position], data);
      check(last_complete_cycle == start + ACCESS_CYCLES,
            $sformatf("unshadowed write %h held by the token", passing[position]));
      check_read(16'(16'h4014 + 32 * ($urandom % NUM_GROUP_MATCHERS)), "group hit count in flight");
      check(last_complete_cycle < token + FLIGHT, "hit count read held by the token");
      step(FLIGHT);
    end
    check_outputs("after unit commit tests");
    clear_logs();
  endtask

  // dictionary commands against the engine state
  task automatic expect_command(input pho_dict_op_e op, input int unsigned pulse_cycle,
                                input string what);
    step(2);
    check(command_log.size() == 1, $sformatf("%s: %0d commands", what, command_log.size()));
    if (command_log.size() == 1) begin
      check(command_cycle_log[0] == pulse_cycle,
            $sformatf("%s: command in %0d, expected %0d", what, command_cycle_log[0],
                      pulse_cycle));
      check(command_log[0].op == op
            && command_log[0].table_index == stored(A_DICT_TABLE)
            && command_log[0].pattern == {stored(A_DICT_PATTERN_HI), stored(A_DICT_PATTERN_LO)}
            && command_log[0].id == stored(A_DICT_ID),
            $sformatf("%s: command fields", what));
    end
    command_log.delete();
    command_cycle_log.delete();
  endtask

  task automatic wait_engine_idle();
    while (engine_busy || regs_dict_cmd.valid || command_valid_before) step();
    step(2);
  endtask

  task automatic test_dict();
    bit err;
    int unsigned fall;
    int unsigned setup;
    bit expected;

    // the clear after reset refuses every command but a write of no operation
    apply_reset(3);
    engine_result = DICT_RESULT_DONE;
    engine_moves  = '0;
    engine_delay  = 0;
    command_log.delete();
    command_cycle_log.delete();
    for (int op = 0; op < 4; op++) begin
      write_reg(A_DICT_COMMAND, 32'(op), err);
      check(err == (op != 0), $sformatf("command %0d during the clear: pslverr %0d", op, err));
    end
    check_read(A_DICT_STATUS, "busy during the clear");
    check(dict_view[(last_setup_cycle + 1) % VIEW_DEPTH][0], "clear not shown as busy");
    check_read(A_DICT_POSITION, "position reset value");
    wait_engine_idle();
    check(command_log.size() == 0, "command issued during the clear");
    check_read(A_DICT_STATUS, "idle after the clear");
    check_read(A_IRQ_STATUS, "clear sets no interrupt");

    // each operation, with its operands and outcome
    for (int op = 1; op < 4; op++) begin
      write_ok(A_DICT_TABLE, 32'(op));
      model_write(A_DICT_TABLE, 32'(op));
      write_ok(A_DICT_PATTERN_LO, $urandom);
      model_write(A_DICT_PATTERN_LO, regs_dict_cmd.pattern[31:0]);
      write_ok(A_DICT_PATTERN_HI, $urandom);
      model_write(A_DICT_PATTERN_HI, regs_dict_cmd.pattern[63:32]);
      write_ok(A_DICT_ID, $urandom);
      model_write(A_DICT_ID, 32'(regs_dict_cmd.id));
      engine_result = pho_dict_result_e'(2'(op));
      engine_moves  = DICT_MOVES_W'(17 * op);
      engine_cycles = 6 + 4 * op;
      write_ok(A_DICT_COMMAND, 32'(op) | 32'hFFFF_FFF0);
      expect_command(pho_dict_op_e'(op), last_complete_cycle + 1, $sformatf("operation %0d", op));
      check_read(A_DICT_STATUS, "busy after a command");
      write_reg(A_DICT_COMMAND, 32'd2, err);
      check(err, "command accepted while busy");
      write_ok(A_DICT_COMMAND, 32'd0);
      write_ok(A_DICT_ID, 32'h0000_0555);
      model_write(A_DICT_ID, 32'h0000_0555);
      step(2);
      check(command_log.size() == 0, "refused command or no operation reached the engine");
      wait_engine_idle();
      model_irq_status[13] = 1'b1;
      check_read(A_DICT_STATUS, "outcome");
      check_read(A_IRQ_STATUS, "dict_done after a command");
      check_outputs("after a command");
    end

    // the register file shows busy before a slow engine does
    engine_delay  = 1;
    engine_cycles = 4;
    write_ok(A_DICT_COMMAND, 32'd1);
    fall = last_complete_cycle + 1;
    check_read(A_DICT_STATUS, "busy before the engine takes the command");
    check(dict_view[(last_setup_cycle + 1) % VIEW_DEPTH][0], "pending command not busy");
    check(!engine_view[(last_setup_cycle + 1) % VIEW_DEPTH], "slow engine already busy");
    expect_command(DICT_OP_INSERT, fall, "slow engine");
    wait_engine_idle();
    engine_delay = 0;

    // the last wait cycle decides: a command meets the end of busy at every offset
    for (int offset = -3; offset <= 2; offset++) begin
      engine_cycles = 12;
      write_ok(A_DICT_COMMAND, 32'd2);
      fall = last_complete_cycle + 1 + 1 + engine_cycles;
      setup = fall + offset - 2;
      step(2);
      command_log.delete();
      command_cycle_log.delete();
      check(cycle < setup, "offset sweep started late");
      while (cycle < setup) step();
      write_reg(A_DICT_COMMAND, 32'd3, err);
      expected = offset < 0;
      check(err == expected, $sformatf("command with busy falling at offset %0d: pslverr %0d",
                                       offset, err));
      if (!err) begin
        expect_command(DICT_OP_CLEAR, last_complete_cycle + 1,
                       $sformatf("command at offset %0d", offset));
      end else begin
        step(2);
        check(command_log.size() == 0, "refused command reached the engine");
      end
      wait_engine_idle();
    end
    engine_cycles = 6;
    clear_with_event(A_IRQ_STATUS, 32'hFFFF, -5, '0, '0);
    model_irq_status = '0;
    check_read(A_IRQ_STATUS, "after the dictionary tests");
    clear_logs();
  endtask

  // capture settings, status and the arm refused while a drain runs
  task automatic test_capture();
    bit err;
    logic [31:0] depths[$];
    logic [31:0] bases[$];
    int unsigned setup;

    write_ok(A_SEGMENT_COUNT, 32'd1);
    model_write(A_SEGMENT_COUNT, 32'd1);
    depths = '{32'd2033, 32'h7FF, 32'h800, 32'hFFFF_FFFF, 32'h8000_0000};
    foreach (depths[position]) begin
      write_reg(A_PRETRIGGER_DEPTH, depths[position], err);
      check(err, $sformatf("depth %h accepted", depths[position]));
    end
    write_ok(A_PRETRIGGER_DEPTH, 32'd2032);
    model_write(A_PRETRIGGER_DEPTH, 32'd2032);
    foreach (depths[position]) begin
      write_reg(A_PRETRIGGER_DEPTH, depths[position], err);
      check(err, $sformatf("depth %h accepted", depths[position]));
    end
    check_read(A_PRETRIGGER_DEPTH, "depth kept");

    bases = '{32'h0000_0001, 32'h0000_0080, 32'h1234_56FF, 32'hFFFF_FF10};
    write_ok(A_DMA_BASE_LO, 32'hFFFF_FF00);
    model_write(A_DMA_BASE_LO, 32'hFFFF_FF00);
    foreach (bases[position]) begin
      write_reg(A_DMA_BASE_LO, bases[position], err);
      check(err, $sformatf("base %h accepted", bases[position]));
    end
    check_read(A_DMA_BASE_LO, "base kept");
    write_ok(A_DMA_BASE_HI, 32'hFFFF_FFFF);
    model_write(A_DMA_BASE_HI, 32'hFFFF_FFFF);
    write_ok(A_CAPTURE_CONFIG, 32'hFFFF_FFFF);
    model_write(A_CAPTURE_CONFIG, 32'hFFFF_FFFF);
    check_outputs("capture settings");

    // status as the unit reports it
    for (int state = 0; state < 8; state++) begin
      capture_state   = pho_capture_state_e'(state % 4);
      capture_skipped = 1'(state / 4);
      capture_count   = CAPTURE_COUNT_W'($urandom);
      capture_errors  = $urandom;
      check_read(A_CAPTURE_STATUS, "capture status");
      check_read(A_DMA_ERROR_COUNT, "error count");
    end

    // a status read returns the first cycle of its access phase
    for (int offset = 0; offset <= 3; offset++) begin
      logic [31:0] data;
      capture_state   = CAPTURE_RUNNING;
      capture_skipped = 1'b0;
      setup = cycle;
      fork
        read_reg(A_CAPTURE_STATUS, data, err);
        begin
          while (cycle < setup + 32'(offset)) step();
          capture_state   = CAPTURE_DRAINING;
          capture_skipped = 1'b1;
        end
      join
      check(!err && data[2:0] == ((offset <= 1) ? 3'b110 : 3'b001), $sformatf(
            "status changed in cycle %0d of the read reads %03b", offset, data[2:0]));
    end
    capture_skipped = 1'b0;

    // nothing in an arm or rearm write takes effect while draining
    clear_logs();
    capture_state = CAPTURE_DRAINING;
    write_reg(A_CONTROL, C_ARM, err);
    check(err, "arm accepted while draining");
    write_reg(A_CONTROL, C_REARM, err);
    check(err, "rearm accepted while draining");
    write_reg(A_CONTROL, C_ARM | C_COMMIT | C_CLEAR_HITS, err);
    check(err, "arm with commit accepted while draining");
    step(2);
    check(pulse_log[P_ARM].size() == 0 && pulse_log[P_REARM].size() == 0
          && pulse_log[P_COMMIT].size() == 0 && pulse_log[P_CLEAR_HITS].size() == 0,
          "refused arm pulsed");
    check_read(A_STATUS, "no commit token after a refused arm");
    write_ok(A_CONTROL, C_COMMIT | C_CLEAR_HITS);
    expect_pulse(P_COMMIT, last_complete_cycle + 1, "commit while draining");
    expect_pulse(P_CLEAR_HITS, last_complete_cycle + 1, "clear while draining");
    step(FLIGHT);
    capture_state = CAPTURE_DONE;
    write_ok(A_CONTROL, C_ARM);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "arm after the drain");
    capture_state = CAPTURE_DRAINING;
    write_ok(A_CONTROL, C_DISARM);
    model_disarm();
    expect_pulse(P_DISARM, last_complete_cycle + 1, "disarm while draining");

    // a drain that starts or ends near the transfer: the last wait cycle decides
    for (int offset = -2; offset <= 2; offset++) begin
      for (int ending = 0; ending < 2; ending++) begin
        capture_state = ending ? CAPTURE_DRAINING : CAPTURE_RUNNING;
        clear_logs();
        setup = cycle;
        fork
          write_reg(A_CONTROL, C_ARM, err);
          begin
            while (cycle < setup + 32'(2 + offset)) step();
            capture_state = ending ? CAPTURE_DONE : CAPTURE_DRAINING;
          end
        join
        check(err == ((offset <= 0) != ending),
              $sformatf("arm with the drain %s at offset %0d: pslverr %0d",
                        ending ? "ending" : "starting", offset, err));
        if (!err) begin
          model_arm();
          expect_pulse(P_ARM, last_complete_cycle + 1, "arm near a drain");
        end else begin
          step(2);
          check(pulse_log[P_ARM].size() == 0, "refused arm near a drain pulsed");
        end
      end
    end
    capture_state = CAPTURE_IDLE;
    write_ok(A_CONTROL, C_DISARM);
    model_disarm();
    step(2);
    check_outputs("after capture tests");
    clear_logs();
  endtask

  // segment count against the pretrigger depth, the table rows and the segmented level
  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input bit expected_err, input string what);
    bit err;
    check(refused(addr, data) == expected_err, $sformatf("%s: model disagrees", what));
    write_reg(addr, data, err);
    check(err == expected_err, $sformatf("%s: write %h of %h pslverr %0d", what, addr, data, err));
    if (!err) model_write(addr, data);
    check_read(addr, what);
  endtask

  task automatic test_segments();
    logic [31:0] bad_counts[$];
    logic [31:0] limit;
    logic [31:0] unused;
    bit err;

    write_expect(A_PRETRIGGER_DEPTH, 32'd0, 1'b0, "depth 0");
    write_expect(A_SEGMENT_COUNT, 32'd1, 1'b0, "one segment");
    bad_counts = '{32'd0, 32'd3, 32'd5, 32'd6, 32'd12, 32'd31, 32'd33, 32'd64, 32'h102,
                   32'h8000_0004, 32'hFFFF_FFFF};
    foreach (bad_counts[position]) begin
      write_expect(A_SEGMENT_COUNT, bad_counts[position], 1'b1,
                   $sformatf("segment count %h", bad_counts[position]));
    end
    apb(1'b1, A_SEGMENT_COUNT, 32'd2, 4'h7, unused, err);
    check(err, "segment count with a strobe low accepted");
    check_read(A_SEGMENT_COUNT, "segment count after a strobe low");
    check_outputs("refused segment counts");

    // each count with the depth at its limit, one above, and the next count refused
    for (int shift = 0; shift <= 5; shift++) begin
      write_expect(A_PRETRIGGER_DEPTH, 32'd0, 1'b0, "depth 0 before a count");
      write_expect(A_SEGMENT_COUNT, 32'd1 << shift, 1'b0, $sformatf("count %0d", 1 << shift));
      limit = depth_limit(32'd1 << shift);
      write_expect(A_PRETRIGGER_DEPTH, limit + 1, 1'b1, $sformatf("depth %0d above the limit",
                                                                 limit + 1));
      write_expect(A_PRETRIGGER_DEPTH, limit, 1'b0, $sformatf("depth %0d at the limit", limit));
      if (shift < 5) begin
        write_expect(A_SEGMENT_COUNT, 32'd2 << shift, 1'b1,
                     $sformatf("count %0d over depth %0d", 2 << shift, limit));
      end
      write_expect(A_SEGMENT_COUNT, 32'd1 << shift, 1'b0, "same count again");
      check_outputs($sformatf("count %0d", 1 << shift));
    end

    // raising S first is refused, lowering D first lets it through
    write_expect(A_SEGMENT_COUNT, 32'd1, 1'b0, "back to one segment");
    write_expect(A_PRETRIGGER_DEPTH, 32'd2032, 1'b0, "full depth");
    write_expect(A_SEGMENT_COUNT, 32'd32, 1'b1, "32 segments over the full depth");
    check_outputs("count raised first");
    write_expect(A_PRETRIGGER_DEPTH, 32'd48, 1'b0, "depth lowered to 48");
    write_expect(A_SEGMENT_COUNT, 32'd32, 1'b0, "32 segments after the depth");
    write_expect(A_PRETRIGGER_DEPTH, 32'd49, 1'b1, "depth 49 with 32 segments");
    write_expect(A_PRETRIGGER_DEPTH, 32'd2032, 1'b1, "full depth with 32 segments");
    write_expect(A_SEGMENT_COUNT, 32'd1, 1'b0, "count lowered first");
    write_expect(A_PRETRIGGER_DEPTH, 32'd2032, 1'b0, "full depth after the count");
    write_expect(A_PRETRIGGER_DEPTH, 32'd1008, 1'b0, "depth 1008");
    write_expect(A_SEGMENT_COUNT, 32'd2, 1'b0, "two segments at depth 1008");
    write_expect(A_SEGMENT_COUNT, 32'd4, 1'b1, "four segments at depth 1008");
    write_expect(A_PRETRIGGER_DEPTH, 32'd1009, 1'b1, "depth 1009 with two segments");
    check_outputs("after the count and depth orders");

    // the segment status reads return the first cycle of their access phase
    for (int offset = 0; offset <= 3; offset++) begin
      logic [31:0] data;
      logic [31:0] data_count;
      int unsigned setup;
      segments_ended = 6'd3;
      not_captured   = 32'd100;
      setup = cycle;
      fork
        read_reg(A_SEGMENT_STATUS, data, err);
        begin
          while (cycle < setup + 32'(offset)) step();
          segments_ended = 6'd4;
          not_captured   = 32'd101;
        end
      join
      check(!err && data == ((offset <= 1) ? 32'd4 : 32'd3),
            $sformatf("segments_ended changed in cycle %0d of the read reads %0d", offset, data));
      segments_ended = 6'd3;
      not_captured   = 32'd100;
      setup = cycle;
      fork
        read_reg(A_TRIGGERS_NOT_CAPTURED, data_count, err);
        begin
          while (cycle < setup + 32'(offset)) step();
          segments_ended = 6'd4;
          not_captured   = 32'hFFFF_FFFF;
        end
      join
      check(!err && data_count == ((offset <= 1) ? 32'hFFFF_FFFF : 32'd100), $sformatf(
            "not_captured changed in cycle %0d of the read reads %0d", offset, data_count));
    end

    // rows of the table follow SEGMENT_INDEX
    for (int round = 0; round < 2; round++) begin
      randomize_inputs();
      check_read(A_SEGMENT_STATUS, "segments ended");
      check_read(A_TRIGGERS_NOT_CAPTURED, "triggers not captured");
      for (int index = 0; index < MAX_SEGMENTS; index++) begin
        write_expect(A_SEGMENT_INDEX, 32'(index) | ($urandom & 32'hFFFF_FFE0), 1'b0,
                     $sformatf("segment index %0d", index));
        for (logic [15:0] addr = A_SEGMENT_ENTRIES; addr < A_CAPTURE_END; addr += 4) begin
          check_read(addr, $sformatf("row %0d", index));
        end
        write_reg(A_SEGMENT_ENTRIES, $urandom, err);
        check(err, "SEGMENT_ENTRIES write accepted");
      end
      check_outputs("segment index");
    end

    // segmented is taken at arm from the settings of that moment
    capture_state = CAPTURE_IDLE;
    clear_logs();
    write_expect(A_CAPTURE_CONFIG, 32'd1, 1'b0, "capture enabled");
    write_expect(A_SEGMENT_COUNT, 32'd2, 1'b0, "two segments");
    write_ok(A_CONTROL, C_ARM);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "segmented arm");
    check_outputs("armed with two segments");
    write_expect(A_SEGMENT_COUNT, 32'd1, 1'b0, "one segment while armed");
    write_ok(A_CONTROL, C_REARM);
    expect_pulse(P_REARM, last_complete_cycle + 1, "segmented rearm");
    check_outputs("rearm keeps segmented");
    write_ok(A_CONTROL, C_ARM);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "arm with one segment");
    check_outputs("armed with one segment");
    write_expect(A_SEGMENT_COUNT, 32'd2, 1'b0, "two segments again");
    write_ok(A_CONTROL, C_ARM);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "second segmented arm");
    check_outputs("armed with two segments again");
    write_ok(A_CONTROL, C_DISARM);
    model_disarm();
    expect_pulse(P_DISARM, last_complete_cycle + 1, "segmented disarm");
    check_outputs("disarmed");
    write_expect(A_CAPTURE_CONFIG, 32'd0, 1'b0, "capture disabled");
    write_ok(A_CONTROL, C_ARM);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "arm without capture");
    check_outputs("armed with capture disabled");
    write_ok(A_CONTROL, C_DISARM);
    model_disarm();
    expect_pulse(P_DISARM, last_complete_cycle + 1, "final disarm");
    write_expect(A_SEGMENT_COUNT, 32'd1, 1'b0, "one segment at the end");
    check_outputs("after segment tests");
    clear_logs();
  endtask

  // link commands and the latency refusals
  task automatic test_link();
    logic [31:0] command;
    logic [31:0] latencies[$];

    write_expect(A_LINK_RX_ENABLE, 32'h0, 1'b0, "links disabled");
    latencies = '{32'd0, 32'd1, 32'd64, 32'h0000_0105, 32'hFFFF_FFFF};
    foreach (latencies[position]) begin
      write_expect(A_LINK_LATENCY, latencies[position], 1'b1,
                   $sformatf("latency %h", latencies[position]));
    end
    write_expect(A_LINK_LATENCY, 32'd2, 1'b0, "shortest latency");
    write_expect(A_LINK_LATENCY, 32'd63, 1'b0, "longest latency");
    for (int link = 0; link < NUM_LINKS; link++) begin
      write_expect(A_LINK_RX_ENABLE, 32'(1) << link, 1'b0, $sformatf("link %0d enabled", link));
      write_expect(A_LINK_LATENCY, 32'd20, 1'b1, $sformatf("latency with link %0d enabled", link));
    end
    write_expect(A_LINK_RX_ENABLE, 32'hFFFF_FFF0, 1'b0, "reserved enable bits only");
    write_expect(A_LINK_LATENCY, 32'd20, 1'b0, "latency after the links are disabled");
    write_expect(A_LINK, 32'hFFFF_FFFF, 1'b0, "sync settings");
    check_outputs("link settings");

    // each command bit pulses its own link once, and a write of 0 pulses nothing
    clear_logs();
    for (int kind = 0; kind < 2; kind++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        command = 32'(1) << (8 * kind + link);
        write_ok(A_LINK_COMMAND, command | 32'hFFFF_F0F0);
        expect_pulse((kind == 0 ? P_CLEAR_AGES : P_CLEAR_DROPS) + link, last_complete_cycle + 1,
                     $sformatf("link command %h", command));
        check_read(A_LINK_COMMAND, "LINK_COMMAND reads 0");
      end
    end
    write_ok(A_LINK_COMMAND, 32'h0000_0F0F);
    for (int link = 0; link < NUM_LINKS; link++) begin
      expect_pulse(P_CLEAR_AGES + link, last_complete_cycle + 1, "every clear_ages bit");
      expect_pulse(P_CLEAR_DROPS + link, last_complete_cycle + 1, "every clear_drops bit");
    end
    write_ok(A_LINK_COMMAND, 32'hFFFF_F0F0);
    step(2);
    for (int kind = P_CLEAR_AGES; kind < PULSE_KINDS; kind++) begin
      check(pulse_log[kind].size() == 0, "link command without a command bit pulsed");
    end
    check_outputs("after link commands");
    clear_logs();
  endtask

  // without a capture unit every capture address answers pslverr and changes nothing
  task automatic test_capture_absent();
    logic [31:0] data;
    bit err;
    for (logic [15:0] addr = A_CAPTURE_CONFIG; addr < A_CAPTURE_END; addr += 4) begin
      read_reg(addr, data, err);
      check(err && data == '0, $sformatf("trigger-only build: read %h accepted", addr));
      write_reg(addr, (addr == A_SEGMENT_COUNT) ? 32'd2 : 32'd1, err);
      check(err, $sformatf("trigger-only build: write %h accepted", addr));
    end
    check_outputs("capture writes in the trigger-only build");
    clear_logs();
    write_ok(A_CONTROL, C_ARM);
    model_arm();
    expect_pulse(P_ARM, last_complete_cycle + 1, "arm in the trigger-only build");
    check_outputs("trigger-only build armed");
    write_ok(A_CONTROL, C_DISARM);
    model_disarm();
    expect_pulse(P_DISARM, last_complete_cycle + 1, "disarm in the trigger-only build");
  endtask

  // interrupt bits of the dictionary and capture, and their absence in the trigger-only build
  function automatic int unsigned unit_irq_bit(input int unsigned index);
    if (index < 3) return 13 + index;
    if (index == 3) return 17;
    if (index == 4) return 18;
    return 19;
  endfunction

  // LINK_EVENTS bit of a link pulse, none for the capture and dictionary pulses
  function automatic logic [7:0] unit_link_event(input int unsigned index);
    if (index == 4) return 8'h01;
    if (index >= 5) return 8'(1) << (4 + index - 5);
    return '0;
  endfunction

  task automatic test_unit_irq();
    logic [19:0] bit_mask;
    logic [7:0] event_mask;
    int unsigned irq_bit;

    clear_with_event(A_IRQ_STATUS, 32'hF_FFFF, -5, '0, '0);
    model_irq_status = '0;
    clear_with_event(A_LINK_EVENTS, 32'hFF, -5, '0, '0);
    model_link_events = '0;
    check_read(A_LINK_EVENTS, "link events cleared");
    for (int index = 0; index < UNIT_PULSES; index++) begin
      irq_bit    = unit_irq_bit(index);
      bit_mask   = 20'(1) << irq_bit;
      event_mask = unit_link_event(index);
      inject_unit = UNIT_PULSES'(1) << index;
      pulse_events('0, '0);
      model_irq_status |= bit_mask & IRQ_MASK;
      model_link_events |= event_mask;
      check_read(A_IRQ_STATUS, $sformatf("unit pulse %0d sets interrupt %0d", index, irq_bit));
      check_read(A_LINK_EVENTS, $sformatf("unit pulse %0d link events", index));
      for (int offset = -1; offset <= 1; offset++) begin
        clear_with_event(A_IRQ_STATUS, 32'(bit_mask), offset, '0, '0);
        if (offset < 0) model_irq_status &= ~bit_mask;
        check_read(A_IRQ_STATUS, $sformatf("unit interrupt %0d, event at clear offset %0d",
                                           irq_bit, offset));
        check_read(A_LINK_EVENTS, "link events kept by the interrupt clear");
        model_irq_status |= bit_mask & IRQ_MASK;
        pulse_events('0, '0);
      end
      if (event_mask != '0) begin
        clear_with_event(A_LINK_EVENTS, 32'h0, 0, '0, '0);
        check_read(A_LINK_EVENTS, "zero write keeps the link events");
        for (int offset = -1; offset <= 1; offset++) begin
          clear_with_event(A_LINK_EVENTS, 32'hFFFF_FFFF, offset, '0, '0);
          if (offset < 0) model_link_events &= ~event_mask;
          check_read(A_LINK_EVENTS, $sformatf("link event %02h at clear offset %0d", event_mask,
                                              offset));
          check_read(A_IRQ_STATUS, "interrupt kept by the link event clear");
          model_link_events |= event_mask;
          pulse_events('0, '0);
        end
        clear_with_event(A_LINK_EVENTS, 32'(event_mask), -5, '0, '0);
        model_link_events &= ~event_mask;
        check_read(A_LINK_EVENTS, "link event cleared");
      end
      inject_unit = '0;
    end

    // the interrupt line follows the enabled unit bits only where the unit is built
    write_ok(A_IRQ_ENABLE, 32'hFFFF_E000);
    model_write(A_IRQ_ENABLE, 32'hFFFF_E000);
    check_read(A_IRQ_ENABLE, "unit interrupt enables");
    write_ok(A_IRQ_ENABLE, 32'h0003_E000);
    model_write(A_IRQ_ENABLE, 32'h0003_E000);
    step(2);
    check(irq == (DICT_EN || CAPTURE_EN), "irq from the unit bits");
    write_ok(A_IRQ_ENABLE, 32'h0002_0000);
    model_write(A_IRQ_ENABLE, 32'h0002_0000);
    step(2);
    check(irq == CAPTURE_EN, "irq from segment_done");
    for (int link_bit = 18; link_bit <= 19; link_bit++) begin
      write_ok(A_IRQ_ENABLE, 32'(1) << link_bit);
      model_write(A_IRQ_ENABLE, 32'(1) << link_bit);
      step(2);
      check(irq, $sformatf("irq from interrupt %0d", link_bit));
    end
    clear_with_event(A_IRQ_STATUS, 32'hF_FFFF, -5, '0, '0);
    model_irq_status = '0;
    step(2);
    check(!irq, "irq after clearing the unit bits");
    check_read(A_IRQ_STATUS, "unit bits cleared");
    write_ok(A_IRQ_ENABLE, 32'h0);
    model_write(A_IRQ_ENABLE, 32'h0);

    // without a capture unit a drain state refuses nothing
    if (!CAPTURE_EN) begin
      clear_logs();
      capture_state = CAPTURE_DRAINING;
      write_ok(A_CONTROL, C_ARM);
      model_arm();
      expect_pulse(P_ARM, last_complete_cycle + 1, "arm in the trigger-only build");
      write_ok(A_CONTROL, C_DISARM);
      model_disarm();
      expect_pulse(P_DISARM, last_complete_cycle + 1, "disarm in the trigger-only build");
      capture_state = CAPTURE_IDLE;
    end
    check_outputs("after unit interrupts");
    clear_logs();
  endtask

  // every selector kind code, at the edges of its index range
  task automatic test_select_kinds();
    logic [15:0] addr;
    logic [31:0] data;
    int unsigned limit;
    int unsigned indexes[$];
    bit err;

    for (int kind = 0; kind < 8; kind++) begin
      limit   = selector_limit(3'(kind));
      indexes = '{0, 63};
      if (limit > 0 && limit < 64) indexes = {indexes, limit - 1, limit};
      foreach (indexes[position]) begin
        addr = 16'(16'h2000 + 64 * kind + 4 * (position % NUM_SELECTORS));
        data = {1'b0, 1'(kind >> 2), 11'($urandom), 11'($urandom), 6'(indexes[position]),
                2'(kind)};
        write_reg(addr, data, err);
        check(err == (indexes[position] >= limit),
              $sformatf("selector kind %0d index %0d: pslverr %0d", kind, indexes[position],
                        err));
        if (!err) model_write(addr, data);
        check_read(addr, $sformatf("selector kind %0d index %0d", kind, indexes[position]));
      end
    end

    // the PRBS lane kind by name, with the reserved top bit set
    write_reg(16'h2000, {2'b11, 22'd0, 6'(NUM_LANES), 2'd0}, err);
    check(err, "PRBS lane selector beyond the built lanes accepted");
    write_reg(16'h2004, {2'b11, 22'd0, 6'(NUM_LANES - 1), 2'd0}, err);
    check(!err, "PRBS lane selector of the last lane refused");
    model_write(16'h2004, {2'b11, 22'd0, 6'(NUM_LANES - 1), 2'd0});
    expect_read(16'h2004, {2'b01, 22'd0, 6'(NUM_LANES - 1), 2'd0}, "PRBS lane selector");
    check_outputs("after selector kinds");
  endtask

  // chain is kept on odd matchers and reserved on even ones, in both matcher banks
  task automatic test_chain();
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    bit err;

    for (int bank = 0; bank < 2; bank++) begin
      for (int matcher = 0; matcher < (bank ? NUM_GROUP_MATCHERS : NUM_MATCHERS); matcher++) begin
        addr = 16'((bank ? 16'h4010 : 16'h1010) + 32 * matcher);
        data = $urandom | 32'h0000_1000;
        write_ok(addr, data);
        model_write(addr, data);
        read_reg(addr, rdata, err);
        check(!err && rdata[12] == (matcher % 2 == 1),
              $sformatf("bank %0d matcher %0d chain reads %0d", bank, matcher, rdata[12]));
        check(rdata == model_read(addr), $sformatf("bank %0d matcher %0d setup read", bank,
                                                   matcher));
      end
      check_outputs($sformatf("chain set in bank %0d", bank));
      for (int matcher = 1; matcher < (bank ? NUM_GROUP_MATCHERS : NUM_MATCHERS); matcher += 2) begin
        addr = 16'((bank ? 16'h4010 : 16'h1010) + 32 * matcher);
        data = $urandom & ~32'h0000_1000;
        write_ok(addr, data);
        model_write(addr, data);
        check_read(addr, $sformatf("bank %0d matcher %0d chain cleared", bank, matcher));
      end
      check_outputs($sformatf("chain cleared in bank %0d", bank));
    end
  endtask

  // PRBS commands: the kinds expected on one lane, each once in the given cycle
  task automatic expect_prbs_pulses(input int lane, input logic [PRBS_KINDS-1:0] kinds,
                                    input int unsigned expected, input string what);
    int unsigned count;
    step(2);
    for (int other = 0; other < MAX_LANES; other++) begin
      for (int kind = 0; kind < PRBS_KINDS; kind++) begin
        count = (other == lane && kinds[kind]) ? 1 : 0;
        check(prbs_log[other][kind].size() == count,
              $sformatf("%s: lane %0d command %0d pulsed %0d times", what, other, kind,
                        prbs_log[other][kind].size()));
        if (count == 1 && prbs_log[other][kind].size() == 1) begin
          check(prbs_log[other][kind][0] == expected,
                $sformatf("%s: lane %0d command %0d in %0d, expected %0d", what, other, kind,
                          prbs_log[other][kind][0], expected));
        end
        prbs_log[other][kind].delete();
      end
    end
  endtask

  task automatic test_prbs();
    logic [31:0] data;
    logic [31:0] lane_config;
    logic [31:0] unused;
    logic [15:0] addr;
    bit err;
    int unsigned event_cycle;
    logic [MAX_LANES-1:0] lanes;

    // reset values
    apply_reset(3);
    randomize_inputs();
    clear_logs();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int offset = 0; offset < 'h24; offset += 4) begin
        check_read(prbs_addr(lane, 6'(offset)), $sformatf("PRBS %0d reset value", lane));
      end
      expect_read(prbs_addr(lane, O_PRBS_CONFIG), '0, "PRBS_CONFIG reset value");
      expect_read(prbs_addr(lane, O_PRBS_EVENTS), '0, "PRBS_EVENTS reset value");
    end
    check_outputs("PRBS reset");
    step();
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      for (int kind = 0; kind < PRBS_KINDS; kind++) begin
        check(prbs_log[lane][kind].size() == 0, "PRBS command pulse after reset");
      end
    end

    // settings: every polynomial code, and a restart on every accepted write
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      addr = prbs_addr(lane, O_PRBS_CONFIG);
      for (int code = 0; code < 8; code++) begin
        data = $urandom;
        data[6:4] = 3'(code);
        write_reg(addr, data, err);
        check(err == (code >= 6), $sformatf("PRBS %0d polynomial %0d: pslverr %0d", lane, code,
                                            err));
        if (!err) begin
          model_write(addr, data);
          expect_prbs_pulses(lane, 4'b0001, last_complete_cycle + 1, "settings write");
        end else begin
          expect_prbs_pulses(lane, 4'b0000, 0, "refused settings write");
        end
        check_read(addr, $sformatf("PRBS %0d settings after polynomial %0d", lane, code));
        check_outputs($sformatf("PRBS %0d polynomial %0d", lane, code));
      end
      write_ok(addr, stored(addr));
      expect_prbs_pulses(lane, 4'b0001, last_complete_cycle + 1, "unchanged settings write");
      write_ok(addr, 32'h0);
      model_write(addr, 32'h0);
      expect_prbs_pulses(lane, 4'b0001, last_complete_cycle + 1, "disabling settings write");
      apb(1'b1, addr, 32'h0000_0001, 4'h7, unused, err);
      check(err, "PRBS settings write with a strobe low accepted");
      expect_prbs_pulses(lane, 4'b0000, 0, "settings write with a strobe low");
      data = acceptable(addr, $urandom);
      write_ok(addr, data);
      model_write(addr, data);
      expect_prbs_pulses(lane, 4'b0001, last_complete_cycle + 1, "last settings write");
    end
    check_outputs("PRBS settings");

    // commands: snapshot and clear, alone and together, and the other registers give none
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int command = 0; command < 4; command++) begin
        write_ok(prbs_addr(lane, O_PRBS_COMMAND), 32'(command) | ($urandom & 32'hFFFF_FFFC));
        expect_prbs_pulses(lane, {2'(command), 2'b00}, last_complete_cycle + 1,
                           $sformatf("command %0d", command));
        check_read(prbs_addr(lane, O_PRBS_COMMAND), "PRBS_COMMAND reads 0");
      end
      write_ok(prbs_addr(lane, O_PRBS_EVENTS), 32'hFFFF_FFFF);
      expect_prbs_pulses(lane, 4'b0000, 0, "events write");
      write_reg(prbs_addr(lane, O_PRBS_STATUS), 32'hFFFF_FFFF, err);
      check(err, "PRBS_STATUS write accepted");
      write_reg(prbs_addr(lane, O_PRBS_BITS_LO), 32'hFFFF_FFFF, err);
      check(err, "PRBS_BITS_LO write accepted");
      expect_prbs_pulses(lane, 4'b0000, 0, "read-only writes");
    end

    // lane setup writes resynchronize only when they change invert or msb_first
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      addr = 16'(16'h0100 + 16 * lane);
      lane_config = stored(addr);
      for (int change = 0; change < 8; change++) begin
        data = lane_config ^ {16'd0, change[2] ? 8'h5A : 8'h00, 6'd0, 2'(change)};
        write_ok(addr, data);
        model_write(addr, data);
        expect_prbs_pulses(lane, {2'b00, (change % 4) != 0, 1'b0}, last_complete_cycle + 1,
                           $sformatf("lane setup change %0d", change));
        lane_config = stored(addr);
      end
      write_ok(addr, lane_config);
      expect_prbs_pulses(lane, 4'b0000, 0, "unchanged lane setup");
      apb(1'b1, addr, lane_config ^ 32'h3, 4'hE, unused, err);
      check(err, "lane setup write with a strobe low accepted");
      expect_prbs_pulses(lane, 4'b0000, 0, "refused lane setup write");
      check_read(addr, "lane setup after the refused write");
    end
    check_outputs("after lane setup writes");

    // status words as the checker reports them
    for (int round = 0; round < 4; round++) begin
      randomize_inputs();
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int offset = 'h08; offset < 'h24; offset += 4) begin
          check_read(prbs_addr(lane, 6'(offset)), $sformatf("PRBS %0d status word", lane));
        end
      end
    end

    // loss events set the sticky bit and the interrupt bit
    clear_with_event(A_IRQ_STATUS, 32'h1_FFFF, -5, '0, '0);
    model_irq_status = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      inject_prbs = MAX_LANES'(1) << lane;
      pulse_events('0, '0);
      inject_prbs = '0;
      model_prbs_events[lane] = 1'b1;
      model_irq_status[IRQ_PRBS_LOSS] = 1'b1;
      check_read(prbs_addr(lane, O_PRBS_EVENTS), "loss set");
      check_read(A_IRQ_STATUS, "prbs_loss set");
      clear_with_event(prbs_addr(lane, O_PRBS_EVENTS), 32'h0, 0, '0, '0);
      check_read(prbs_addr(lane, O_PRBS_EVENTS), "zero write keeps loss");
    end

    // an event in the clear cycle wins, one cycle earlier it does not
    for (int offset = -1; offset <= 1; offset++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        inject_prbs = MAX_LANES'(1) << lane;
        clear_with_event(prbs_addr(lane, O_PRBS_EVENTS), 32'hFFFF_FFFF, offset, '0, '0);
        inject_prbs = '0;
        model_prbs_events[lane] = (offset >= 0);
        model_irq_status[IRQ_PRBS_LOSS] = 1'b1;
        check_read(prbs_addr(lane, O_PRBS_EVENTS), $sformatf(
                   "PRBS %0d loss at clear offset %0d", lane, offset));
        inject_prbs = MAX_LANES'(1) << lane;
        clear_with_event(A_IRQ_STATUS, 32'h1_0000, offset, '0, '0);
        inject_prbs = '0;
        model_irq_status[IRQ_PRBS_LOSS] = (offset >= 0);
        model_prbs_events[lane] = 1'b1;
        check_read(A_IRQ_STATUS, $sformatf("prbs_loss of lane %0d at clear offset %0d", lane,
                                           offset));
        check_read(prbs_addr(lane, O_PRBS_EVENTS), "loss kept by the interrupt clear");
      end
    end

    // events of several lanes in one cycle, and of lanes the build leaves out
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      clear_with_event(prbs_addr(lane, O_PRBS_EVENTS), 32'h1, -5, '0, '0);
      model_prbs_events[lane] = 1'b0;
    end
    clear_with_event(A_IRQ_STATUS, 32'h1_0000, -5, '0, '0);
    model_irq_status[IRQ_PRBS_LOSS] = 1'b0;
    lanes = '0;
    lanes[0] = 1'b1;
    lanes[NUM_LANES-1] = 1'b1;
    inject_prbs = lanes;
    pulse_events('0, '0);
    model_prbs_events |= lanes;
    model_irq_status[IRQ_PRBS_LOSS] = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check_read(prbs_addr(lane, O_PRBS_EVENTS), "loss of two lanes in one cycle");
    end
    clear_with_event(A_IRQ_STATUS, 32'h1_0000, -5, '0, '0);
    model_irq_status[IRQ_PRBS_LOSS] = 1'b0;
    if (NUM_LANES < MAX_LANES) begin
      inject_prbs = ~MAX_LANES'(0) << NUM_LANES;
      pulse_events('0, '0);
      check_read(A_IRQ_STATUS, "loss of a lane the build leaves out");
    end
    inject_prbs = '0;

    // the interrupt line follows prbs_loss when it is enabled
    write_ok(A_IRQ_ENABLE, 32'h0001_0000);
    model_write(A_IRQ_ENABLE, 32'h0001_0000);
    check_read(A_IRQ_ENABLE, "prbs_loss enable");
    step(2);
    check(!irq, "irq without prbs_loss");
    inject_prbs    = MAX_LANES'(1) << (NUM_LANES - 1);
    inject_group   = '0;
    inject_trigger = '0;
    inject_cycle   = cycle + 1;
    event_cycle    = cycle + 1;
    while (cycle < event_cycle + 4) begin
      check(irq == (cycle >= event_cycle + 2), $sformatf("irq timing, loss in %0d", event_cycle));
      step();
    end
    inject_cycle = 0;
    inject_prbs  = '0;
    model_prbs_events[NUM_LANES-1] = 1'b1;
    model_irq_status[IRQ_PRBS_LOSS] = 1'b1;
    check_read(A_IRQ_STATUS, "prbs_loss for the interrupt line");
    clear_with_event(A_IRQ_STATUS, 32'h1_0000, -5, '0, '0);
    model_irq_status[IRQ_PRBS_LOSS] = 1'b0;
    step();
    check(!irq, "irq after clearing prbs_loss");
    write_ok(A_IRQ_ENABLE, 32'h0);
    model_write(A_IRQ_ENABLE, 32'h0);
    check(absent_prbs_outputs == 0, "PRBS outputs of lanes the build leaves out");
    check_outputs("after the PRBS tests");
    clear_logs();
  endtask

  // reset in mid-transfer, and a transfer in the first cycle out of reset
  task automatic test_reset();
    logic [31:0] data;
    bit err;
    int unsigned release_cycle;

    // the arm below must not meet a drain left by the random inputs
    capture_state = CAPTURE_IDLE;

    // reset during the access phase of a lane write
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h0110;
    pwdata  = 32'h0000_7703;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    step();
    check(!pready, "pready before reset");
    #2;
    rst_n = 1'b0;
    #1;
    check(!pready && !pslverr, "pready low at once in reset");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    step(3);
    rst_n = 1'b1;
    release_cycle = cycle;
    reset_model();

    // first cycle out of reset
    read_reg(16'h0110, data, err);
    check(last_setup_cycle == release_cycle, "setup in the first cycle after reset");
    check(!err && data == '0, $sformatf("lane write survived reset: %h", data));
    check(last_complete_cycle == release_cycle + ACCESS_CYCLES, "first access wait states");
    check_outputs("after reset");

    // reset while a shadow write waits for the token
    write_ok(A_CONTROL, C_COMMIT | C_ARM);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h1004;
    pwdata  = 32'hFFFF_0000;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    step(6);
    check(!pready, "shadow write not held");
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    step(2);
    rst_n = 1'b1;
    reset_model();
    release_cycle = cycle;
    write_ok(16'h1004, 32'h0000_FFFF);
    model_write(16'h1004, 32'h0000_FFFF);
    check(last_complete_cycle == release_cycle + ACCESS_CYCLES, "token survived reset");
    check_read(A_STATUS, "status after reset");
    check_outputs("after reset in flight");

    // a master left in its access phase through reset is served after release
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = A_ID;
    pstrb   = 4'h0;
    step();
    penable = 1'b1;
    rst_n   = 1'b0;
    step(3);
    check(!pready, "pready in reset with a waiting master");
    rst_n = 1'b1;
    reset_model();
    release_cycle = cycle;
    while (!pready) begin
      step();
      if (cycle > release_cycle + 10) $fatal(1, "held transfer not served after reset");
    end
    check(cycle == release_cycle + ACCESS_CYCLES, "held transfer served late");
    check(prdata == ID_VALUE && !pslverr, "held transfer data");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    step();
    check(pready_in_reset == 0, "pready seen while in reset");
    check_outputs("after reset with a waiting master");
    clear_logs();
  endtask

  // random accesses against the model
  task automatic test_random(input int unsigned count);
    logic [15:0] list[$];
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic [3:0] strb;
    bit write;
    bit err;
    bit expected_err;
    reg_info_t reg_info;
    int unsigned choice;

    mapped_addresses(list);
    for (int unsigned op = 0; op < count; op++) begin
      if (($urandom % 16) == 0) randomize_inputs();
      choice = $urandom % 10;
      unique case (choice)
        0: addr = 16'($urandom) & 16'hFFFC;
        1: addr = list[$urandom % list.size()] | 16'($urandom % 4);
        default: addr = list[$urandom % list.size()];
      endcase
      reg_info = info(addr);
      if (reg_info.access inside {ACC_WO, ACC_W1C}) continue;
      write = 1'($urandom);
      data  = $urandom;
      if (reg_info.group_setup && ($urandom % 4) == 0) data[0] = 1'b0;
      if (addr == A_SEGMENT_COUNT && ($urandom % 2) == 0) data = 32'd1 << ($urandom % 7);
      if (addr == A_PRETRIGGER_DEPTH && ($urandom % 2) == 0) begin
        data = 32'($urandom % 2100) >> ($urandom % 6);
      end
      if (($urandom % 8) == 0) data[1:0] = 2'($urandom);
      strb  = (($urandom % 12) == 0) ? 4'($urandom) : 4'hF;
      if (!write) strb = 4'h0;
      expected_err = expect_error(write, addr, data, strb);
      apb(write, addr, data, strb, rdata, err);
      check(err == expected_err, $sformatf("%s %h data %h strobe %h: pslverr %0d",
                                           write ? "write" : "read", addr, data, strb, err));
      check(last_complete_cycle - last_setup_cycle == ACCESS_CYCLES, "random wait states");
      if (write && !err) model_write(addr, data);
      if (!write && !err) check(rdata == model_read(addr),
                                $sformatf("read %h gave %h, expected %h", addr, rdata,
                                          model_read(addr)));
      if (write) check_outputs($sformatf("after write %h", addr));
      if (($urandom % 4) == 0) step($urandom % 3);
    end
  endtask

  initial begin
    string mode;
    int unsigned operations;

    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    if (!$value$plusargs("operations=%d", operations)) operations = 3000;
    // a falling edge, so the reset acts whatever the initial state
    inject_cycle = 0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    apply_reset(4);
    step();
    check(pready_in_reset == 0, "pready in reset");

    if (mode == "directed") begin
      test_map();
      test_errors();
      test_group_gate();
      test_w1c();
      test_select_kinds();
      test_chain();
      test_prbs();
      test_commands();
      test_commit();
      test_unit_commit();
      test_unit_irq();
      if (CAPTURE_EN) test_capture();
      if (CAPTURE_EN) test_segments();
      test_link();
      if (DICT_EN) test_dict();
      test_reset();
    end else if (mode == "features") begin
      test_select_kinds();
      test_chain();
      test_prbs();
      test_random(operations / 4);
      test_prbs();
    end else begin
      test_random(operations);
      test_reset();
      test_random(operations / 4);
    end

    step(4);
    check(absent_prbs_outputs == 0, "PRBS outputs of lanes the build leaves out");
    if (failures == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

endmodule
