  // arm with the frontier inside a word, and completions below the start of the distance group

  localparam int unsigned FRONTIER_MAX_DISTANCE = 20;
  localparam int unsigned FRONTIER_ROUND_CYCLES = 60;
  localparam int unsigned FRONTIER_XTRIG = 0;
  localparam int unsigned FRONTIER_EVENT_LANE = 3;

  longint arm_anchor;

  function automatic int frontier_larger(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // timestamp of tx UI ui on group 0, from the first lane's record and the anchor
  function automatic longint frontier_stamp(input longint ui, output int unsigned offset);
    int w = latency_word(0, ui, offset);
    return (w < 0) ? -1 : 32 * longint'(w) + longint'(offset) - arm_anchor;
  endfunction

  // the one pulse of output 0 between edges from and to, or none when want_pulse is 0
  function automatic void frontier_pulse_check(input string label, input longint from, input longint to,
                                               input bit want_pulse, input longint due,
                                               input int unsigned offset, input longint stamp);
    pho_ref_top::trigger_t pulses[$];
    string text = "";
    pulses = seen.find(pulse) with (pulse.out == 0 && pulse.out_edge >= from && pulse.out_edge <= to);
    foreach (pulses[i]) begin
      text = {text, $sformatf(" (edge %0d offset %0d timestamp %0d group %0d)", pulses[i].out_edge,
                              pulses[i].offset, pulses[i].timestamp, pulses[i].group)};
    end
    checks++;
    if (!want_pulse) begin
      if (pulses.size() != 0) fail($sformatf("%s: %0d pulses where none is due:%s", label, pulses.size(), text));
      return;
    end
    if (pulses.size() != 1 || pulses[0].out_edge != due || pulses[0].offset != offset ||
        pulses[0].timestamp != TIMESTAMP_W'(stamp) || pulses[0].group != 0) begin
      fail($sformatf("%s: expected one pulse at edge %0d with offset %0d timestamp %0d group 0, seen %0d:%s", label,
                     due, offset, stamp, pulses.size(), text));
    end
    $display("%s: pulse at edge %0d, offset %0d, timestamp %0d", label, due, offset, stamp);
  endfunction

  // hit counter of lane matcher m, read once the placed hits have all been counted
  task automatic frontier_hit_count(input int unsigned m, input longint unsigned want);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(match_hit_count_addr(m), data, setup_edge, done_edge);
    checks++;
    if (data != want) fail($sformatf("hit counter of lane matcher %0d reads %0d, %0d hits were placed", m, data, want));
  endtask

  // hits at the first `count` timestamps of the coming arm, in ascending order and alternately on
  // lanes 0 and 1, with lane `hold_lane` held at Ta. the frontier at Ta-1 lies `offset_in` bits into
  // the word of UI 0, and Ta brings `new_bits` bits, after which every cycle brings 32.
  task automatic frontier_arm_round(input string label, input logic [31:0] arm_command, input int hold_lane,
                                    input int offset_in, input int new_bits, input int stamps[4],
                                    input int unsigned count, input int want_stamp);
    longint planned;
    longint base;
    longint arm_edge;
    longint anchor_ui;
    longint front;
    longint arm_bits;
    longint due = -1;
    longint stamp = -1;
    int unsigned offset = 0;
    int lowest = stamps[0];
    bit word_at_arm;

    // a request placed after edge P completes at P+5, and both lanes send a word every cycle until Ta
    @(negedge clk);
    planned = edge_count + 5;
    front = 0;
    for (int l = 0; l < 2; l++) begin
      longint lane_front = phy.lanes[l].word_tx_first[$] + 32 * (planned - phy.lanes[l].word_cycle[$]);
      if (l == 0 || lane_front < front) front = lane_front;
    end
    base = front - longint'(offset_in);
    checks++;
    if (phy.tx_front(0, 2) > base + lowest - 31) begin
      fail($sformatf("test: %s: hits placed from UI %0d after the lanes sent UI %0d", label, base + lowest - 31,
                     phy.tx_front(0, 2)));
    end
    for (int k = 0; k < int'(count); k++) phy.force_range(k % 2, 1, base + stamps[k] - 31, LATENCY_PATTERN, 32);

    fork
      write_timed(pho_ref_top::REG_CONTROL, arm_command, arm_edge);
      begin
        if (hold_lane >= 0) begin
          repeat (3) @(negedge clk);
          phy.hold[hold_lane] = 1'b1;
          @(negedge clk);
          phy.hold[hold_lane] = 1'b0;
        end
      end
    join
    wait_cycles(FRONTIER_ROUND_CYCLES);

    // stimulus as planned
    arm_anchor = latency_record_anchor(0, 2, 0, arm_edge, word_at_arm);
    anchor_ui = (arm_anchor < 0) ? -1 : phy.lanes[0].rx_tx_index(arm_anchor);
    front = latency_stream_start(0, 2, 0, arm_edge - 1);
    arm_bits = latency_stream_start(0, 2, 0, arm_edge) - front;
    checks++;
    if (arm_edge != planned || anchor_ui != base || front != base + offset_in || arm_bits != new_bits ||
        word_at_arm != (offset_in + new_bits >= 32)) begin
      fail($sformatf("test: %s: arm at %0d (planned %0d), UI 0 at tx UI %0d (planned %0d), frontier at %0d, %0d %s",
                     label, arm_edge, planned, anchor_ui, base, front, arm_bits, "new bits at the arm"));
      return;
    end
    for (int k = 0; k < int'(count); k++) begin
      longint sampled = latency_sampled(0, 2, base + stamps[k]);
      longint wanted = (stamps[k] < offset_in) ? arm_edge - 1 :
                       (stamps[k] < offset_in + new_bits) ? arm_edge :
                       arm_edge + 1 + (stamps[k] - offset_in - new_bits) / 32;
      checks++;
      if (sampled != wanted) begin
        fail($sformatf("test: %s: hit at UI %0d completes at edge %0d, planned for %0d (%s)", label, stamps[k],
                       sampled, wanted, latency_lane_edges(0, 2, base + stamps[k])));
      end
    end

    if (want_stamp >= 0) begin
      due   = latency_sampled(0, 2, base + want_stamp) + LATENCY;
      stamp = frontier_stamp(base + want_stamp, offset);
      checks++;
      if (stamp != want_stamp) fail($sformatf("test: %s: hit at tx UI %0d has timestamp %0d", label, base + want_stamp,
                                              stamp));
    end
    frontier_pulse_check(label, arm_edge, edge_count, want_stamp >= 0, due, offset, stamp);
  endtask

  // level 0 counts 2 hits of lane matchers 0 and 4 within a maximum distance of 20, single-shot
  task automatic test_frontier_arm();
    logic [31:0] select[4];
    latency_matcher_t entry;
    latency_pair_setup(LATENCY_PATTERN, 32, 1'b0);
    latency_matcher(MATCHERS_PER_LANE, LATENCY_PATTERN, 64'hFFFF_FFFF, 32, entry);
    select = '{select_lane(0), select_lane(MATCHERS_PER_LANE), select_lane(NEVER), select_lane(NEVER)};
    set_level(0, select, 16'hFFFE, 2, 0, FRONTIER_MAX_DISTANCE, 0, 0, 0);
    set_seq(0, 1'b0);
    command(CMD_COMMIT);

    // lane 1 falls a word behind at the arm, so Ta brings UI 0 to 7 and the count spans two cycles
    frontier_arm_round("arm, hits at 5 and 20", CMD_ARM, 1, 0, 8, '{5, 20, 0, 0}, 2, 20);
    latency_check_lock(0, 0);

    // from here the frontier lies 8 bits into every word, so E = 8 and d = 14 at the second hit
    frontier_arm_round("rearm, hits at 13 and 22", CMD_REARM, -1, 8, 32, '{13, 22, 0, 0}, 2, 22);

    // d = 20 meets the maximum
    frontier_arm_round("rearm, hits at 13 and 28", CMD_REARM, -1, 8, 32, '{13, 28, 0, 0}, 2, 28);

    // d = 21 at UI 29 passes the maximum, and the level restarts in every later cycle until the
    // pair at 106 and 120 falls in one
    frontier_arm_round("rearm, hits at 13 and 29", CMD_REARM, -1, 8, 32, '{13, 29, 106, 120}, 4, 120);

    // UI 7 is delivered before the arm and does not count
    frontier_arm_round("rearm, hits at 7 and 22", CMD_REARM, -1, 8, 32, '{7, 22, 106, 120}, 4, 120);

    // hits at 8 and 28 complete only for E = 8 exactly
    frontier_arm_round("rearm, hits at 8 and 28", CMD_REARM, -1, 8, 32, '{8, 28, 0, 0}, 2, 28);

    // arm in a cycle of 24 new bits, after which lane 1 is held again to keep the frontier 8 bits in
    frontier_arm_round("rearm with 24 new bits, hits at 8 and 28", CMD_REARM, 0, 8, 24, '{8, 28, 0, 0}, 2, 28);
    @(negedge clk);
    phy.hold[1] = 1'b1;
    @(negedge clk);
    phy.hold[1] = 1'b0;
    wait_cycles(30);

    // arm in a gap of the group
    frontier_arm_round("rearm in a gap, hits at 8 and 28", CMD_REARM, 1, 8, 0, '{8, 28, 0, 0}, 2, 28);
    frontier_arm_round("rearm after the gap, hits at 13 and 22", CMD_REARM, -1, 8, 32, '{13, 22, 0, 0}, 2, 22);
    frontier_hit_count(0, 11);
    frontier_hit_count(MATCHERS_PER_LANE, 11);
    final_checks(9);
  endtask

  // the lanes of group 0 set in `holds` miss their word at edge T, in which level 0 completes on
  // lane 3's pattern at window position `position` of group 1, or on cross-trigger input 0 for -1
  task automatic frontier_below_round(input string label, input bit [2:0] holds, input int position,
                                      input int want_start, input int unsigned want_phase);
    longint event_edge;
    longint end_ui = -1;
    longint front_before;
    longint front_now;
    longint named_ui;
    longint stamp;
    longint due;
    int unsigned offset;
    int unsigned phase;
    int unsigned event_offset;
    int start;
    int i = (position >= 0) ? position : 31;

    // holds and the input set after edge P act at edge P+2
    @(negedge clk);
    event_edge = edge_count + 4;
    if (position >= 0) begin
      end_ui = phy.lanes[FRONTIER_EVENT_LANE].word_tx_first[$] +
               32 * (event_edge - phy.lanes[FRONTIER_EVENT_LANE].word_cycle[$]) + longint'(position);
      phy.force_range(FRONTIER_EVENT_LANE, 1, end_ui - 31, LATENCY_PATTERN, 32);
    end
    repeat (2) @(negedge clk);
    for (int l = 0; l < 3; l++) phy.hold[l] = holds[l];
    if (position < 0) xtrig_density[FRONTIER_XTRIG] = 100;
    @(negedge clk);
    for (int l = 0; l < 3; l++) phy.hold[l] = 1'b0;
    xtrig_density[FRONTIER_XTRIG] = 0;
    wait_cycles(40);

    // stimulus as planned
    front_before = latency_stream_start(0, 3, 0, event_edge - 1);
    front_now    = latency_stream_start(0, 3, 0, event_edge);
    start        = 32 - int'(front_now - front_before);
    void'(latency_word(0, front_now, phase));
    checks++;
    if (front_before < 0 || start != want_start || phase != want_phase) begin
      fail($sformatf("test: %s: group 0 has start %0d and phase %0d at edge %0d, planned %0d and %0d", label, start,
                     phase, event_edge, want_start, want_phase));
      return;
    end
    if (position >= 0) begin
      longint sampled = latency_sampled(FRONTIER_EVENT_LANE, 1, end_ui);
      void'(latency_word(FRONTIER_EVENT_LANE, end_ui, event_offset));
      checks++;
      if (sampled != event_edge || event_offset != position) begin
        fail($sformatf("test: %s: the pattern of lane %0d ends at offset %0d sampled at %0d, planned %0d at %0d", label,
                       FRONTIER_EVENT_LANE, event_offset, sampled, position, event_edge));
        return;
      end
    end

    named_ui = front_now - 32 + longint'(frontier_larger(i, start));
    stamp    = frontier_stamp(named_ui, offset);
    due      = event_edge + LATENCY;
    frontier_pulse_check(label, event_edge + LATENCY - 8, event_edge + LATENCY + 8, 1'b1, due, offset, stamp);
  endtask

  // group 0 on lanes 0 to 2 with lane 1 4 UI and lane 2 28 UI ahead of lane 0, group 1 on lane 3
  task automatic test_frontier_below_start();
    int unsigned skews[] = '{28, 24, 0};
    int unsigned single[] = '{0};
    logic [31:0] select[4];
    latency_matcher_t entry;
    longint arm_edge;
    longint front;
    bit word_at_arm;
    phy_group(0, 3, skews, 100, 0, 1600, 24);
    phy_group(FRONTIER_EVENT_LANE, 1, single, 100, 0, 1700, 24);
    for (int l = 0; l <= FRONTIER_EVENT_LANE; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int l = 0; l <= FRONTIER_EVENT_LANE; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 3, 64, 0, 1'b0);
    set_group(1, FRONTIER_EVENT_LANE, 1, 64, 0, 1'b0);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    latency_matcher(MATCHERS_PER_LANE * FRONTIER_EVENT_LANE, LATENCY_PATTERN, 64'hFFFF_FFFF, 32, entry);
    select = '{select_lane(MATCHERS_PER_LANE * FRONTIER_EVENT_LANE), select_xtrig(FRONTIER_XTRIG),
               select_lane(NEVER), select_lane(NEVER)};
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_xtrig(FRONTIER_XTRIG, 1'b1, 1'b0, 1'b0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);
    wait_cycles(24);
    write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, arm_edge);
    wait_cycles(20);
    latency_check_lock(0, 0);

    arm_anchor = latency_record_anchor(0, 3, 0, arm_edge, word_at_arm);
    front = latency_stream_start(0, 3, 0, arm_edge - 1);
    checks++;
    if (arm_anchor < 0 || !word_at_arm || phy.lanes[0].rx_tx_index(arm_anchor) != front) begin
      fail($sformatf("test: arm at %0d with anchor %0d, word at the arm %0b, frontier at tx UI %0d", arm_edge,
                     arm_anchor, word_at_arm, front));
    end

    frontier_below_round("lane 2 late, event at 2", 3'b100, 2, 4, 28);
    frontier_below_round("steady, event at 10", 3'b000, 10, 0, 28);
    frontier_below_round("lane 1 late, event at 10", 3'b010, 10, 24, 4);
    frontier_below_round("gap, cross-trigger", 3'b111, -1, 32, 4);
    frontier_below_round("gap, event at 27", 3'b111, 27, 32, 4);
    frontier_below_round("steady, cross-trigger", 3'b000, -1, 0, 4);
    frontier_below_round("lane 2 later, event at 20", 3'b100, 20, 8, 28);
    frontier_hit_count(MATCHERS_PER_LANE * FRONTIER_EVENT_LANE, 5);
    final_checks(7);
  endtask

  task automatic run_frontier_arm_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "frontier_arm": test_frontier_arm();
      "frontier_below_start": test_frontier_below_start();
      default: found = 1'b0;
    endcase
  endtask
