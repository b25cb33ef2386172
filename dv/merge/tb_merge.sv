module tb_merge #(
    parameter int unsigned NUM_LANES = 16
);
  import pho_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned SHADOW_HOLD_CYCLES = 24;
  localparam int unsigned PHASES = 2;
  localparam int unsigned POPCOUNT_W = 12;
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNTER_W) - 1;
  localparam int unsigned SAT_COUNTERS = 3;
  localparam int unsigned SAT_COUNT_W = 20;
  localparam int unsigned SAT_ADDEND_W = 12;
  localparam int unsigned SAT_SHORT_COUNT_W = 16;
  localparam int unsigned SAT_SHORT_ADDEND_W = 6;
  localparam int unsigned SAT_PORT_COUNT_W = 8;
  localparam int unsigned COUNT_DELAY = 10;
  localparam int unsigned STAGE_ERROR = STAGE_ALIGNED + 1;

  typedef logic [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] lane_hits_t;
  typedef logic [NUM_LANES-1:0][WORD_W-1:0] errors_t;
  typedef pho_group_hit_t [NUM_GROUP_MATCHERS-1:0] group_hits_t;
  typedef pho_dict_hit_t [NUM_DICT_PORTS-1:0] dict_hits_t;
  typedef pho_group_align_t [NUM_GROUPS-1:0] align_t;
  typedef pho_level_report_t [NUM_LEVELS-1:0] reports_t;
  typedef pho_trig_out_cfg_t [NUM_TRIG_OUT-1:0] trig_cfgs_t;
  typedef pho_xtrig_cfg_t [NUM_XTRIG-1:0] xtrig_cfgs_t;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                                      rst_n;
  pho_group_cfg_t [        NUM_GROUPS-1:0]                   group_cfg;
  pho_ctrl_t                                                 ctrl_s0;
  logic                                                      clear_hits;
  logic                                                      clear_suppressed;
  align_t                                                    align_s3;
  errors_t                                                   error_s4;
  lane_hits_t                                                hit_s7;
  group_hits_t                                               group_hit_s6;
  dict_hits_t                                                dict_hit_s7;
  logic           [       GROUP_IDX_W-1:0]                   dict_group_s7;
  logic           [         NUM_XTRIG-1:0]                   xtrig_s0;
  pho_events_t                                               events_s8;
  pho_events_t                                               events_in_reset;
  logic           [ NUM_LANE_MATCHERS-1:0][   COUNTER_W-1:0] hit_count;
  logic           [        NUM_GROUPS-1:0][   COUNTER_W-1:0] suppressed_count;
  logic           [NUM_GROUP_MATCHERS-1:0][   COUNTER_W-1:0] group_hit_count;
  logic           [    NUM_DICT_PORTS-1:0][   COUNTER_W-1:0] dict_hit_count;
  trig_cfgs_t                                                trig_cfg;
  xtrig_cfgs_t                                               xtrig_cfg;
  logic                                                      commit_s0;
  logic           [         NUM_XTRIG-1:0]                   xtrig_in;
  reports_t                                                  report_s16;
  logic           [      NUM_TRIG_OUT-1:0]                   out_valid;
  logic           [      NUM_TRIG_OUT-1:0][    OFFSET_W-1:0] out_offset;
  logic           [      NUM_TRIG_OUT-1:0][ TIMESTAMP_W-1:0] out_timestamp;
  logic           [      NUM_TRIG_OUT-1:0][ GROUP_IDX_W-1:0] out_group;
  logic           [      NUM_TRIG_OUT-1:0]                   out_interrupt;
  logic           [      SAT_COUNTERS-1:0]                   sat_clear;
  logic           [      SAT_COUNTERS-1:0][SAT_ADDEND_W-1:0] sat_addend;
  logic           [      SAT_COUNTERS-1:0][ SAT_COUNT_W-1:0] sat_count;

  pho_event_merge #(
      .NUM_LANES(NUM_LANES)
  ) u_merge (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_merge_group_cfg       (group_cfg),
      .regs_merge_ctrl_s0         (ctrl_s0),
      .regs_merge_clear_hits      (clear_hits),
      .regs_merge_clear_suppressed(clear_suppressed),
      .deskew_merge_align_s3      (align_s3),
      .deskew_merge_error_s4      (error_s4),
      .match_merge_hit_s7         (hit_s7),
      .group_merge_hit_s6         (group_hit_s6),
      .dict_merge_hit_s7          (dict_hit_s7),
      .dict_merge_group_s7        (dict_group_s7),
      .io_merge_xtrig_s0          (xtrig_s0),
      .merge_seq_events_s8        (events_s8),
      .merge_regs_hit_count       (hit_count),
      .merge_regs_group_hit_count (group_hit_count),
      .merge_regs_dict_hit_count  (dict_hit_count),
      .merge_regs_suppressed_count(suppressed_count)
  );

  pho_trig_io u_trig_io (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_io_trig_cfg (trig_cfg),
      .regs_io_xtrig_cfg(xtrig_cfg),
      .regs_io_commit_s0(commit_s0),
      .xtrig_io_in      (xtrig_in),
      .regs_io_xtrig_link_cfg('0),
      .xlink_io_release_s0('0),
      .io_merge_xtrig_s0(xtrig_s0),
      .seq_io_report_s16(report_s16),
      .io_out_valid     (out_valid),
      .io_out_offset    (out_offset),
      .io_out_timestamp (out_timestamp),
      .io_out_group     (out_group),
      .io_regs_trigger  (out_interrupt),
      .io_xlink_trigger_s17()
  );

  // narrower copies of the hit and suppressed counters reach saturation within the test
  pho_event_merge_counter #(
      .COUNT_W (SAT_SHORT_COUNT_W),
      .ADDEND_W(SAT_SHORT_ADDEND_W)
  ) u_saturating_hits (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (sat_clear[0]),
      .addend(sat_addend[0][SAT_SHORT_ADDEND_W-1:0]),
      .count (sat_count[0][SAT_SHORT_COUNT_W-1:0])
  );

  assign sat_count[0][SAT_COUNT_W-1:SAT_SHORT_COUNT_W] = '0;

  pho_event_merge_counter #(
      .COUNT_W (SAT_COUNT_W),
      .ADDEND_W(SAT_ADDEND_W)
  ) u_saturating_groups (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (sat_clear[1]),
      .addend(sat_addend[1]),
      .count (sat_count[1])
  );

  // the one-bit addend of the dictionary port counters
  pho_event_merge_counter #(
      .COUNT_W (SAT_PORT_COUNT_W),
      .ADDEND_W(1)
  ) u_saturating_ports (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (sat_clear[2]),
      .addend(sat_addend[2][0]),
      .count (sat_count[2][SAT_PORT_COUNT_W-1:0])
  );

  assign sat_count[2][SAT_COUNT_W-1:SAT_PORT_COUNT_W] = '0;

  // per reference cycle stimulus
  align_t                                            ref_align             [int];
  lane_hits_t                                        ref_hits              [int];
  errors_t                                           ref_errors            [int];
  group_hits_t                                       ref_group_hits        [int];
  dict_hits_t                                        ref_dict              [int];
  logic            [ GROUP_IDX_W-1:0]                ref_dict_group        [int];
  reports_t                                          ref_reports           [int];
  logic            [   NUM_XTRIG-1:0]                ref_xtrig_raw         [int];
  bit                                                ref_anchor            [int];

  // model state
  logic            [ TIMESTAMP_W-1:0]                anchor                [        NUM_GROUPS];
  longint unsigned                                   model_hit_count       [ NUM_LANE_MATCHERS];
  longint unsigned                                   model_suppressed_count[        NUM_GROUPS];
  longint unsigned                                   model_group_hit_count [NUM_GROUP_MATCHERS];
  longint unsigned                                   model_dict_hit_count  [    NUM_DICT_PORTS];
  longint unsigned                                   model_sat_count       [      SAT_COUNTERS];
  trig_cfgs_t                                        model_trig_cfg;
  xtrig_cfgs_t                                       model_xtrig_cfg;
  trig_cfgs_t                                        trig_commits          [int];
  xtrig_cfgs_t                                       xtrig_commits         [int];
  pho_trigger_t    [NUM_TRIG_OUT-1:0]                model_out;
  logic            [  NUM_GROUPS-1:0][MAX_LANES-1:0] member;

  // stimulus state
  logic            [ TIMESTAMP_W-1:0]                ui                    [        NUM_GROUPS];
  logic            [  NUM_GROUPS-1:0]                lost;
  logic            [ GROUP_IDX_W-1:0]                dict_group;
  logic            [ GROUP_IDX_W-1:0]                bound                 [NUM_GROUP_MATCHERS];
  bit                                                running               [        NUM_GROUPS];
  bit                                                used_group            [        NUM_GROUPS];
  bit                                                armed;
  int unsigned                                       hit_percent;

  int unsigned                                       checks;
  int unsigned                                       errors;
  int unsigned                                       suppressed_hits;
  int unsigned                                       suppressed_error_bits;
  int unsigned                                       delivered_error_bits;
  int unsigned                                       suppressed_group_bits;
  int unsigned                                       suppressed_dict_hits;
  int unsigned                                       counted_byte_hits;
  int unsigned                                       counted_dict_hits;
  int unsigned                                       clear_with_hits;
  int unsigned                                       clear_with_suppressed;
  int unsigned                                       anchors;
  int unsigned                                       rearms_ignored;
  int unsigned                                       xtrig_events;
  int unsigned                                       xtrig_edge_events;
  int unsigned                                       xtrig_inverted_events;
  int unsigned                                       trigger_pulses;
  int unsigned                                       triggers_disabled;
  int unsigned                                       sat_reached           [      SAT_COUNTERS];
  int unsigned                                       sat_clear_with_addend [      SAT_COUNTERS];
  int unsigned                                       ui_wraps;
  int unsigned                                       partial_starts;
  int unsigned                                       starts_cleared;
  int unsigned                                       word_offsets;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int unsigned popcount(logic [WORD_W-1:0] bits);
    int unsigned total;
    total = 0;
    for (int i = 0; i < WORD_W; i++) total += bits[i];
    return total;
  endfunction

  function automatic longint unsigned saturate(longint unsigned value);
    return value > COUNT_MAX ? COUNT_MAX : value;
  endfunction

  function automatic int unsigned sat_width(int unsigned index);
    if (index == 0) return SAT_SHORT_COUNT_W;
    if (index == 2) return SAT_PORT_COUNT_W;
    return SAT_COUNT_W;
  endfunction

  function automatic bit group_lost(int t, logic [GROUP_IDX_W-1:0] g);
    return ref_align[t][g].lost;
  endfunction

  // non-overlapping groups with some lanes left out, and one spare group over every lane as if
  // its enable had been refused
  function automatic void random_groups();
    int unsigned lane;
    int unsigned refused;
    group_cfg = '0;
    used_group = '{default: 0};
    lane = $urandom_range(1);
    refused = $urandom_range(NUM_GROUPS - 1);
    for (int g = 0; g < NUM_GROUPS && lane < NUM_LANES; g++) begin
      if (g != refused) begin
        int unsigned count;
        count                      = $urandom_range((NUM_LANES - lane + 1) / 2, 1);
        group_cfg[g].enable        = $urandom_range(5) != 0;
        group_cfg[g].first_lane    = LANE_IDX_W'(lane);
        group_cfg[g].lane_count    = LANE_COUNT_W'(count);
        group_cfg[g].marker_len    = PATTERN_LEN_W'(PATTERN_W);
        group_cfg[g].marker_period = MARKER_PERIOD_W'(MIN_MARKER_PERIOD);
        lane += count + $urandom_range(1);
        used_group[g] = 1'b1;
      end
    end
    member = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!used_group[g]) begin
        group_cfg[g].enable     = 1'b1;
        group_cfg[g].first_lane = '0;
        group_cfg[g].lane_count = LANE_COUNT_W'(NUM_LANES);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        member[g][l] = l >= group_cfg[g].first_lane &&
                       l < group_cfg[g].first_lane + group_cfg[g].lane_count;
      end
    end
  endfunction

  function automatic logic [WORD_W-1:0] random_hits();
    logic [WORD_W-1:0] bits;
    case ($urandom_range(
        3
    ))
      0: bits = $urandom();
      1: bits = $urandom() & $urandom() & $urandom();
      2: bits = WORD_W'(1) << $urandom_range(WORD_W - 1);
      default: bits = '1;
    endcase
    return bits;
  endfunction

  function automatic void make_reference(int t);
    align_t      align;
    lane_hits_t  hits;
    errors_t     errors;
    group_hits_t group_hits;
    dict_hits_t  dict;
    reports_t    reports;

    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ($urandom_range(199) == 0) begin
        ui[g] = {$urandom(), $urandom()};
      end else if ($urandom_range(299) == 0) begin
        ui[g] = '1 - TIMESTAMP_W'($urandom_range(200));
      end else begin
        ui[g] = ui[g] + TIMESTAMP_W'(WORD_W);
      end
      if (ui[g] < TIMESTAMP_W'(WORD_W)) ui_wraps++;
      if ($urandom_range(249) == 0) running[g] = !running[g];
      if (!group_cfg[g].enable || !used_group[g]) running[g] = 1'b0;
      if ($urandom_range(59) == 0) lost[g] = !lost[g];
      if (!running[g]) lost[g] = 1'b0;
      align[g]            = '0;
      align[g].state      = lost[g] ? ALIGN_LOCKED : pho_align_state_e'($urandom_range(3, 1));
      align[g].word_valid = running[g] && $urandom_range(9) != 0;
      if (!running[g]) align[g].state = ALIGN_DISABLED;
      align[g].first_word    = $urandom_range(30) == 0;
      align[g].lost          = lost[g];
      align[g].first_lane_ui = ui[g];

      // the frontier window, also drawn outside LOCKED, where its start must read as 32
      case ($urandom_range(
          5
      ))
        0: align[g].start = WINDOW_START_W'(WORD_W);
        1, 2: align[g].start = WINDOW_START_W'($urandom_range(WORD_W - 1, 1));
        default: align[g].start = '0;
      endcase
      align[g].phase        = $urandom_range(2) == 0 ? OFFSET_W'($urandom()) : '0;
      align[g].word_offset  = $urandom_range(2) == 0 ? OFFSET_W'($urandom()) : '0;
      align[g].stream_first = $urandom_range(30) == 0;
      align[g].frontier_ui  = ui[g] + TIMESTAMP_W'(align[g].word_offset);
      align[g].byte_phase    = OFFSET_W'($urandom());
      align[g].ref_lane      = LANE_IDX_W'($urandom());
    end

    hits = '0;
    for (int m = 0; m < NUM_LANES * MATCHERS_PER_LANE; m++) begin
      if ($urandom_range(99) < hit_percent) hits[m] = random_hits();
    end

    // checker error vectors, also on lanes outside every group
    errors = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if ($urandom_range(99) < hit_percent) errors[l] = random_hits();
    end

    // a matcher keeps its group between rare rebinds, and the byte count is at least the number
    // of hit offsets
    for (int k = 0; k < NUM_GROUP_MATCHERS; k++) begin
      int unsigned bytes;
      if ($urandom_range(99) == 0) bound[k] = GROUP_IDX_W'($urandom());
      group_hits[k].group = bound[k];
      group_hits[k].hit = $urandom_range(3) == 0 ? random_hits() : '0;
      bytes = popcount(group_hits[k].hit);
      if (bytes != 0) bytes += $urandom_range(64 - bytes);
      if ($urandom_range(9) == 0) bytes = $urandom_range(64);
      group_hits[k].byte_hits = BYTE_HITS_W'(bytes);
    end
    if ($urandom_range(79) == 0) dict_group = GROUP_IDX_W'($urandom());
    for (int p = 0; p < NUM_DICT_PORTS; p++) dict[p] = pho_dict_hit_t'($urandom());
    for (int l = 0; l < NUM_LEVELS; l++) begin
      reports[l].complete  = $urandom_range(3) == 0;
      reports[l].offset    = OFFSET_W'($urandom());
      reports[l].group     = GROUP_IDX_W'($urandom());
      reports[l].timestamp = {$urandom(), $urandom()};
    end

    ref_align[t]      = align;
    ref_hits[t]       = hits;
    ref_errors[t]     = errors;
    ref_group_hits[t] = group_hits;
    ref_dict[t]       = dict;
    ref_dict_group[t] = dict_group;
    ref_reports[t]    = reports;
  endfunction

  function automatic logic lane_lost(int t, int lane);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (member[g][lane] && ref_align[t][g].state != ALIGN_DISABLED && ref_align[t][g].lost) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [NUM_XTRIG-1:0] model_xtrig(int t);
    logic [NUM_XTRIG-1:0] events;
    logic [NUM_XTRIG-1:0] now;
    logic [NUM_XTRIG-1:0] previous;
    if (xtrig_commits.exists(t)) model_xtrig_cfg = xtrig_commits[t];
    now    = ref_xtrig_raw.exists(t) ? ref_xtrig_raw[t] : '0;
    previous = ref_xtrig_raw.exists(t - 1) ? ref_xtrig_raw[t-1] : '0;
    for (int i = 0; i < NUM_XTRIG; i++) begin
      logic level;
      logic level_before;
      level = now[i] ^ model_xtrig_cfg[i].invert;
      level_before = previous[i] ^ model_xtrig_cfg[i].invert;
      events[i] = model_xtrig_cfg[i].enable && level &&
                  !(model_xtrig_cfg[i].edge_detect && level_before);
      if (events[i]) begin
        xtrig_events++;
        if (model_xtrig_cfg[i].edge_detect) xtrig_edge_events++;
        if (model_xtrig_cfg[i].invert) xtrig_inverted_events++;
      end
    end
    return events;
  endfunction

  function automatic void check_events(int cycle);
    int                   t;
    logic [NUM_XTRIG-1:0] xtrig;
    t = cycle - STAGE_EVENTS;
    if (t < 0) begin
      pho_events_t unfilled;
      // a position without a new bit may carry any UI count and phase
      unfilled = events_s8;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (unfilled.position[g].start === WINDOW_START_W'(WORD_W)) begin
          unfilled.position[g].start   = '0;
          unfilled.position[g].phase   = '0;
          unfilled.position[g].base_ui = '0;
        end
      end
      if (unfilled !== '0) fail($sformatf("cycle %0d: events before the pipeline filled", cycle));
      return;
    end
    checks++;
    for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
      logic [WORD_W-1:0] want;
      int                lane;
      lane = m / MATCHERS_PER_LANE;
      want = ref_hits[t][m];
      if (lane < NUM_LANES && lane_lost(t, lane)) want = '0;
      if (events_s8.lane_hit[m] !== want) begin
        fail($sformatf(
             "cycle %0d matcher %0d: lane hits %h, expected %h",
             cycle,
             m,
             events_s8.lane_hit[m],
             want
             ));
      end
    end
    // error vectors are suppressed with their lane's group and never counted
    for (int l = 0; l < MAX_LANES; l++) begin
      logic [WORD_W-1:0] want;
      want = '0;
      if (l < NUM_LANES) begin
        if (lane_lost(t, l)) suppressed_error_bits += popcount(ref_errors[t][l]);
        else want = ref_errors[t][l];
      end
      delivered_error_bits += popcount(want);
      if (events_s8.prbs_error[l] !== want) begin
        fail($sformatf("cycle %0d lane %0d: error vector %h, expected %h", cycle, l,
                       events_s8.prbs_error[l], want));
      end
    end
    for (int k = 0; k < NUM_GROUP_MATCHERS; k++) begin
      logic [WORD_W-1:0] want;
      want = group_lost(t, ref_group_hits[t][k].group) ? '0 : ref_group_hits[t][k].hit;
      if (events_s8.group_hit[k] !== want) begin
        fail($sformatf(
             "cycle %0d group matcher %0d: hits %h, expected %h",
             cycle,
             k,
             events_s8.group_hit[k],
             want
             ));
      end
    end
    begin
      dict_hits_t want;
      want = group_lost(t, ref_dict_group[t]) ? '0 : ref_dict[t];
      if (events_s8.dict_hit !== want) begin
        fail($sformatf("cycle %0d: dictionary hits %h, expected %h", cycle, events_s8.dict_hit, want
             ));
      end
    end
    xtrig = model_xtrig(t);
    if (events_s8.xtrig !== xtrig) begin
      fail($sformatf("cycle %0d: xtrig %b, expected %b", cycle, events_s8.xtrig, xtrig));
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [TIMESTAMP_W-1:0] base;
      pho_group_position_t want;
      if (ref_anchor[t]) anchor[g] = ref_align[t][g].first_lane_ui;
      want.base_ui        = ref_align[t][g].frontier_ui - anchor[g];
      want.phase          = ref_align[t][g].phase;
      want.word_delivered = ref_align[t][g].word_valid;
      want.start          = WINDOW_START_W'(WORD_W);
      if (ref_align[t][g].state == ALIGN_LOCKED) begin
        want.start = ref_align[t][g].start;
        if (want.start != 0 && want.start != WINDOW_START_W'(WORD_W)) partial_starts++;
        if (ref_align[t][g].word_offset != 0) word_offsets++;
      end else if (ref_align[t][g].start != WINDOW_START_W'(WORD_W)) begin
        starts_cleared++;
      end
      if (events_s8.position[g] !== want) begin
        fail($sformatf(
             "cycle %0d group %0d: position %h start %0d phase %0d word %b, expected %h %0d %0d %b",
             cycle,
             g,
             events_s8.position[g].base_ui,
             events_s8.position[g].start,
             events_s8.position[g].phase,
             events_s8.position[g].word_delivered,
             want.base_ui,
             want.start,
             want.phase,
             want.word_delivered
             ));
      end
    end
  endfunction

  // counters in cycle c hold everything added up to the edge that opened it
  function automatic void check_counters(int cycle);
    for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
      if (hit_count[m] !== model_hit_count[m][COUNTER_W-1:0]) begin
        fail($sformatf(
             "cycle %0d: hit counter %0d is %0d, expected %0d",
             cycle,
             m,
             hit_count[m],
             model_hit_count[m]
             ));
      end
    end
    for (int k = 0; k < NUM_GROUP_MATCHERS; k++) begin
      if (group_hit_count[k] !== model_group_hit_count[k][COUNTER_W-1:0]) begin
        fail($sformatf(
             "cycle %0d: group matcher counter %0d is %0d, expected %0d",
             cycle,
             k,
             group_hit_count[k],
             model_group_hit_count[k]
             ));
      end
    end
    for (int p = 0; p < NUM_DICT_PORTS; p++) begin
      if (dict_hit_count[p] !== model_dict_hit_count[p][COUNTER_W-1:0]) begin
        fail($sformatf(
             "cycle %0d: dictionary port counter %0d is %0d, expected %0d",
             cycle,
             p,
             dict_hit_count[p],
             model_dict_hit_count[p]
             ));
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (suppressed_count[g] !== model_suppressed_count[g][COUNTER_W-1:0]) begin
        fail($sformatf(
             "cycle %0d: suppressed counter %0d is %0d, expected %0d",
             cycle,
             g,
             suppressed_count[g],
             model_suppressed_count[g]
             ));
      end
    end
    for (int i = 0; i < SAT_COUNTERS; i++) begin
      if (sat_count[i] !== SAT_COUNT_W'(model_sat_count[i])) begin
        fail($sformatf(
             "cycle %0d: saturating counter %0d is %0d, expected %0d",
             cycle,
             i,
             sat_count[i],
             model_sat_count[i]
             ));
      end
    end
  endfunction

  // hits of reference cycle c-10 are added at the edge that ends cycle c, and a clear in cycle c
  // keeps them
  function automatic void update_counters(int cycle);
    int t;
    bit any_hits;
    bit any_suppressed;
    t = cycle - COUNT_DELAY;
    any_hits = 1'b0;
    any_suppressed = 1'b0;
    for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
      int unsigned addend;
      addend = 0;
      if (t >= 0 && m / MATCHERS_PER_LANE < NUM_LANES && !lane_lost(t, m / MATCHERS_PER_LANE)) begin
        addend = popcount(ref_hits[t][m]);
      end
      if (addend != 0) any_hits = 1'b1;
      model_hit_count[m] = saturate((clear_hits ? 0 : model_hit_count[m]) + addend);
    end
    for (int k = 0; k < NUM_GROUP_MATCHERS; k++) begin
      int unsigned addend;
      addend = 0;
      if (t >= 0 && !group_lost(t, ref_group_hits[t][k].group)) begin
        addend = ref_group_hits[t][k].byte_hits;
      end
      if (addend != 0) any_hits = 1'b1;
      counted_byte_hits += addend;
      model_group_hit_count[k] = saturate((clear_hits ? 0 : model_group_hit_count[k]) + addend);
    end
    for (int p = 0; p < NUM_DICT_PORTS; p++) begin
      int unsigned addend;
      addend = 0;
      if (t >= 0 && !group_lost(t, ref_dict_group[t])) addend = ref_dict[t][p].hit;
      if (addend != 0) any_hits = 1'b1;
      counted_dict_hits += addend;
      model_dict_hit_count[p] = saturate((clear_hits ? 0 : model_dict_hit_count[p]) + addend);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int unsigned addend;
      addend = 0;
      if (t >= 0 && ref_align[t][g].lost) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (member[g][l] && ref_align[t][g].state != ALIGN_DISABLED) begin
            for (int k = 0; k < MATCHERS_PER_LANE; k++)
            addend += popcount(ref_hits[t][l*MATCHERS_PER_LANE+k]);
          end
        end
      end
      if (t >= 0 && ref_align[t][g].lost) begin
        for (int k = 0; k < NUM_GROUP_MATCHERS; k++) begin
          if (ref_group_hits[t][k].group == GROUP_IDX_W'(g)) begin
            addend += popcount(ref_group_hits[t][k].hit);
            suppressed_group_bits += popcount(ref_group_hits[t][k].hit);
          end
        end
        if (ref_dict_group[t] == GROUP_IDX_W'(g)) begin
          for (int p = 0; p < NUM_DICT_PORTS; p++) begin
            addend += ref_dict[t][p].hit;
            suppressed_dict_hits += ref_dict[t][p].hit;
          end
        end
      end
      if (addend != 0) any_suppressed = 1'b1;
      suppressed_hits += addend;
      model_suppressed_count[g] =
          saturate((clear_suppressed ? 0 : model_suppressed_count[g]) + addend);
    end
    if (clear_hits && any_hits) clear_with_hits++;
    if (clear_suppressed && any_suppressed) clear_with_suppressed++;
    for (int i = 0; i < SAT_COUNTERS; i++) begin
      longint unsigned limit;
      limit = (64'd1 << sat_width(i)) - 1;
      if (sat_clear[i] && sat_addend[i] != 0) sat_clear_with_addend[i]++;
      model_sat_count[i] = (sat_clear[i] ? 0 : model_sat_count[i]) + sat_addend[i];
      if (model_sat_count[i] > limit) begin
        model_sat_count[i] = limit;
        sat_reached[i]++;
      end
    end
  endfunction

  function automatic void check_outputs(int cycle);
    int t;
    t = cycle - STAGE_TRIG_OUT;
    if (t >= 0) begin
      if (trig_commits.exists(t)) model_trig_cfg = trig_commits[t];
      for (int k = 0; k < NUM_TRIG_OUT; k++) begin
        pho_level_report_t report;
        report = ref_reports[t][model_trig_cfg[k].level];
        model_out[k].valid = model_trig_cfg[k].enable && report.complete;
        if (report.complete && !model_trig_cfg[k].enable) triggers_disabled++;
        if (model_out[k].valid) begin
          trigger_pulses++;
          model_out[k].offset    = report.offset;
          model_out[k].timestamp = report.timestamp;
          model_out[k].group     = report.group;
        end
      end
    end
    checks++;
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      if (out_valid[k] !== model_out[k].valid || out_offset[k] !== model_out[k].offset ||
          out_timestamp[k] !== model_out[k].timestamp || out_group[k] !== model_out[k].group ||
          out_interrupt[k] !== model_out[k].valid) begin
        fail($sformatf(
             "cycle %0d output %0d: %b %0d %h %0d irq %b, expected %b %0d %h %0d",
             cycle,
             k,
             out_valid[k],
             out_offset[k],
             out_timestamp[k],
             out_group[k],
             out_interrupt[k],
             model_out[k].valid,
             model_out[k].offset,
             model_out[k].timestamp,
             model_out[k].group
             ));
      end
    end
  endfunction

  // mostly large addends, so that saturation is reached between the rare clears
  function automatic logic [SAT_ADDEND_W-1:0] random_sat_addend(int unsigned width);
    logic [SAT_ADDEND_W-1:0] full;
    full = SAT_ADDEND_W'((64'd1 << width) - 1);
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return SAT_ADDEND_W'($urandom()) & full;
      default: return full - SAT_ADDEND_W'($urandom_range(3));
    endcase
  endfunction

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned lost_scale;
    int          last_commit;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    if (!$value$plusargs("hit_percent=%d", hit_percent)) hit_percent = 20;
    void'($urandom(seed));

    checks = 0;
    errors = 0;
    suppressed_hits = 0;
    suppressed_error_bits = 0;
    delivered_error_bits = 0;
    suppressed_group_bits = 0;
    suppressed_dict_hits = 0;
    counted_byte_hits = 0;
    counted_dict_hits = 0;
    clear_with_hits = 0;
    clear_with_suppressed = 0;
    anchors = 0;
    rearms_ignored = 0;
    xtrig_events = 0;
    xtrig_edge_events = 0;
    xtrig_inverted_events = 0;
    trigger_pulses = 0;
    triggers_disabled = 0;
    sat_reached = '{default: 0};
    sat_clear_with_addend = '{default: 0};
    ui_wraps = 0;
    partial_starts = 0;
    starts_cleared = 0;
    word_offsets = 0;

    random_groups();
    // the second phase starts with a reset in mid-traffic
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ui[g]      = {$urandom(), $urandom()};
        anchor[g]  = '0;
        lost[g]    = 1'b0;
        running[g] = 1'b1;
      end
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) model_hit_count[m] = 0;
      for (int g = 0; g < NUM_GROUPS; g++) model_suppressed_count[g] = 0;
      for (int k = 0; k < NUM_GROUP_MATCHERS; k++) model_group_hit_count[k] = 0;
      for (int p = 0; p < NUM_DICT_PORTS; p++) model_dict_hit_count[p] = 0;
      for (int k = 0; k < NUM_GROUP_MATCHERS; k++) bound[k] = GROUP_IDX_W'($urandom());
      dict_group      = GROUP_IDX_W'($urandom());
      model_sat_count = '{default: 0};
      model_trig_cfg  = '0;
      model_xtrig_cfg = '0;
      model_out       = '0;
      ref_align.delete();
      ref_hits.delete();
      ref_errors.delete();
      ref_group_hits.delete();
      ref_dict.delete();
      ref_dict_group.delete();
      ref_reports.delete();
      ref_xtrig_raw.delete();
      ref_anchor.delete();
      trig_commits.delete();
      xtrig_commits.delete();
      armed            = 1'b0;

      trig_cfg         = '0;
      xtrig_cfg        = '0;
      commit_s0        = 1'b0;
      ctrl_s0          = '0;
      clear_hits       = 1'b0;
      clear_suppressed = 1'b0;
      align_s3         = '0;
      error_s4         = '0;
      hit_s7           = '0;
      group_hit_s6     = '0;
      dict_hit_s7      = '0;
      dict_group_s7    = '0;
      report_s16       = '0;
      sat_clear        = '0;
      sat_addend       = '0;
      rst_n            = 1'b0;

      // inputs toggle during reset and must be ignored
      for (int i = 0; i < 4; i++) begin
        xtrig_in     = NUM_XTRIG'($urandom());
        report_s16   = '1;
        hit_s7       = '1;
        error_s4     = '1;
        group_hit_s6 = '1;
        dict_hit_s7  = '1;
        @(negedge clk);
        // a position holds no new bit in reset, and its UI count and phase take no reset
        events_in_reset = events_s8;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (events_in_reset.position[g].start !== WINDOW_START_W'(WORD_W)) begin
            fail("position with a new bit during reset");
          end
          events_in_reset.position[g].start   = '0;
          events_in_reset.position[g].phase   = '0;
          events_in_reset.position[g].base_ui = '0;
        end
        if (out_valid !== '0 || out_interrupt !== '0) fail("trigger output during reset");
        if (events_in_reset !== '0 || hit_count !== '0 || suppressed_count !== '0 ||
            group_hit_count !== '0 || dict_hit_count !== '0 || xtrig_s0 !== '0) begin
          fail("events or counters not cleared by reset");
        end
      end
      report_s16   = '0;
      hit_s7       = '0;
      error_s4     = '0;
      group_hit_s6 = '0;
      dict_hit_s7  = '0;
      rst_n        = 1'b1;
      last_commit  = -100;

      // iteration c drives the inputs of cycle c, and xtrig_in is sampled at the edge that ends it
      for (int cycle = 0; cycle < cycles / PHASES; cycle++) begin
        check_counters(cycle);
        check_events(cycle);
        check_outputs(cycle);

        // setup and commit at stage 0
        commit_s0 = 1'b0;
        if (cycle == 2 || (cycle > 2 && cycle >= last_commit + SHADOW_HOLD_CYCLES && $urandom_range(
                29
            ) == 0)) begin
          commit_s0 = 1'b1;
          last_commit = cycle;
          trig_commits[cycle] = trig_cfg;
          xtrig_commits[cycle] = xtrig_cfg;
        end else if (cycle >= last_commit + SHADOW_HOLD_CYCLES && $urandom_range(3) == 0) begin
          int unsigned k;
          k = $urandom_range(NUM_TRIG_OUT - 1);
          trig_cfg[k].enable = $urandom_range(4) != 0;
          trig_cfg[k].level = LEVEL_IDX_W'($urandom());
          k = $urandom_range(NUM_XTRIG - 1);
          xtrig_cfg[k] = pho_xtrig_cfg_t'($urandom());
          if ($urandom_range(2) != 0) xtrig_cfg[k].enable = 1'b1;
        end

        // arm control at stage 0
        ctrl_s0 = '0;
        ctrl_s0.commit = commit_s0;
        ref_anchor[cycle] = 1'b0;
        case ($urandom_range(
            149
        ))
          0: begin
            ctrl_s0.arm = 1'b1;
            armed = 1'b1;
            ref_anchor[cycle] = 1'b1;
            anchors++;
          end
          1: begin
            ctrl_s0.disarm = 1'b1;
            armed = 1'b0;
          end
          2, 3: begin
            ctrl_s0.rearm = 1'b1;
            ref_anchor[cycle] = armed;
            if (armed) anchors++;
            else rearms_ignored++;
          end
          default: ;
        endcase
        ctrl_s0.armed = armed;

        // counters
        clear_hits = $urandom_range(29) == 0;
        clear_suppressed = $urandom_range(29) == 0;
        sat_clear[0] = cycle % 2000 == 1999 ||
            (model_sat_count[0] == (64'd1 << SAT_SHORT_COUNT_W) - 1 && $urandom_range(199) == 0);
        sat_clear[1] = $urandom_range(199) == 0;
        sat_clear[2] = cycle % 1500 == 1499 ||
            (model_sat_count[2] == (64'd1 << SAT_PORT_COUNT_W) - 1 && $urandom_range(99) == 0);
        sat_addend[0] = random_sat_addend(SAT_SHORT_ADDEND_W);
        sat_addend[1] = random_sat_addend(SAT_ADDEND_W);
        sat_addend[2] = random_sat_addend(1) & SAT_ADDEND_W'(1);
        // every other fixed clear of the one-bit counter meets an addend, whatever the draws
        if (cycle % 3000 == 2999) sat_addend[2] = SAT_ADDEND_W'(1);
        update_counters(cycle);

        // reference cycles behind each stage
        make_reference(cycle);
        xtrig_in = NUM_XTRIG'($urandom()) ^ (ref_xtrig_raw.exists(cycle) ? ref_xtrig_raw[cycle] :
                                             NUM_XTRIG'(0)) & NUM_XTRIG'($urandom());
        ref_xtrig_raw[cycle+1] = xtrig_in;
        if (!ref_xtrig_raw.exists(cycle)) ref_xtrig_raw[cycle] = '0;

        align_s3      = cycle >= STAGE_ALIGNED ? ref_align[cycle-STAGE_ALIGNED] : '0;
        hit_s7        = cycle >= STAGE_LANE_HIT ? ref_hits[cycle-STAGE_LANE_HIT] : '0;
        error_s4      = cycle >= STAGE_ERROR ? ref_errors[cycle-STAGE_ERROR] : '0;
        group_hit_s6  = cycle >= STAGE_GROUP_HIT ? ref_group_hits[cycle-STAGE_GROUP_HIT] : '0;
        dict_hit_s7   = cycle >= STAGE_DICT_HIT ? ref_dict[cycle-STAGE_DICT_HIT] : '0;
        dict_group_s7 = cycle >= STAGE_DICT_HIT ? ref_dict_group[cycle-STAGE_DICT_HIT] : '0;
        report_s16    = cycle >= STAGE_LEVEL_REPORT ? ref_reports[cycle-STAGE_LEVEL_REPORT] : '0;

        @(negedge clk);
      end
    end

    $display(
        "checks %0d, suppressed %0d, clears with hits %0d/%0d, anchors %0d, ignored rearms %0d",
        checks, suppressed_hits, clear_with_hits, clear_with_suppressed, anchors, rearms_ignored);
    $display("xtrig events %0d (edge %0d, inverted %0d), trigger pulses %0d, disabled %0d",
             xtrig_events, xtrig_edge_events, xtrig_inverted_events, trigger_pulses,
             triggers_disabled);
    $display("saturated cycles %0d/%0d, saturating clears with addend %0d/%0d, ui wraps %0d",
             sat_reached[0], sat_reached[1], sat_clear_with_addend[0], sat_clear_with_addend[1],
             ui_wraps);
    $display("suppressed group matcher bits %0d, dictionary hits %0d; counted bytes %0d, ports %0d",
             suppressed_group_bits, suppressed_dict_hits, counted_byte_hits, counted_dict_hits);
    $display("error bits delivered %0d, suppressed %0d", delivered_error_bits,
             suppressed_error_bits);
    $display("positions with a partial start %0d, with a word offset %0d, starts cleared %0d",
             partial_starts, word_offsets, starts_cleared);
    if (partial_starts == 0 || word_offsets == 0 || starts_cleared == 0) begin
      fail("no partial start, no word offset or no start cleared outside LOCKED");
    end
    if (suppressed_hits == 0) fail("no hit was suppressed");
    if (delivered_error_bits == 0 || suppressed_error_bits == 0)
      fail("no error bit was delivered or none was suppressed");
    if (suppressed_group_bits == 0 || suppressed_dict_hits == 0)
      fail("no group matcher or dictionary hit was suppressed");
    if (counted_byte_hits == 0 || counted_dict_hits == 0)
      fail("no group matcher or dictionary hit was counted");
    if (clear_with_hits == 0 || clear_with_suppressed == 0) fail("no clear met a hit");
    if (anchors < 2 || rearms_ignored == 0) fail("too few arm anchors");
    if (xtrig_edge_events == 0 || xtrig_inverted_events == 0 ||
        xtrig_events == xtrig_edge_events) begin
      fail("cross-trigger modes not all seen");
    end
    if (trigger_pulses == 0 || triggers_disabled == 0)
      fail("no trigger pulse or no disabled output");
    for (int i = 0; i < SAT_COUNTERS; i++) begin
      if (sat_reached[i] == 0 || sat_clear_with_addend[i] == 0) fail("saturation not reached");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
