package pho_seq_tb_pkg;
  `include "pho_ref_seq.svh"
endpackage

module tb_seq;
  import pho_pkg::*;
  import pho_seq_tb_pkg::*;

  localparam int unsigned EVENT_DELAY = STAGE_EVENTS - STAGE_INGRESS;
  localparam int unsigned REPORT_DELAY = STAGE_LEVEL_REPORT - STAGE_INGRESS;
  localparam int unsigned COMMIT_GUARD = 32;
  localparam int unsigned STATUS_SETTLE = REPORT_DELAY + 8;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  localparam logic [15:0] TT_S0 = 16'hAAAA;
  localparam logic [15:0] TT_S0_AND_S1 = 16'h8888;
  localparam logic [15:0] TT_S0_OR_S1 = 16'hEEEE;
  localparam logic [15:0] TT_S0_OR_S1_OR_S2 = 16'hFEFE;
  localparam int unsigned IDLE_MATCHER = NUM_LANE_MATCHERS - 1;

  typedef struct {
    longint                 cycle;
    int unsigned            level;
    int unsigned            offset;
    int unsigned            group;
    logic [TIMESTAMP_W-1:0] timestamp;
    int                     aligned;
    int                     beyond;
  } expected_t;

  logic clk;
  logic rst_n;

  pho_level_cfg_t [NUM_LEVELS-1:0]        tb_seq_level_cfg;
  pho_seq_cfg_t                           tb_seq_cfg;
  pho_match_cfg_t [NUM_LANE_MATCHERS-1:0] tb_seq_match_cfg;
  pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] tb_seq_group_cfg;

  // the shadow that the design sees, written only where the register file would accept it
  pho_level_cfg_t [NUM_LEVELS-1:0]        shadow_level_cfg;
  pho_seq_cfg_t                           shadow_seq_cfg;
  pho_match_cfg_t [NUM_LANE_MATCHERS-1:0] shadow_match_cfg;
  pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] shadow_group_cfg;
  pho_ctrl_t                              tb_seq_ctrl_s0;
  pho_events_t                            tb_seq_events_s8;
  pho_level_report_t [NUM_LEVELS-1:0]     seq_tb_report_s16;
  logic                                   seq_tb_trigger_s16;
  pho_level_report_t                      seq_tb_capture_s16;
  logic [LEVEL_IDX_W-1:0]                 seq_tb_level;
  logic                                   seq_tb_stopped;

  pho_seq_top u_seq (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_seq_level_cfg     (shadow_level_cfg),
    .regs_seq_cfg           (shadow_seq_cfg),
    .regs_seq_match_cfg     (shadow_match_cfg),
    .regs_seq_group_cfg     (shadow_group_cfg),
    .regs_seq_ctrl_s0       (tb_seq_ctrl_s0),
    .merge_seq_events_s8    (tb_seq_events_s8),
    .seq_io_report_s16      (seq_tb_report_s16),
    .seq_capture_trigger_s16(seq_tb_capture_s16),
    .seq_regs_level         (seq_tb_level),
    .seq_regs_stopped       (seq_tb_stopped)
  );

  assign seq_tb_trigger_s16 = seq_tb_capture_s16.complete;

  pho_ref_seq model;

  // stimulus of the reference cycle being built
  longint      cycle;
  pho_ctrl_t   stim_ctrl;
  pho_events_t stim_events;
  logic        armed;
  longint      last_commit;
  logic [TIMESTAMP_W-1:0] anchor[NUM_GROUPS];

  // pipelines between stimulus, events and reports
  pho_events_t                         event_queue[$];
  pho_level_report_t [NUM_LEVELS-1:0]  report_queue[$];
  bit                                  trigger_queue[$];
  expected_t                           hand_queue[$];

  // results
  int unsigned errors;
  int unsigned checks;
  int unsigned completions;
  int unsigned level_completions[NUM_LEVELS];
  int unsigned busy_words;
  int unsigned full_words;
  int unsigned hand_checks;
  int unsigned triggers;
  int unsigned status_checks;
  int unsigned resets;
  int unsigned quiet_cycles;
  int unsigned partial_windows;
  int unsigned held_completions;
  int unsigned beyond_completions;
  logic [4:0]  last_status;
  string       test_name;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // setup builders
  function automatic pho_selector_cfg_t lane_sel(int unsigned index);
    pho_selector_cfg_t selector = '0;
    selector.kind = SEL_LANE_MATCH;
    selector.index = LANE_MATCHER_IDX_W'(index);
    return selector;
  endfunction

  function automatic pho_selector_cfg_t group_sel(int unsigned index);
    pho_selector_cfg_t selector = '0;
    selector.kind = SEL_GROUP_MATCH;
    selector.index = LANE_MATCHER_IDX_W'(index);
    return selector;
  endfunction

  function automatic pho_selector_cfg_t xtrig_sel(int unsigned index);
    pho_selector_cfg_t selector = '0;
    selector.kind = SEL_XTRIG;
    selector.index = LANE_MATCHER_IDX_W'(index);
    return selector;
  endfunction

  function automatic pho_selector_cfg_t prbs_sel(int unsigned lane);
    pho_selector_cfg_t selector = '0;
    selector.kind = SEL_PRBS;
    selector.index = LANE_MATCHER_IDX_W'(lane);
    return selector;
  endfunction

  function automatic pho_selector_cfg_t dict_sel(int unsigned id, int unsigned mask);
    pho_selector_cfg_t selector = '0;
    selector.kind = SEL_DICT;
    selector.dict_id = DICT_ID_W'(id);
    selector.dict_id_mask = DICT_ID_W'(mask);
    return selector;
  endfunction

  function automatic pho_level_cfg_t make_level(pho_selector_cfg_t selector0, logic [15:0] truth_table,
                                                int unsigned count, int unsigned min_distance = 0,
                                                int unsigned max_distance = 0, int unsigned timeout = 0,
                                                int unsigned restart_level = 0, int unsigned group = 0);
    pho_level_cfg_t cfg = '0;
    cfg.selector[0] = selector0;
    for (int s = 1; s < NUM_SELECTORS; s++) cfg.selector[s] = lane_sel(IDLE_MATCHER);
    cfg.truth_table = truth_table;
    cfg.count = count;
    cfg.min_distance = min_distance;
    cfg.max_distance = max_distance;
    cfg.timeout = timeout;
    cfg.restart_level = LEVEL_IDX_W'(restart_level);
    cfg.distance_group = GROUP_IDX_W'(group);
    return cfg;
  endfunction

  function automatic void clear_setup();
    tb_seq_level_cfg = '0;
    tb_seq_cfg = '0;
    tb_seq_match_cfg = '0;
    tb_seq_group_cfg = '0;
    for (int m = 0; m < NUM_LANE_MATCHERS; m++) tb_seq_match_cfg[m].length = PATTERN_LEN_W'(8);
  endfunction

  function automatic void set_sequence(int unsigned final_level, bit continuous);
    tb_seq_cfg.final_level = LEVEL_IDX_W'(final_level);
    tb_seq_cfg.continuous = continuous;
  endfunction

  // shadow changes wait for the commit in flight
  function automatic void write_shadow();
    shadow_level_cfg = tb_seq_level_cfg;
    shadow_seq_cfg   = tb_seq_cfg;
    shadow_match_cfg = tb_seq_match_cfg;
    shadow_group_cfg = tb_seq_group_cfg;
    model.set_shadow(tb_seq_level_cfg, tb_seq_cfg, tb_seq_match_cfg, tb_seq_group_cfg);
  endfunction

  task automatic publish_setup();
    while (cycle - last_commit < COMMIT_GUARD) idle(1);
    write_shadow();
  endtask

  function automatic bit shadow_writable();
    return cycle - last_commit >= COMMIT_GUARD;
  endfunction

  // stimulus helpers
  // a whole aligned word of a group, or a gap
  function automatic void set_word(int unsigned g, bit word);
    stim_events.position[g].start          = word ? '0 : WINDOW_START_W'(WORD_W);
    stim_events.position[g].phase          = '0;
    stim_events.position[g].word_delivered = word;
  endfunction

  function automatic void default_positions();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      set_word(g, 1'b1);
      stim_events.position[g].base_ui = TIMESTAMP_W'(32 * cycle + 1000 * g);
    end
  endfunction

  function automatic void clear_stimulus();
    stim_ctrl = '0;
    stim_events = '0;
    default_positions();
  endfunction

  function automatic void lane_hit(int unsigned matcher, int unsigned offset);
    stim_events.lane_hit[matcher][offset] = 1'b1;
  endfunction

  function automatic void group_hit(int unsigned matcher, int unsigned offset);
    stim_events.group_hit[matcher][offset] = 1'b1;
  endfunction

  function automatic void prbs_hit(int unsigned lane, int unsigned offset);
    stim_events.prbs_error[lane][offset] = 1'b1;
  endfunction

  function automatic void dict_hit(int unsigned port, int unsigned offset, int unsigned id);
    stim_events.dict_hit[port].hit = 1'b1;
    stim_events.dict_hit[port].position = OFFSET_W'(offset);
    stim_events.dict_hit[port].id = DICT_ID_W'(id);
  endfunction

  // the report's offset and beyond_word are checked when given
  function automatic void expect_completion(longint at_cycle, int unsigned level, int unsigned offset,
                                            longint unsigned timestamp, int unsigned group = 0,
                                            int aligned = -1, int beyond = -1);
    hand_queue.push_back('{at_cycle, level, offset, group, TIMESTAMP_W'(timestamp), aligned, beyond});
  endfunction

  function automatic string report_text(pho_level_report_t report);
    if (!report.complete) return "none";
    return $sformatf("offset %0d group %0d timestamp %0d beyond %0b", report.offset, report.group,
                     report.timestamp, report.beyond_word);
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      clear_stimulus();
      step();
    end
  endtask

  // one reference cycle: commands now, events at stage 8, reports checked at stage 16
  task automatic step();
    logic [4:0] status;
    pho_level_report_t [NUM_LEVELS-1:0] expected;
    pho_level_report_t [NUM_LEVELS-1:0] checked;
    bit [NUM_LEVELS-1:0] seen;
    bit trigger;
    bit trigger_checked;

    @(negedge clk);

    // positions relative to the anchors of the last arm
    if (stim_ctrl.arm || (stim_ctrl.rearm && armed)) begin
      for (int g = 0; g < NUM_GROUPS; g++) anchor[g] = stim_events.position[g].base_ui;
    end
    for (int g = 0; g < NUM_GROUPS; g++) stim_events.position[g].base_ui -= anchor[g];

    // commands
    armed = (armed | stim_ctrl.arm) & ~stim_ctrl.disarm;
    stim_ctrl.armed = armed;
    tb_seq_ctrl_s0 = stim_ctrl;
    if (stim_ctrl.commit) last_commit = cycle;

    // events
    event_queue.push_back(stim_events);
    tb_seq_events_s8 = event_queue.pop_front();

    // model
    model.reference = cycle;
    foreach (model.prbs_error[lane]) model.prbs_error[lane] = stim_events.prbs_error[lane];
    model.step(stim_events.lane_hit, stim_events.group_hit, stim_events.dict_hit, stim_events.xtrig,
               {stim_events.position[3].start, stim_events.position[2].start,
                stim_events.position[1].start, stim_events.position[0].start},
               {stim_events.position[3].phase, stim_events.position[2].phase,
                stim_events.position[1].phase, stim_events.position[0].phase},
               {stim_events.position[3].word_delivered, stim_events.position[2].word_delivered,
                stim_events.position[1].word_delivered, stim_events.position[0].word_delivered},
               {stim_events.position[3].base_ui, stim_events.position[2].base_ui,
                stim_events.position[1].base_ui, stim_events.position[0].base_ui},
               stim_ctrl.arm, stim_ctrl.disarm, stim_ctrl.rearm, stim_ctrl.commit);
    expected = '0;
    seen = '0;
    trigger = 1'b0;
    foreach (model.completions[i]) begin
      pho_ref_seq::completion_t done = model.completions[i];

      // the final level and level 7 trigger
      if (done.level == int'(model.active_seq.final_level) || done.level == NUM_LEVELS - 1) trigger = 1'b1;
      if (seen[done.level]) begin
        fail($sformatf("model: level %0d completes twice in cycle %0d", done.level, cycle));
      end
      seen[done.level] = 1'b1;
      expected[done.level].complete = 1'b1;
      expected[done.level].offset = OFFSET_W'(done.offset);
      expected[done.level].beyond_word = done.beyond_word;
      expected[done.level].group = GROUP_IDX_W'(done.group);
      expected[done.level].timestamp = done.timestamp;
      completions++;
      level_completions[done.level]++;
      if (done.position < stim_events.position[done.group].start &&
          stim_events.position[done.group].start != WINDOW_START_W'(WORD_W)) begin
        held_completions++;
      end
      if (done.beyond_word) beyond_completions++;

      // hand-worked results of the directed tests
      if (hand_queue.size() != 0) begin
        expected_t hand = hand_queue.pop_front();
        hand_checks++;
        if (hand.cycle != cycle || hand.level != done.level || hand.offset != done.position ||
            (hand.aligned >= 0 && hand.aligned != int'(done.offset)) ||
            (hand.beyond >= 0 && hand.beyond != int'(done.beyond_word)) ||
            hand.group != done.group || hand.timestamp != done.timestamp) begin
          fail({$sformatf("model: cycle %0d level %0d position %0d group %0d timestamp %0d, ", cycle,
                          done.level, done.position, done.group, done.timestamp),
                $sformatf("hand result cycle %0d level %0d offset %0d group %0d timestamp %0d", hand.cycle,
                          hand.level, hand.offset, hand.group, hand.timestamp)});
        end
      end else if (test_name != "seq_random" && test_name != "seq_reset") begin
        fail($sformatf("model: unexpected completion of level %0d at cycle %0d position %0d", done.level, cycle,
                       done.position));
      end
    end
    if (model.completions.size() > 1) busy_words++;
    if (model.completions.size() == 4) full_words++;
    report_queue.push_back(expected);
    trigger_queue.push_back(trigger);
    if (trigger) triggers++;

    // reports of reference cycle cycle - 16
    checked = report_queue.pop_front();
    trigger_checked = trigger_queue.pop_front();
    checks++;
    if (seq_tb_trigger_s16 !== trigger_checked) begin
      fail($sformatf("cycle %0d: capture trigger %b, expected %b", cycle - longint'(REPORT_DELAY), seq_tb_trigger_s16,
                     trigger_checked));
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      pho_level_report_t seen_report = seq_tb_report_s16[l];
      bit same = seen_report.complete === checked[l].complete;
      if (same && checked[l].complete) begin
        same = seen_report.offset === checked[l].offset && seen_report.group === checked[l].group &&
               seen_report.beyond_word === checked[l].beyond_word &&
               seen_report.timestamp === checked[l].timestamp;
      end
      checks++;
      if (!same) begin
        fail($sformatf("cycle %0d level %0d: report %s, expected %s", cycle - longint'(REPORT_DELAY), l,
                       report_text(seen_report), report_text(checked[l])));
      end
    end

    // level and stopped status once no restart, completion or command has happened for a while
    status = {model.armed, model.armed && model.stopped, 3'(model.level)};
    if (status != last_status || model.restarted || model.completions.size() != 0 ||
        {stim_ctrl.arm, stim_ctrl.disarm, stim_ctrl.rearm, stim_ctrl.commit} != '0) begin
      quiet_cycles = 0;
    end else begin
      quiet_cycles++;
    end
    last_status = status;

    // stopped is the armed state after a single-shot trigger, so a disarmed sequencer is not stopped
    if (quiet_cycles >= STATUS_SETTLE) begin
      status_checks++;
      if (seq_tb_stopped !== (model.armed && model.stopped)) begin
        fail($sformatf("cycle %0d: stopped status %b, expected %b", cycle, seq_tb_stopped,
                       model.armed && model.stopped));
      end
      if (model.armed && seq_tb_level !== LEVEL_IDX_W'(model.level)) begin
        fail($sformatf("cycle %0d: level status %0d, expected %0d", cycle, seq_tb_level, model.level));
      end
    end

    cycle++;
  endtask

  task automatic drain();
    idle(REPORT_DELAY + 4);
  endtask

  // reset in mid-traffic drops everything in flight and returns to the reset setup
  task automatic reset_traffic(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      checks++;
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (seq_tb_report_s16[l].complete !== 1'b0) fail($sformatf("level %0d reports during reset", l));
      end
      if (seq_tb_stopped !== 1'b0) fail("stopped status during reset");
      if (seq_tb_trigger_s16 !== 1'b0) fail("capture trigger during reset");
    end

    model.reset();
    clear_setup();
    event_queue.delete();
    report_queue.delete();
    trigger_queue.delete();
    for (int i = 0; i < EVENT_DELAY; i++) event_queue.push_back('0);
    for (int i = 0; i < REPORT_DELAY; i++) begin
      report_queue.push_back('0);
      trigger_queue.push_back(1'b0);
    end
    tb_seq_ctrl_s0 = '0;
    tb_seq_events_s8 = '0;
    armed = 1'b0;
    foreach (anchor[g]) anchor[g] = '0;
    last_commit = cycle - longint'(COMMIT_GUARD);
    quiet_cycles = 0;
    last_status = '0;
    resets++;
    rst_n = 1'b1;
  endtask

  // stream matcher for the directed tests, bit 0 of a word first in time
  bit lane_stream[];

  function automatic logic [WORD_W-1:0] stream_hits(int word, logic [PATTERN_W-1:0] pattern, int length);
    logic [WORD_W-1:0] hits = '0;
    for (int offset = 0; offset < WORD_W; offset++) begin
      int last = word * WORD_W + offset;
      int first = last - length + 1;
      bit match = first >= 0;
      for (int k = 0; k < length && match; k++) begin
        if (lane_stream[first + k] != pattern[k]) match = 1'b0;
      end
      hits[offset] = match;
    end
    return hits;
  endfunction

  function automatic void place_byte(int position, logic [7:0] value);
    for (int k = 0; k < 8; k++) lane_stream[position + k] = value[k];
  endfunction

  // four advances in one word
  task automatic run_four_advances();
    clear_setup();
    set_sequence(3, 1'b0);
    tb_seq_match_cfg[1].length = '0;
    tb_seq_match_cfg[3].length = PATTERN_LEN_W'(5);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 8);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 1, 0);
    tb_seq_level_cfg[3] = make_level(lane_sel(3), TT_S0, 1, 8);
    publish_setup();

    expect_completion(5, 0, 0, 96);
    expect_completion(5, 1, 8, 104);
    expect_completion(5, 2, 16, 112);
    expect_completion(5, 3, 24, 120);
    expect_completion(10, 0, 1, 65);
    expect_completion(10, 1, 9, 73);
    expect_completion(10, 2, 17, 81);
    expect_completion(11, 3, 0, 96);
    for (int k = 0; k < 40; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        5: begin
          lane_hit(0, 0);
          lane_hit(1, 7);
          lane_hit(1, 8);
          lane_hit(2, 15);
          lane_hit(2, 16);
          lane_hit(3, 23);
          lane_hit(3, 24);
        end
        6: lane_hit(0, 3);
        8: stim_ctrl.rearm = 1'b1;
        10: begin
          lane_hit(0, 1);
          lane_hit(1, 8);
          lane_hit(1, 9);
          lane_hit(2, 16);
          lane_hit(2, 17);
          lane_hit(3, 24);
        end
        11: lane_hit(3, 0);
        default: ;
      endcase
      step();
    end

    // programmed minimum above 8
    tb_seq_level_cfg[1].min_distance = 9;
    tb_seq_level_cfg[2].min_distance = 10;
    tb_seq_level_cfg[3].min_distance = 11;
    publish_setup();
    expect_completion(44, 0, 0, 64);
    expect_completion(44, 1, 9, 73);
    expect_completion(44, 2, 19, 83);
    expect_completion(44, 3, 30, 94);
    for (int k = 40; k < 80; k++) begin
      clear_stimulus();
      case (k)
        40: stim_ctrl.commit = 1'b1;
        42: stim_ctrl.rearm = 1'b1;
        44: begin
          lane_hit(0, 0);
          lane_hit(1, 8);
          lane_hit(1, 9);
          lane_hit(2, 18);
          lane_hit(2, 19);
          lane_hit(3, 29);
          lane_hit(3, 30);
        end
        default: ;
      endcase
      step();
    end

    // minimum set by the matcher length
    tb_seq_match_cfg[1].length = PATTERN_LEN_W'(12);
    tb_seq_match_cfg[3].length = PATTERN_LEN_W'(70);
    for (int l = 1; l < 4; l++) tb_seq_level_cfg[l].min_distance = 0;
    publish_setup();
    expect_completion(84, 0, 2, 66);
    expect_completion(84, 1, 14, 78);
    expect_completion(84, 2, 22, 86);
    expect_completion(86, 3, 22, 150);
    for (int k = 80; k < 100; k++) begin
      clear_stimulus();
      case (k)
        80: stim_ctrl.commit = 1'b1;
        82: stim_ctrl.rearm = 1'b1;
        84: begin
          lane_hit(0, 2);
          lane_hit(1, 13);
          lane_hit(1, 14);
          lane_hit(2, 22);
          lane_hit(3, 31);
        end
        85: lane_hit(3, 31);
        86: begin
          lane_hit(3, 13);
          lane_hit(3, 22);
        end
        default: ;
      endcase
      step();
    end
  endtask

  // counts above 32
  task automatic run_counts();
    clear_setup();
    set_sequence(2, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 40);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 35);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 33);
    publish_setup();
    expect_completion(4, 0, 7, 71);
    expect_completion(5, 1, 17, 113);
    expect_completion(37, 2, 31, 1151);
    for (int k = 0; k < 60; k++) begin
      clear_stimulus();
      if (k == 0) stim_ctrl.commit = 1'b1;
      if (k == 2) stim_ctrl.arm = 1'b1;
      if (k >= 3 && k <= 4) stim_events.lane_hit[0] = '1;
      if (k >= 4 && k <= 5) stim_events.lane_hit[1] = '1;
      if (k >= 3) lane_hit(2, 31);
      step();
    end

    // exactly 32 in one word, and count 0
    tb_seq_level_cfg[0].count = 32;
    tb_seq_level_cfg[1].count = 0;
    tb_seq_level_cfg[2].count = 33;
    publish_setup();
    expect_completion(63, 0, 31, 63);
    expect_completion(64, 1, 7, 71);
    expect_completion(65, 2, 15, 111);
    for (int k = 60; k < 80; k++) begin
      clear_stimulus();
      if (k == 60) stim_ctrl.commit = 1'b1;
      if (k == 62) stim_ctrl.rearm = 1'b1;
      if (k == 63) stim_events.lane_hit[0] = '1;
      if (k == 64) begin
        lane_hit(1, 6);
        lane_hit(1, 7);
      end
      if (k >= 64 && k <= 66) stim_events.lane_hit[2] = '1;
      step();
    end
  endtask

  // maximum distance and timeout
  task automatic run_expiry();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 0, 20, 0, 0);
    publish_setup();
    expect_completion(5, 0, 4, 100);
    expect_completion(6, 0, 3, 131);
    expect_completion(6, 1, 23, 151);
    for (int k = 0; k < 40; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        5: begin
          lane_hit(0, 4);
          lane_hit(1, 26);
          lane_hit(0, 30);
        end
        6: begin
          lane_hit(0, 3);
          lane_hit(1, 23);
        end
        default: ;
      endcase
      step();
    end

    // timeouts, the last cycle wins
    set_sequence(2, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 0, 0, 1, 0);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 2, 0, 0, 3, 1);
    publish_setup();
    expect_completion(44, 0, 10, 74);
    expect_completion(45, 0, 20, 116);
    expect_completion(45, 1, 29, 125);
    expect_completion(48, 1, 2, 194);
    expect_completion(50, 2, 31, 287);
    for (int k = 40; k < 80; k++) begin
      clear_stimulus();
      case (k)
        40: stim_ctrl.commit = 1'b1;
        42: stim_ctrl.rearm = 1'b1;
        44: lane_hit(0, 10);
        45: begin
          lane_hit(1, 5);
          lane_hit(0, 20);
          lane_hit(1, 29);
        end
        46: begin
          lane_hit(2, 0);
          lane_hit(2, 10);
        end
        48: begin
          lane_hit(1, 2);
          lane_hit(2, 3);
          lane_hit(2, 10);
        end
        50: lane_hit(2, 31);
        default: ;
      endcase
      step();
    end

    // maximum distance with restart to level 1 in continuous mode
    set_sequence(2, 1'b1);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 1, 0, 40, 0, 1);
    publish_setup();
    expect_completion(84, 0, 0, 64);
    expect_completion(84, 1, 8, 72);
    expect_completion(86, 1, 0, 128);
    expect_completion(86, 2, 8, 136);
    expect_completion(87, 1, 31, 191);
    expect_completion(88, 2, 7, 199);
    for (int k = 80; k < 100; k++) begin
      clear_stimulus();
      case (k)
        80: stim_ctrl.commit = 1'b1;
        82: stim_ctrl.rearm = 1'b1;
        84: begin
          lane_hit(0, 0);
          lane_hit(1, 8);
        end
        85: lane_hit(2, 17);
        86: begin
          lane_hit(1, 0);
          lane_hit(2, 8);
        end
        87: lane_hit(1, 31);
        88: lane_hit(2, 7);
        90: stim_ctrl.disarm = 1'b1;
        92: lane_hit(1, 4);
        default: ;
      endcase
      step();
    end
  endtask

  // single-shot, continuous, rearm and disarm
  task automatic run_modes();
    clear_setup();
    set_sequence(0, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 2);
    publish_setup();
    expect_completion(3, 0, 20, 52);
    expect_completion(7, 0, 2, 34);
    expect_completion(13, 0, 5, 5);
    for (int k = 0; k < 40; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        3: begin
          lane_hit(0, 5);
          lane_hit(0, 20);
        end
        4: lane_hit(0, 1);
        6: begin
          stim_ctrl.rearm = 1'b1;
          lane_hit(0, 2);
        end
        7: lane_hit(0, 2);
        9: stim_ctrl.disarm = 1'b1;
        10: stim_ctrl.rearm = 1'b1;
        11: begin
          lane_hit(0, 0);
          lane_hit(0, 1);
        end
        13: begin
          stim_ctrl.arm = 1'b1;
          lane_hit(0, 4);
          lane_hit(0, 5);
        end
        default: ;
      endcase
      step();
    end

    set_sequence(1, 1'b1);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 8, 0, 0, 1);
    publish_setup();
    expect_completion(43, 0, 3, 35);
    expect_completion(43, 1, 11, 43);
    expect_completion(44, 1, 0, 64);
    expect_completion(45, 1, 0, 96);
    expect_completion(47, 1, 31, 191);
    expect_completion(48, 0, 1, 1);
    expect_completion(48, 1, 9, 9);
    for (int k = 40; k < 80; k++) begin
      clear_stimulus();
      case (k)
        40: stim_ctrl.commit = 1'b1;
        42: stim_ctrl.rearm = 1'b1;
        43: begin
          lane_hit(0, 3);
          lane_hit(1, 11);
        end
        44: begin
          lane_hit(1, 0);
          lane_hit(1, 8);
        end
        45: lane_hit(1, 0);
        47: lane_hit(1, 31);
        48: begin
          stim_ctrl.rearm = 1'b1;
          lane_hit(1, 0);
          lane_hit(0, 1);
          lane_hit(1, 9);
        end
        default: ;
      endcase
      step();
    end

    // arm with commit, commit while running, commit while stopped
    set_sequence(1, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 3);
    publish_setup();
    expect_completion(81, 0, 4, 36);
    expect_completion(115, 0, 6, 1126);
    expect_completion(116, 1, 16, 1168);
    for (int k = 80; k < 170; k++) begin
      clear_stimulus();
      case (k)
        80: begin
          stim_ctrl.arm = 1'b1;
          stim_ctrl.commit = 1'b1;
        end
        81: lane_hit(0, 4);
        82: lane_hit(1, 0);
        83: lane_hit(1, 5);
        114: begin
          stim_ctrl.commit = 1'b1;
          lane_hit(1, 3);
        end
        115: begin
          lane_hit(1, 1);
          lane_hit(0, 6);
        end
        116: begin
          lane_hit(1, 0);
          lane_hit(1, 8);
          lane_hit(1, 16);
        end
        150: stim_ctrl.commit = 1'b1;
        151: lane_hit(0, 0);
        152: begin
          lane_hit(0, 1);
          lane_hit(1, 20);
        end
        default: ;
      endcase
      step();
    end
  endtask

  // cross-trigger inputs alone, with AND and with OR
  task automatic run_xtrig();
    clear_setup();
    set_sequence(2, 1'b0);
    tb_seq_level_cfg[0] = make_level(xtrig_sel(0), TT_S0, 2);
    tb_seq_level_cfg[1] = make_level(xtrig_sel(1), TT_S0_AND_S1, 2);
    tb_seq_level_cfg[1].selector[1] = lane_sel(5);
    tb_seq_level_cfg[2] = make_level(xtrig_sel(2), TT_S0_OR_S1, 4);
    tb_seq_level_cfg[2].selector[1] = lane_sel(6);
    publish_setup();
    expect_completion(4, 0, 31, 95);
    expect_completion(7, 1, 20, 180);
    expect_completion(10, 2, 31, 287);
    for (int k = 0; k < 40; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        3: begin
          stim_events.xtrig[0] = 1'b1;
          lane_hit(5, 4);
        end
        4: stim_events.xtrig[0] = 1'b1;
        5: stim_events.xtrig[1] = 1'b1;
        6: lane_hit(5, 3);
        7: begin
          stim_events.xtrig[1] = 1'b1;
          lane_hit(5, 2);
          lane_hit(5, 20);
        end
        8: stim_events.xtrig[2] = 1'b1;
        9: begin
          stim_events.xtrig[2] = 1'b1;
          lane_hit(6, 4);
        end
        10: begin
          stim_events.xtrig[2] = 1'b1;
          lane_hit(6, 31);
        end
        default: ;
      endcase
      step();
    end

    // one pulse ORed with an idle matcher is one occurrence
    set_sequence(0, 1'b0);
    tb_seq_level_cfg[0] = make_level(xtrig_sel(0), TT_S0_OR_S1, 3);
    tb_seq_level_cfg[0].selector[1] = lane_sel(5);
    publish_setup();
    expect_completion(48, 0, 31, 223);
    for (int k = 40; k < 60; k++) begin
      clear_stimulus();
      case (k)
        40: stim_ctrl.commit = 1'b1;
        42: stim_ctrl.rearm = 1'b1;
        43: stim_events.xtrig[0] = 1'b1;
        47: lane_hit(5, 9);
        48: begin
          stim_events.xtrig[0] = 1'b1;
          lane_hit(5, 31);
        end
        default: ;
      endcase
      step();
    end
  endtask

  // simultaneous group and dictionary hits
  task automatic run_group_bytes();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_level_cfg[0] = make_level(group_sel(0), TT_S0_OR_S1_OR_S2, 3);
    tb_seq_level_cfg[0].selector[1] = group_sel(1);
    tb_seq_level_cfg[0].selector[2] = dict_sel(11'h123, 11'h0ff);
    tb_seq_level_cfg[1] = make_level(group_sel(2), TT_S0, 1);
    publish_setup();
    expect_completion(4, 0, 20, 84);
    expect_completion(6, 1, 20, 148);
    for (int k = 0; k < 30; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        3: begin
          group_hit(0, 10);
          group_hit(1, 10);
          dict_hit(0, 10, 11'h123);
          dict_hit(1, 10, 11'h123);
          dict_hit(2, 12, 11'h124);
        end
        4: begin
          group_hit(0, 4);
          dict_hit(3, 20, 11'h523);
        end
        5: group_hit(2, 20);
        6: begin
          group_hit(2, 19);
          group_hit(2, 20);
        end
        default: ;
      endcase
      step();
    end
  endtask

  // a boundary entry has no minimum
  task automatic run_restart_min();
    clear_setup();
    set_sequence(0, 1'b1);
    tb_seq_match_cfg[0].pattern = 64'ha5;
    tb_seq_match_cfg[0].mask = 64'hff;
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(8);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1, 8);
    publish_setup();

    lane_stream = new[WORD_W * 80];
    for (int word = 2; word < 80; word++) place_byte(word * WORD_W - 4, 8'ha5);
    for (int word = 2; word < 80; word++) expect_completion(word, 0, 3, 32 * (word - 2) + 3);
    for (int k = 0; k < 80; k++) begin

      // same again with a minimum above one word
      if (k == 38) begin
        tb_seq_level_cfg[0].min_distance = 40;
        publish_setup();
      end

      clear_stimulus();
      if (k == 0 || k == 40) stim_ctrl.commit = 1'b1;
      if (k == 2) stim_ctrl.arm = 1'b1;
      stim_events.lane_hit[0] = stream_hits(k, tb_seq_match_cfg[0].pattern, 8);
      step();
    end
  endtask

  // an 8-bit pattern on level 0 and a 16-bit one on level 1, same lane
  task automatic run_overlap();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_match_cfg[0].pattern = 64'ha5;
    tb_seq_match_cfg[0].mask = 64'hff;
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(8);
    tb_seq_match_cfg[1].pattern = 64'ha5a5;
    tb_seq_match_cfg[1].mask = 64'hffff;
    tb_seq_match_cfg[1].length = PATTERN_LEN_W'(16);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1);
    publish_setup();

    lane_stream = new[WORD_W * 100];
    for (int b = 0; b < 3; b++) place_byte(4 * WORD_W + 4 + 8 * b, 8'ha5);
    for (int b = 0; b < 2; b++) place_byte(12 * WORD_W + 4 + 8 * b, 8'ha5);
    for (int b = 0; b < 3; b++) place_byte(14 * WORD_W + 24 + 8 * b, 8'ha5);
    for (int b = 0; b < 3; b++) place_byte(44 * WORD_W + 4 + 8 * b, 8'ha5);
    for (int b = 0; b < 3; b++) place_byte(84 * WORD_W + 4 + 8 * b, 8'ha5);
    for (int b = 0; b < 2; b++) place_byte(85 * WORD_W + 12 + 8 * b, 8'ha5);
    expect_completion(4, 0, 11, 75);
    expect_completion(4, 1, 27, 91);
    expect_completion(12, 0, 11, 75);
    expect_completion(14, 0, 31, 63);
    expect_completion(15, 1, 15, 79);
    expect_completion(44, 0, 11, 75);
    expect_completion(44, 1, 27, 91);
    expect_completion(84, 0, 11, 75);
    expect_completion(85, 1, 27, 123);
    for (int k = 0; k < 100; k++) begin
      clear_stimulus();

      // a long matcher that never hits, first outside the true rows, then inside
      if (k == 40 || k == 80) begin
        tb_seq_match_cfg[2].length = PATTERN_LEN_W'(40);
        tb_seq_level_cfg[1].selector[1] = lane_sel(2);
        tb_seq_level_cfg[1].truth_table = (k == 40) ? 16'h0002 : TT_S0;
        publish_setup();
      end

      if (k == 0 || k == 40 || k == 80) stim_ctrl.commit = 1'b1;
      if (k == 2) stim_ctrl.arm = 1'b1;
      if (k == 10 || k == 13 || k == 42 || k == 82) stim_ctrl.rearm = 1'b1;
      stim_events.lane_hit[0] = stream_hits(k, tb_seq_match_cfg[0].pattern, 8);
      stim_events.lane_hit[1] = stream_hits(k, tb_seq_match_cfg[1].pattern, 16);
      step();
    end
  endtask

  // distance group with gap cycles
  task automatic run_gap_positions();
    longint unsigned next_ui;
    clear_setup();
    set_sequence(2, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1, 0, 0, 0, 0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 12, 0, 0, 0, 1);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 1, 0, 60, 0, 0, 1);
    publish_setup();
    expect_completion(5, 0, 30, 126, 1);
    expect_completion(8, 1, 10, 138, 1);
    expect_completion(10, 2, 5, 192, 1);
    expect_completion(22, 0, 17, 64, 1);
    expect_completion(24, 1, 12, 76, 1);
    expect_completion(29, 0, 31, 63, 1);
    expect_completion(31, 1, 11, 75, 1);
    expect_completion(34, 0, 2, 198, 1);
    expect_completion(34, 1, 14, 210, 1);
    expect_completion(34, 2, 22, 218, 1);
    expect_completion(53, 0, 5, (longint'(1) << TIMESTAMP_W) - 31, 1);
    expect_completion(53, 1, 20, (longint'(1) << TIMESTAMP_W) - 16, 1);
    expect_completion(54, 2, 10, 6, 1);
    expect_completion(61, 0, 0, 32, 1);
    expect_completion(61, 1, 31, 63, 1);
    expect_completion(63, 0, 3, (longint'(1) << TIMESTAMP_W) - 133, 1);
    expect_completion(71, 0, 20, 52, 1);
    expect_completion(72, 1, 5, 34, 1);
    expect_completion(73, 2, 8, 42, 1);
    expect_completion(82, 0, 3, (longint'(1) << TIMESTAMP_W) - 5, 1);
    expect_completion(82, 1, 15, 7, 1);
    expect_completion(82, 2, 23, 15, 1);
    expect_completion(92, 0, 25, (longint'(1) << TIMESTAMP_W) - 5, 1);
    expect_completion(94, 1, 5, 7, 1);
    expect_completion(94, 2, 13, 15, 1);
    expect_completion(102, 0, 20, 20, 1);
    expect_completion(104, 1, 30, 32, 1);
    expect_completion(105, 2, 6, 40, 1);

    next_ui = 256;
    for (int k = 0; k < 120; k++) begin
      if (k == 100) begin
        tb_seq_level_cfg[1].count = 2;
        publish_setup();
      end

      // group 1 positions, with the steps of an estimate before lock in some gaps
      clear_stimulus();
      if (k == 32) next_ui += 100;
      if (k == 52) next_ui -= 100;
      if (k == 62) next_ui -= 200;
      if (k == 72) next_ui -= 30;
      if (k == 81) next_ui -= 40;
      if (k == 89) next_ui = 4968;
      if (k == 91) next_ui = 4938;
      if (k == 101) next_ui = 6000;
      if (k == 103) next_ui -= 30;
      set_word(1, !(k inside {6, 7, 10, 22, 23, 30, 32, 33, 52, 62, 72, 81, 89, 91, 93, 101, 103}));
      stim_events.position[1].base_ui = TIMESTAMP_W'(next_ui);
      if (stim_events.position[1].word_delivered) next_ui += 32;

      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        5: lane_hit(0, 30);
        6: lane_hit(1, 0);
        7: lane_hit(1, 20);
        8: begin
          lane_hit(1, 9);
          lane_hit(1, 10);
        end
        10: lane_hit(2, 5);
        20: stim_ctrl.rearm = 1'b1;
        22: lane_hit(0, 17);
        23: lane_hit(1, 31);
        24: begin
          lane_hit(1, 11);
          lane_hit(1, 12);
        end
        28: stim_ctrl.rearm = 1'b1;
        29: lane_hit(0, 31);
        30: lane_hit(1, 0);
        31: lane_hit(1, 11);
        32: lane_hit(2, 0);
        34: begin
          lane_hit(0, 2);
          lane_hit(1, 14);
          lane_hit(2, 22);
        end
        50: stim_ctrl.rearm = 1'b1;
        53: begin
          lane_hit(0, 5);
          lane_hit(1, 20);
        end
        54: lane_hit(2, 10);
        60: stim_ctrl.rearm = 1'b1;
        61: begin
          lane_hit(0, 0);
          lane_hit(1, 31);
        end
        62: lane_hit(2, 0);
        63: lane_hit(0, 3);

        // a step back gives a negative distance, which is a large unsigned one
        70: stim_ctrl.rearm = 1'b1;
        71: lane_hit(0, 20);
        72: lane_hit(1, 5);
        73: lane_hit(2, 8);

        // distances across the wrap of the position
        80: stim_ctrl.rearm = 1'b1;
        82: begin
          lane_hit(0, 3);
          lane_hit(1, 6);
          lane_hit(1, 14);
          lane_hit(1, 15);
          lane_hit(2, 23);
        end

        // the same with the wrap in a gap cycle
        90: stim_ctrl.rearm = 1'b1;
        92: lane_hit(0, 25);
        93: begin
          lane_hit(1, 4);
          lane_hit(1, 20);
        end
        94: begin
          lane_hit(1, 4);
          lane_hit(1, 5);
          lane_hit(2, 13);
        end

        // a negative distance counts, and the minimum still applies once it is positive again
        100: stim_ctrl.commit = 1'b1;
        102: begin
          stim_ctrl.rearm = 1'b1;
          lane_hit(0, 20);
        end
        103: lane_hit(1, 7);
        104: begin
          lane_hit(1, 25);
          lane_hit(1, 30);
        end
        105: lane_hit(2, 6);
        default: ;
      endcase
      step();
    end
  endtask

  // restart levels above the final level: they advance, and level 7 acts as final
  task automatic run_restart_above_final();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 0, 20, 0, 5);
    tb_seq_level_cfg[5] = make_level(lane_sel(5), TT_S0, 1);
    tb_seq_level_cfg[6] = make_level(lane_sel(6), TT_S0, 1);
    tb_seq_level_cfg[7] = make_level(lane_sel(7), TT_S0, 1);
    publish_setup();

    // the maximum of level 1 passes at offset 24, level 5 is entered at the next boundary
    expect_completion(4, 0, 3, 67);
    expect_completion(5, 5, 2, 98);
    expect_completion(5, 6, 10, 106);
    expect_completion(5, 7, 18, 114);
    for (int k = 0; k < 40; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        4: lane_hit(0, 3);
        5: begin
          lane_hit(5, 2);
          lane_hit(6, 10);
          lane_hit(7, 18);
        end
        6: begin
          lane_hit(0, 0);
          lane_hit(5, 4);
          lane_hit(7, 20);
        end
        default: ;
      endcase
      step();
    end
    drain();
    if (triggers != 1) fail($sformatf("%0d triggers after the single-shot part, expected 1", triggers));

    // continuous: the final level restarts above itself, and level 7 restarts at level 0
    set_sequence(2, 1'b1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 1, 0, 0, 0, 6);
    publish_setup();
    expect_completion(cycle + 4, 0, 0, 64);
    expect_completion(cycle + 4, 1, 8, 72);
    expect_completion(cycle + 4, 2, 16, 80);
    expect_completion(cycle + 5, 6, 1, 97);
    expect_completion(cycle + 5, 7, 9, 105);
    expect_completion(cycle + 6, 0, 5, 133);
    for (int k = 0; k < 20; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.rearm = 1'b1;
        4: begin
          lane_hit(0, 0);
          lane_hit(1, 8);
          lane_hit(2, 16);
          lane_hit(6, 20);
        end
        5: begin
          lane_hit(6, 1);
          lane_hit(7, 9);
        end
        6: lane_hit(0, 5);
        default: ;
      endcase
      step();
    end
    drain();
    if (triggers != 3) fail($sformatf("%0d triggers in all, expected 3", triggers));
  endtask

  // counts and timeouts beyond the narrow parts of their counters
  task automatic run_wide_counts();
    clear_setup();
    set_sequence(2, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1, 0, 0, 1000);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 2100, 0, 0, 200);
    tb_seq_level_cfg[2] = make_level(lane_sel(2), TT_S0, 1, 0, 0, 130);
    publish_setup();

    // level 2 times out after 130 cycles, and completes in the last cycle of its second stay
    expect_completion(3, 0, 10, 42);
    expect_completion(69, 1, 5, 2149);
    expect_completion(199, 0, 0, 6304);
    expect_completion(264, 1, 27, 8411);
    expect_completion(393, 2, 3, 12515);
    for (int k = 0; k < 420; k++) begin
      clear_stimulus();
      if (k == 0) stim_ctrl.commit = 1'b1;
      if (k == 2) stim_ctrl.arm = 1'b1;
      if (k == 3) lane_hit(0, 10);
      if (k == 199) lane_hit(0, 0);
      if (k >= 3 && k <= 300) stim_events.lane_hit[1] = '1;
      if (k == 393 || k == 394) lane_hit(2, 3);
      step();
    end
    if (triggers != 1) fail($sformatf("%0d triggers, expected 1", triggers));
  endtask

  // Group 0 positions of a relock: two words, three gap cycles that hold the estimate, then words
  // from the estimate plus the step. An episode rearms in its first word, and lane matchers 0 and 1
  // give the hits of levels 0 and 1.
  typedef struct {
    bit                     valid;
    longint unsigned        ui;
    logic [WORD_W-1:0]      first_hits;
    logic [WORD_W-1:0]      second_hits;
  } step_word_t;

  function automatic void relock_words(ref step_word_t words[$], input longint signed step_ui, input int count);
    longint unsigned ui = 1000;
    words.delete();
    for (int r = 0; r < count; r++) begin
      step_word_t word = '{1'b1, 0, '0, '0};
      if (r == 5) ui += longint'(step_ui);
      word.valid = !(r inside {2, 3, 4});
      word.ui = ui;
      if (r != 4) ui += WORD_W;
      words.push_back(word);
    end
  endfunction

  // the same without gaps, the step taken from one word to the next
  function automatic void locked_words(ref step_word_t words[$], input longint signed step_ui, input int count);
    longint unsigned ui = 1000;
    words.delete();
    for (int r = 0; r < count; r++) begin
      step_word_t word = '{1'b1, 0, '0, '0};
      if (r == 3) ui += longint'(step_ui);
      word.ui = ui;
      ui += WORD_W;
      words.push_back(word);
    end
  endfunction

  task automatic run_step_words(step_word_t words[$]);
    clear_stimulus();
    stim_ctrl.commit = 1'b1;
    step();
    idle(2);
    foreach (words[r]) begin
      clear_stimulus();
      if (r == 0) begin
        if (armed) stim_ctrl.rearm = 1'b1;
        else stim_ctrl.arm = 1'b1;
      end
      set_word(0, words[r].valid);
      stim_events.position[0].base_ui = TIMESTAMP_W'(words[r].ui);
      stim_events.lane_hit[0] = words[r].first_hits;
      stim_events.lane_hit[1] = words[r].second_hits;
      step();
    end
    idle(4);
  endtask

  // minimum, maximum and timeout of a level across a step of its group's position
  task automatic run_position_steps();
    step_word_t words[$];
    longint     start;

    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);

    // entered in a gap at UI 128, the next word starts at 127: d is huge at offset 0 and 16 at 17
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 24);
    publish_setup();
    relock_words(words, -1, 8);
    words[4].first_hits[3] = 1'b1;
    words[5].second_hits[17] = 1'b1;
    words[5].second_hits[26] = 1'b1;
    start = cycle + 3;
    expect_completion(start + 4, 0, 3, 128);
    expect_completion(start + 5, 1, 26, 153);
    run_step_words(words);

    // the maximum passes at offset 0 of the stepped-back word, level 0 follows at the next boundary
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 0, 40, 0, 0);
    publish_setup();
    relock_words(words, -1, 9);
    words[4].first_hits[3] = 1'b1;
    words[5].second_hits[17] = 1'b1;
    words[6].first_hits[2] = 1'b1;
    words[7].second_hits[5] = 1'b1;
    start = cycle + 3;
    expect_completion(start + 4, 0, 3, 128);
    expect_completion(start + 6, 0, 2, 161);
    expect_completion(start + 7, 1, 5, 196);
    run_step_words(words);

    // the timeout counts cycles, not UI, so the level restarts at the boundary of cycle te + 3
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 24, 0, 3, 0);
    publish_setup();
    relock_words(words, -1, 10);
    words[4].first_hits[3] = 1'b1;
    words[5].second_hits[17] = 1'b1;
    words[7].first_hits[0] = 1'b1;
    words[7].second_hits[0] = 1'b1;
    words[8].second_hits[30] = 1'b1;
    start = cycle + 3;
    expect_completion(start + 4, 0, 3, 128);
    expect_completion(start + 7, 0, 0, 191);
    expect_completion(start + 8, 1, 30, 253);
    run_step_words(words);
    drain();
    if (triggers != 3) fail($sformatf("%0d triggers after the single-shot part, expected 3", triggers));

    // continuous: a step back of 8 UI after an entry at offset 10 of a word, so d wraps to zero at
    // offset 18. The hit at 3 counts, 20 is below the minimum and 27 completes.
    set_sequence(1, 1'b1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 2, 8);
    publish_setup();
    locked_words(words, -40, 8);
    words[2].first_hits[10] = 1'b1;
    words[3].second_hits[3] = 1'b1;
    words[3].second_hits[20] = 1'b1;
    words[3].second_hits[27] = 1'b1;
    words[4].first_hits[0] = 1'b1;
    words[5].second_hits[0] = 1'b1;
    words[5].second_hits[9] = 1'b1;
    start = cycle + 3;
    expect_completion(start + 2, 0, 10, 74);
    expect_completion(start + 3, 1, 27, 83);
    expect_completion(start + 4, 0, 0, 88);
    expect_completion(start + 5, 1, 9, 129);
    run_step_words(words);

    // a step back of 25 UI after offset 10 keeps d negative through the whole word
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 8);
    publish_setup();
    locked_words(words, -57, 6);
    words[2].first_hits[10] = 1'b1;
    words[3].second_hits[20] = 1'b1;
    start = cycle + 3;
    expect_completion(start + 2, 0, 10, 74);
    expect_completion(start + 3, 1, 20, 59);
    run_step_words(words);

    // forward steps: 140 UI passes the maximum of 150 at offset 11, then 20 UI meets the minimum
    // of 40 at offset 20
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1, 40, 150, 0, 0);
    publish_setup();
    relock_words(words, 140, 12);
    words[4].first_hits[3] = 1'b1;
    words[5].second_hits[12] = 1'b1;
    words[6].first_hits[1] = 1'b1;
    words[7].second_hits[8] = 1'b1;
    words[7].second_hits[9] = 1'b1;
    words[8].valid = 1'b0;
    words[8].first_hits[4] = 1'b1;
    for (int r = 9; r < 12; r++) words[r].ui = words[r].ui - 12;
    words[9].second_hits[19] = 1'b1;
    words[9].second_hits[20] = 1'b1;
    start = cycle + 3;
    expect_completion(start + 4, 0, 3, 128);
    expect_completion(start + 6, 0, 1, 301);
    expect_completion(start + 7, 1, 9, 341);
    expect_completion(start + 8, 0, 4, 364);
    expect_completion(start + 9, 1, 20, 404);
    run_step_words(words);
    drain();
    if (triggers != 8) fail($sformatf("%0d triggers in all, expected 8", triggers));
  endtask

  // hit of one source kind: lane matcher, group matcher or PRBS lane
  typedef enum int {
    SOURCE_LANE,
    SOURCE_GROUP,
    SOURCE_PRBS
  } source_e;

  function automatic void source_hit(source_e source, int unsigned index, int unsigned offset);
    case (source)
      SOURCE_LANE: lane_hit(index, offset);
      SOURCE_GROUP: group_hit(index, offset);
      default: prbs_hit(index, offset);
    endcase
  endfunction

  // Level 0 (lane matcher 4) completes at the entry offset of the word after the arm, and level 1
  // is hit at distances span - 1 and span, so it completes exactly at the span. With miss_only the
  // hit at span - 1 is the last one and level 1 never completes. The window lasts until the commit
  // has landed, because the caller changes the shadow right after it.
  task automatic span_window(source_e source, int unsigned index, int unsigned span,
                             int unsigned entry_offset, bit miss_only = 1'b0);
    longint start;
    int unsigned entry = WORD_W + entry_offset;
    int unsigned target = entry + span;
    publish_setup();
    start = cycle;
    expect_completion(start + 3, 0, entry_offset, entry);
    if (!miss_only) expect_completion(start + 2 + target / WORD_W, 1, target % WORD_W, target);
    for (int k = 0; k < int'(target / WORD_W) + 6 || k < COMMIT_GUARD; k++) begin
      longint ui_word = cycle - (start + 2);
      clear_stimulus();
      if (k == 0) stim_ctrl.commit = 1'b1;
      if (k == 2) begin
        if (armed) stim_ctrl.rearm = 1'b1;
        else stim_ctrl.arm = 1'b1;
      end
      if (k == 3) lane_hit(4, entry_offset);
      if (ui_word == longint'((target - 1) / WORD_W)) source_hit(source, index, (target - 1) % WORD_W);
      if (!miss_only && ui_word == longint'(target / WORD_W)) source_hit(source, index, target % WORD_W);
      step();
    end
  endtask

  function automatic void span_levels(pho_selector_cfg_t selector);
    tb_seq_level_cfg[0] = make_level(lane_sel(4), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(selector, TT_S0, 1);
  endfunction

  // chained lane pair 0 and 1 spanning 128, met to the UI and missed by one
  task automatic run_span_128();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(64);
    tb_seq_match_cfg[1].chain = 1'b1;
    span_levels(lane_sel(1));
    span_window(SOURCE_LANE, 1, 128, 5);
    span_window(SOURCE_LANE, 1, 128, 31);
    span_window(SOURCE_LANE, 1, 128, 0);
    span_window(SOURCE_LANE, 1, 128, 0, 1'b1);
    span_window(SOURCE_LANE, 1, 128, 19, 1'b1);

    // a head length above 64 acts as 64
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(127);
    span_window(SOURCE_LANE, 1, 128, 12);

    // the same span from a chained group pair
    tb_seq_match_cfg[1].chain = 1'b0;
    tb_seq_group_cfg[2].match.length = PATTERN_LEN_W'(64);
    tb_seq_group_cfg[3].match.chain = 1'b1;
    span_levels(group_sel(3));
    span_window(SOURCE_GROUP, 3, 128, 7);
    span_window(SOURCE_GROUP, 3, 128, 7, 1'b1);

    // a programmed minimum above the span wins
    tb_seq_level_cfg[1].min_distance = 129;
    span_window(SOURCE_GROUP, 3, 129, 30);
  endtask

  // spans of chained tails, of heads and of pairs left unchained
  task automatic run_chain_spans();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_match_cfg[1].chain = 1'b1;
    span_levels(lane_sel(1));
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(0);
    span_window(SOURCE_LANE, 1, 65, 31);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(1);
    span_window(SOURCE_LANE, 1, 65, 0);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(33);
    tb_seq_match_cfg[1].length = PATTERN_LEN_W'(8);
    span_window(SOURCE_LANE, 1, 97, 17);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(63);
    span_window(SOURCE_LANE, 1, 127, 1);

    // the head keeps its own span, and a tail without the chain bit its own length
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(20);
    span_levels(lane_sel(0));
    span_window(SOURCE_LANE, 0, 20, 12);
    tb_seq_match_cfg[1].chain = 1'b0;
    tb_seq_match_cfg[1].length = PATTERN_LEN_W'(40);
    span_levels(lane_sel(1));
    span_window(SOURCE_LANE, 1, 40, 3);

    // the chain bit of an even matcher is reserved
    tb_seq_match_cfg[1].length = PATTERN_LEN_W'(30);
    tb_seq_match_cfg[2].chain = 1'b1;
    tb_seq_match_cfg[2].length = PATTERN_LEN_W'(12);
    span_levels(lane_sel(2));
    span_window(SOURCE_LANE, 2, 12, 20);

    // group pairs take the head length in whole bytes, at least one
    tb_seq_group_cfg[5].match.chain = 1'b1;
    tb_seq_group_cfg[5].match.length = PATTERN_LEN_W'(16);
    span_levels(group_sel(5));
    tb_seq_group_cfg[4].match.length = PATTERN_LEN_W'(0);
    span_window(SOURCE_GROUP, 5, 72, 7);
    tb_seq_group_cfg[4].match.length = PATTERN_LEN_W'(20);
    span_window(SOURCE_GROUP, 5, 80, 30);
    tb_seq_group_cfg[4].match.length = PATTERN_LEN_W'(63);
    span_window(SOURCE_GROUP, 5, 120, 1);
    tb_seq_group_cfg[4].match.length = PATTERN_LEN_W'(100);
    span_window(SOURCE_GROUP, 5, 128, 16);
    span_levels(group_sel(4));
    span_window(SOURCE_GROUP, 4, 64, 6);
    tb_seq_group_cfg[5].match.chain = 1'b0;
    span_levels(group_sel(5));
    span_window(SOURCE_GROUP, 5, 64, 4);

    // a chained tail outside the true rows adds no span, and PRBS adds none beside one inside them
    tb_seq_match_cfg[1].chain = 1'b1;
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(40);
    span_levels(lane_sel(10));
    tb_seq_level_cfg[1].selector[1] = lane_sel(1);
    tb_seq_level_cfg[1].truth_table = 16'h0002;
    span_window(SOURCE_LANE, 10, 8, 24);
    span_levels(prbs_sel(3));
    tb_seq_level_cfg[1].selector[1] = lane_sel(1);
    tb_seq_level_cfg[1].truth_table = TT_S0_OR_S1;
    span_window(SOURCE_PRBS, 3, 104, 9);
  endtask

  // A chained tail with a long span completes level 1, and levels 2 to 4 follow 8 UI apart, each
  // also hit one UI early. With the first completion at offset 7 or below all four share one word.
  task automatic chain_advance_window(int unsigned span, int unsigned entry_offset);
    longint start;
    int unsigned entry = WORD_W + entry_offset;
    int unsigned at[5];
    publish_setup();
    start = cycle;
    expect_completion(start + 3, 0, entry_offset, entry);
    for (int l = 1; l <= 4; l++) begin
      at[l] = entry + span + 8 * (l - 1);
      expect_completion(start + 2 + at[l] / WORD_W, l, at[l] % WORD_W, at[l]);
    end
    for (int k = 0; k < int'(at[4] / WORD_W) + 6 || k < COMMIT_GUARD; k++) begin
      longint ui_word = cycle - (start + 2);
      clear_stimulus();
      if (k == 0) stim_ctrl.commit = 1'b1;
      if (k == 2) begin
        if (armed) stim_ctrl.rearm = 1'b1;
        else stim_ctrl.arm = 1'b1;
      end
      if (k == 3) lane_hit(4, entry_offset);
      for (int l = 1; l <= 4; l++) begin
        for (int early = 0; early <= 1; early++) begin
          int unsigned position = at[l] - early;
          if (ui_word != longint'(position / WORD_W)) continue;
          case (l)
            1: lane_hit(1, position % WORD_W);
            2: lane_hit(8, position % WORD_W);
            3: lane_hit(9, position % WORD_W);
            default: prbs_hit(6, position % WORD_W);
          endcase
        end
      end
      step();
    end
  endtask

  task automatic run_chain_advances();
    clear_setup();
    set_sequence(4, 1'b0);
    tb_seq_match_cfg[1].chain = 1'b1;
    tb_seq_level_cfg[0] = make_level(lane_sel(4), TT_S0, 1);
    tb_seq_level_cfg[1] = make_level(lane_sel(1), TT_S0, 1);
    tb_seq_level_cfg[2] = make_level(lane_sel(8), TT_S0, 1);
    tb_seq_level_cfg[3] = make_level(lane_sel(9), TT_S0, 1);
    tb_seq_level_cfg[4] = make_level(prbs_sel(6), TT_S0, 1);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(64);
    chain_advance_window(128, 0);
    chain_advance_window(128, 7);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(1);
    chain_advance_window(65, 31);
    tb_seq_match_cfg[0].length = PATTERN_LEN_W'(40);
    chain_advance_window(104, 2);
  endtask

  // PRBS error vectors alone, with a lane matcher and with a cross-trigger input
  // Group 0 with its frontier 8 UI into each aligned word, then a partial window, a window that
  // ends a word, and a gap. Level 0 is continuous and restarts at the next cycle.
  task automatic run_frontier();
    longint unsigned frontier = 40;

    clear_setup();
    tb_seq_level_cfg[0] = make_level(lane_sel(0), TT_S0, 1);
    set_sequence(0, 1'b1);
    publish_setup();

    // arm at cycle k = 2, where the base is 104
    expect_completion(cycle + 5, 0, 27, 123, 0, 3, 1);
    expect_completion(cycle + 6, 0, 12, 140, 0, 20, 0);
    expect_completion(cycle + 9, 0, 10, 224, 0, 8, 0);
    expect_completion(cycle + 10, 0, 30, 254, 0, 6, 1);
    expect_completion(cycle + 11, 0, 5, 256, 0, 8, 0);

    for (int k = 0; k < 16; k++) begin
      int unsigned fresh = (k == 9) ? 8 : (k == 10) ? 24 : (k == 11) ? 0 : WORD_W;
      clear_stimulus();
      stim_events.position[0].base_ui = TIMESTAMP_W'(frontier);
      stim_events.position[0].start = WINDOW_START_W'(WORD_W - fresh);
      stim_events.position[0].word_delivered = (frontier % WORD_W) + fresh >= WORD_W;
      frontier += fresh;
      stim_events.position[0].phase = OFFSET_W'(frontier % WORD_W);
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        5: lane_hit(0, 27);
        6: lane_hit(0, 12);
        9: lane_hit(0, 10);
        10: lane_hit(0, 30);
        11: lane_hit(0, 5);
        default: ;
      endcase
      step();
    end
    drain();
  endtask

  task automatic run_prbs();
    clear_setup();
    set_sequence(1, 1'b0);
    tb_seq_level_cfg[0] = make_level(prbs_sel(15), TT_S0, 3);
    tb_seq_level_cfg[1] = make_level(prbs_sel(2), TT_S0, 1);
    publish_setup();
    expect_completion(4, 0, 1, 65);
    expect_completion(4, 1, 9, 73);
    for (int k = 0; k < 30; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        2: stim_ctrl.arm = 1'b1;
        3: begin
          prbs_hit(15, 4);
          prbs_hit(15, 9);
          prbs_hit(14, 20);
          prbs_hit(2, 21);
          lane_hit(15, 25);
        end
        4: begin
          prbs_hit(15, 1);
          prbs_hit(2, 8);
          prbs_hit(2, 9);
        end
        default: ;
      endcase
      step();
    end

    // with lane matchers, one offset counted once
    tb_seq_level_cfg[0] = make_level(prbs_sel(3), TT_S0_AND_S1, 2);
    tb_seq_level_cfg[0].selector[1] = lane_sel(5);
    tb_seq_level_cfg[1] = make_level(prbs_sel(3), TT_S0_OR_S1, 3);
    tb_seq_level_cfg[1].selector[1] = lane_sel(6);
    publish_setup();
    expect_completion(cycle + 3, 0, 0, 64);
    expect_completion(cycle + 3, 1, 30, 94);
    for (int k = 0; k < 30; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        1: stim_ctrl.rearm = 1'b1;
        2: begin
          prbs_hit(3, 2);
          prbs_hit(3, 7);
          lane_hit(5, 7);
          lane_hit(5, 12);
        end
        3: begin
          prbs_hit(3, 0);
          lane_hit(5, 0);
          prbs_hit(3, 5);
          prbs_hit(3, 8);
          lane_hit(6, 8);
          prbs_hit(3, 20);
          lane_hit(6, 30);
        end
        default: ;
      endcase
      step();
    end

    // a cross-trigger input qualifies the error offsets, and alone counts at offset 31
    tb_seq_level_cfg[0] = make_level(xtrig_sel(1), TT_S0_AND_S1, 2);
    tb_seq_level_cfg[0].selector[1] = prbs_sel(7);
    tb_seq_level_cfg[1] = make_level(xtrig_sel(0), TT_S0_OR_S1, 2);
    tb_seq_level_cfg[1].selector[1] = prbs_sel(0);
    publish_setup();
    expect_completion(cycle + 3, 0, 17, 81);
    expect_completion(cycle + 4, 1, 0, 96);
    for (int k = 0; k < 30; k++) begin
      clear_stimulus();
      case (k)
        0: stim_ctrl.commit = 1'b1;
        1: stim_ctrl.rearm = 1'b1;
        2: begin
          prbs_hit(7, 3);
          prbs_hit(7, 17);
        end
        3: begin
          stim_events.xtrig[1] = 1'b1;
          prbs_hit(7, 3);
          prbs_hit(7, 17);
          stim_events.xtrig[0] = 1'b1;
          prbs_hit(0, 20);
        end
        4: prbs_hit(0, 0);
        default: ;
      endcase
      step();
    end
  endtask

  // random numbers that do not depend on the simulator
  longint unsigned random_state;

  function automatic int unsigned random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[63:32];
  endfunction

  function automatic int unsigned random_range(int unsigned bound_a, int unsigned bound_b = 0);
    longint unsigned low = (bound_a < bound_b) ? bound_a : bound_b;
    longint unsigned high = (bound_a < bound_b) ? bound_b : bound_a;
    return int'(low + random_word() % (high - low + 1));
  endfunction

  // random setup and traffic
  function automatic pho_selector_cfg_t random_selector();
    int unsigned pick = random_range(99);
    if (pick < 55) return lane_sel(random_range(7) + ((random_range(9) == 0) ? random_range(55) : 0));
    if (pick < 70) return group_sel(random_range(NUM_GROUP_MATCHERS - 1));
    if (pick < 80) return dict_sel(random_range(7), (random_range(1) == 0) ? 11'h7 : random_range(2047));
    if (pick < 90) return xtrig_sel(random_range(NUM_XTRIG - 1));
    return prbs_sel(random_range(MAX_LANES - 1));
  endfunction

  function automatic logic [15:0] random_table();
    logic [3:0] used;
    logic [15:0] table_bits;
    case (random_range(7))
      0: return TT_S0;
      1: return TT_S0_OR_S1;
      2: return TT_S0_AND_S1;
      3: return TT_S0_OR_S1_OR_S2;
      4: return 16'hffff;
      5, 6: begin
        used = 4'(random_range(1, 15));
        table_bits = 16'(random_word());
        for (int row = 0; row < 16; row++) begin
          if ((4'(row) & ~used) != 0) table_bits[row] = 1'b0;
        end
        return table_bits;
      end
      default: return 16'(random_word());
    endcase
  endfunction

  // a fast setup has short levels that can advance several times in one word
  function automatic void random_setup(bit fast);
    int unsigned final_level = (random_range(3) == 0) ? random_range(NUM_LEVELS - 1) : random_range(1, 4);
    set_sequence(final_level, random_range(1));
    for (int l = 0; l < NUM_LEVELS; l++) begin
      pho_level_cfg_t cfg = '0;
      for (int s = 0; s < NUM_SELECTORS; s++) cfg.selector[s] = random_selector();
      cfg.truth_table = random_table();
      case (random_range(9))
        0, 1, 2, 3: cfg.count = random_range(1);
        4, 5, 6: cfg.count = random_range(2, 5);
        7, 8: cfg.count = random_range(6, 31);
        default: cfg.count = random_range(32, 70);
      endcase
      case (random_range(9))
        0, 1, 2, 3: cfg.min_distance = random_range(8);
        4, 5, 6: cfg.min_distance = random_range(9, 40);
        7, 8: cfg.min_distance = random_range(41, 300);
        default: cfg.min_distance = random_word();
      endcase
      case (random_range(9))
        0, 1, 2, 3, 4: cfg.max_distance = 0;
        5, 6: cfg.max_distance = random_range(1, 40);
        7, 8: cfg.max_distance = cfg.min_distance + random_range(200);
        default: cfg.max_distance = random_word();
      endcase
      case (random_range(9))
        0, 1, 2, 3, 4, 5: cfg.timeout = 0;
        6, 7: cfg.timeout = random_range(1, 4);
        8: cfg.timeout = random_range(5, 60);
        default: cfg.timeout = random_word();
      endcase
      cfg.restart_level = LEVEL_IDX_W'(random_range(final_level));
      cfg.distance_group = GROUP_IDX_W'(random_range(NUM_GROUPS - 1));
      if (fast) begin
        for (int s = 0; s < NUM_SELECTORS; s++) begin
          if (cfg.selector[s].kind inside {SEL_GROUP_MATCH, SEL_DICT}) begin
            cfg.selector[s] = lane_sel(random_range(7));
          end
        end
        cfg.count = random_range(1);
        cfg.min_distance = (random_range(3) == 0) ? random_range(9, 12) : random_range(8);
        if (cfg.max_distance != 0) cfg.max_distance = cfg.min_distance + random_range(8, 60);
        if (random_range(1) == 0) cfg.timeout = 0;
        if (random_range(2) == 0) cfg.truth_table = TT_S0;
      end
      tb_seq_level_cfg[l] = cfg;
    end
    for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
      tb_seq_match_cfg[m].pattern = {random_word(), random_word()};
      tb_seq_match_cfg[m].mask = {random_word(), random_word()};
      tb_seq_match_cfg[m].length = fast ? PATTERN_LEN_W'(random_range(12)) : PATTERN_LEN_W'(random_word());
      tb_seq_match_cfg[m].not_equal = 1'(random_word());
      tb_seq_match_cfg[m].chain = (random_range(fast ? 7 : 2) == 0);
    end
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
      tb_seq_group_cfg[m].match.length = PATTERN_LEN_W'(random_word());
      tb_seq_group_cfg[m].match.chain = 1'(random_word());
      tb_seq_group_cfg[m].group = GROUP_IDX_W'(random_word());
    end
  endfunction

  // density 0 is silent, 5 is every offset
  function automatic logic [WORD_W-1:0] random_hits(int unsigned density);
    logic [WORD_W-1:0] hits;
    case (density)
      0: return '0;
      1: begin
        hits = '0;
        if (random_range(7) == 0) hits[random_range(WORD_W - 1)] = 1'b1;
        return hits;
      end
      2: return random_word() & random_word() & random_word();
      3: return random_word() & random_word();
      4: return random_word();
      default: return '1;
    endcase
  endfunction

  task automatic run_random(int unsigned cycles, bit with_resets);
    int unsigned lane_density[NUM_LANE_MATCHERS];
    int unsigned group_density[NUM_GROUP_MATCHERS];
    int unsigned dict_density;
    int unsigned xtrig_density;
    int unsigned prbs_density[MAX_LANES];
    int unsigned word_rate[NUM_GROUPS];
    longint unsigned next_ui[NUM_GROUPS];
    bit              gap_last[NUM_GROUPS];
    bit              partial[NUM_GROUPS];
    int unsigned     frontier_phase[NUM_GROUPS];
    int unsigned epoch_end;
    int unsigned commit_due;
    longint last_command;
    bit fast;

    clear_setup();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      next_ui[g]  = random_range(100000);
      gap_last[g] = 1'b0;
      partial[g]  = 1'b0;
      frontier_phase[g] = 0;
    end
    epoch_end = 0;
    commit_due = 0;
    last_command = 0;
    for (int k = 0; k < cycles; k++) begin
      bit restart = 1'b0;

      // reset, then a new setup committed and armed in the first cycle
      if (with_resets && k % 2000 == 1999) begin
        reset_traffic(random_range(1, 6));
        epoch_end = k;
        restart = 1'b1;
      end

      clear_stimulus();

      // new traffic profile and setup
      if (k >= epoch_end) begin
        epoch_end = k + random_range(40, 400);
        for (int m = 0; m < NUM_LANE_MATCHERS; m++) lane_density[m] = random_range(5);
        for (int m = 0; m < NUM_GROUP_MATCHERS; m++) group_density[m] = random_range(5);
        for (int lane = 0; lane < MAX_LANES; lane++) prbs_density[lane] = random_range(4);
        dict_density = random_range(4);
        xtrig_density = random_range(4);
        for (int g = 0; g < NUM_GROUPS; g++) begin
          word_rate[g] = (random_range(1) == 0) ? 100 : random_range(40, 99);
          partial[g]   = random_range(1) == 0;
        end
        fast = random_range(2) == 0;
        if (fast) begin
          for (int m = 0; m < NUM_LANE_MATCHERS; m++) lane_density[m] = random_range(2, 5);
        end
        if (random_range(9) == 0) begin
          for (int m = 0; m < NUM_LANE_MATCHERS; m++) lane_density[m] = 5;
        end
        if (shadow_writable()) begin
          random_setup(fast);
          write_shadow();
          commit_due = (random_range(4) == 0) ? 0 : k + random_range(1, 20);
        end
      end

      // commands at least two cycles apart
      if (restart) begin
        stim_ctrl.commit = 1'b1;
        stim_ctrl.arm = 1'b1;
        commit_due = 0;
        last_command = cycle;
      end else if (cycle - last_command >= 2) begin
        if (commit_due != 0 && k >= commit_due && shadow_writable()) begin
          stim_ctrl.commit = 1'b1;
          commit_due = 0;
          if (random_range(3) == 0) stim_ctrl.arm = 1'b1;
        end else if (!armed && random_range(19) == 0) begin
          stim_ctrl.arm = 1'b1;
        end else if (armed && random_range(299) == 0) begin
          stim_ctrl.disarm = 1'b1;
        end else if (random_range(fast ? 19 : 99) == 0) begin
          stim_ctrl.rearm = 1'b1;
        end else if (armed && random_range(499) == 0) begin
          stim_ctrl.arm = 1'b1;
        end else if (shadow_writable() && random_range(499) == 0) begin
          stim_ctrl.commit = 1'b1;
        end
        if (stim_ctrl != '0) last_command = cycle;
      end

      // events
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) stim_events.lane_hit[m] = random_hits(lane_density[m]);
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) stim_events.group_hit[m] = random_hits(group_density[m]);
      for (int lane = 0; lane < MAX_LANES; lane++) stim_events.prbs_error[lane] = random_hits(prbs_density[lane]);
      for (int p = 0; p < NUM_DICT_PORTS; p++) begin
        if (random_range(4) < dict_density) dict_hit(p, random_range(WORD_W - 1), random_range(15));
      end
      for (int x = 0; x < NUM_XTRIG; x++) stim_events.xtrig[x] = (random_range(4) < xtrig_density);

      // positions with gaps, and an occasional step while a group is not locked
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bit word = random_range(99) < word_rate[g];
        if (!word && random_range(199) == 0) next_ui[g] += random_range(400);
        if (!word && random_range(999) == 0) next_ui[g] -= random_range(320);

        // the first word after a gap can leave the estimate of the gap, as at a lock
        if (word && gap_last[g] && random_range(3) == 0) begin
          if (random_range(1) == 0) next_ui[g] -= random_range(1, 40);
          else next_ui[g] += random_range(1, 40);
        end
        gap_last[g] = !word;
        stim_events.position[g].base_ui = TIMESTAMP_W'(next_ui[g]);
        if (!partial[g]) begin
          set_word(g, word);
          if (word) next_ui[g] += WORD_W;
        end else begin
          // a frontier inside the aligned words: up to 32 new bits, and a word delivered when the
          // frontier passes a word boundary
          int unsigned fresh = !word ? 0 : (random_range(1) == 0) ? WORD_W : random_range(1, WORD_W - 1);
          stim_events.position[g].start = WINDOW_START_W'(WORD_W - fresh);
          stim_events.position[g].word_delivered = frontier_phase[g] + fresh >= WORD_W;
          frontier_phase[g] = (frontier_phase[g] + fresh) % WORD_W;
          stim_events.position[g].phase = OFFSET_W'(frontier_phase[g]);
          next_ui[g] += fresh;
          if (fresh != 0 && fresh != WORD_W) partial_windows++;
        end
      end
      step();
    end
  endtask

  // test selection
  initial begin
    int unsigned cycles;
    int unsigned seed;

    model = new();
    errors = 0;
    checks = 0;
    completions = 0;
    busy_words = 0;
    full_words = 0;
    hand_checks = 0;
    triggers = 0;
    status_checks = 0;
    resets = 0;
    quiet_cycles = 0;
    partial_windows = 0;
    held_completions = 0;
    beyond_completions = 0;
    last_status = '0;
    foreach (anchor[g]) anchor[g] = '0;
    foreach (level_completions[l]) level_completions[l] = 0;
    cycle = 0;
    last_commit = -longint'(COMMIT_GUARD);
    armed = 1'b0;
    clear_setup();
    tb_seq_ctrl_s0 = '0;
    tb_seq_events_s8 = '0;
    for (int i = 0; i < EVENT_DELAY; i++) event_queue.push_back('0);
    for (int i = 0; i < REPORT_DELAY; i++) begin
      report_queue.push_back('0);
      trigger_queue.push_back(1'b0);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "seq_random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'hbf58_476d_1ce4_e5b9);
    if (random_state == 0) random_state = 1;
    repeat (4) void'(random_word());

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "seq_random": run_random(cycles, 1'b0);
      "seq_reset": run_random(cycles, 1'b1);
      "seq_four_advances": run_four_advances();
      "seq_counts": run_counts();
      "seq_expiry": run_expiry();
      "seq_modes": run_modes();
      "seq_xtrig": run_xtrig();
      "seq_group_bytes": run_group_bytes();
      "seq_restart_min": run_restart_min();
      "seq_overlap": run_overlap();
      "seq_gap_positions": run_gap_positions();
      "seq_restart_above_final": run_restart_above_final();
      "seq_wide_counts": run_wide_counts();
      "seq_position_steps": run_position_steps();
      "seq_span_128": run_span_128();
      "seq_chain_spans": run_chain_spans();
      "seq_chain_advances": run_chain_advances();
      "seq_prbs": run_prbs();
      "seq_frontier": run_frontier();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();

    if (hand_queue.size() != 0) begin
      fail($sformatf("model: %0d hand-worked completions never happened, first at cycle %0d level %0d",
                     hand_queue.size(), hand_queue[0].cycle, hand_queue[0].level));
    end
    $display("%s: %0d cycles, %0d resets, %0d report checks, %0d status checks", test_name, cycle, resets,
             checks, status_checks);
    $display("  %0d completions, %0d words with several, %0d with four, %0d hand results, %0d triggers",
             completions, busy_words, full_words, hand_checks, triggers);
    for (int l = 0; l < NUM_LEVELS; l++) $display("  level %0d completions %0d", l, level_completions[l]);
    $display("  %0d partial windows, %0d completions below the start, %0d beyond the delivered word",
             partial_windows, held_completions, beyond_completions);
    if ((test_name == "seq_random" || test_name == "seq_reset") && completions < 100) begin
      fail("too few completions for a random test");
    end
    if ((test_name == "seq_random" || test_name == "seq_reset") &&
        (partial_windows == 0 || held_completions == 0 || beyond_completions == 0)) begin
      fail("a random test without partial windows, completions below a start or beyond a word");
    end
    if (test_name == "seq_reset" && resets == 0) fail("no reset happened");
    if (errors == 0 && checks != 0 && completions != 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
