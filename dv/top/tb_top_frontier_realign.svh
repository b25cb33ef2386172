  // a group cut by a realign, a disable or a loss while its frontier lies 8 bits into a word

  localparam int unsigned PARTIAL_ROUNDS = 16;
  localparam int unsigned PARTIAL_FIRES = 8;
  localparam int unsigned PARTIAL_PHASE = 8;
  localparam int unsigned PARTIAL_DOWN_LIMIT = 6;
  localparam int unsigned PARTIAL_LEAD = 12;
  localparam int unsigned PARTIAL_ENABLE_DELAY = 6;
  localparam int unsigned PARTIAL_SEGMENTS = 8;
  localparam int unsigned PARTIAL_DEPTH = 8;

  typedef enum int {
    PARTIAL_REALIGN,
    PARTIAL_DISABLE,
    PARTIAL_LOSS
  } partial_cut_e;

  typedef struct {
    int unsigned offset;
    bit          fires;
    longint      end_ui;
    longint      word_first;
    int          word;
    longint      last_edge;
    longint      cut_edge;
    longint      search_edge;
    longint      stamp;
  } partial_round_t;

  // lane l's copy of the aligned word whose bit 0 is tx UI first, or unknown bits
  function automatic logic [31:0] partial_lane_word(input int unsigned l, input longint first);
    logic [31:0] data = 'x;
    for (int k = 0; k < 32; k++) begin
      bit known;
      bit value = latency_bit(l, first + longint'(k), known);
      if (known) data[k] = value;
    end
    return data;
  endfunction

  function automatic bit partial_marker_clear(input longint first, input longint last);
    int unsigned k;
    for (longint ui = first - 8; ui <= last + 8; ui++) begin
      if (phy.lanes[0].is_marker_ui(ui, k)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // record word of lane 0 sampled at edge t, or -1
  function automatic int partial_lane0_word_at(input longint t);
    int w = int'(phy_words_by(0, t)) - 1;
    return (w >= 0 && phy.lanes[0].word_cycle[w] == t) ? w : -1;
  endfunction

  // group 0 on lanes 0 and 1 with lane 1 8 UI ahead, and group 1 on lanes 2 and 3 where the build
  // has 16 lanes, so that every cycle carries a capture entry there
  task automatic partial_setup(input bit second, output longint arm_edge, output longint anchor);
    int unsigned skews[] = '{8, 0};
    int unsigned second_skews[] = '{0, 12};
    bit word_at_arm;
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    if (second) phy_group(2, 2, second_skews, 100, 0, 1650, 24);
    for (int l = 0; l < 2; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int l = 0; l < 2; l++) set_lane(l, 1'b0, 1'b0, PARTIAL_DOWN_LIMIT);
    set_group(0, 0, 2, 64, 0, 1'b1);
    enable_group(0, 1'b1);
    if (second) begin
      for (int l = 2; l < 4; l++) set_lane(l, 1'b0, 1'b0, 0);
      set_group(1, 2, 2, 64, 0, 1'b1);
      enable_group(1, 1'b1);
    end
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    latency_matcher(0, LATENCY_PATTERN, 64'hFFFF_FFFF, 32, latency_directed);
    latency_selected.delete();
    latency_selected.push_back(latency_directed);
    latency_level(0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    if (second) wait_locked(1, 800);
    if (CAPTURE_EN) begin
      axi_port_checks = 1'b1;
      memory_timing(90, 90, 20);
      segment_settings(1'b1, PARTIAL_SEGMENTS, PARTIAL_DEPTH, CAPTURE_BASE);
      axi_mem.clear();
      axi_errors_passed = 0;
    end
    command(CMD_CLEAR_HITS | CMD_CLEAR_SUPPRESSED);
    write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, arm_edge);
    wait_cycles(20);
    latency_check_lock(0, 0);

    // the frontier lies on word boundaries at the arm, so UI 0 is bit 0 of a lane 0 word
    anchor = latency_record_anchor(0, 2, 0, arm_edge, word_at_arm);
    checks++;
    if (anchor < 0 || anchor % 32 != 0) fail($sformatf("test: anchor %0d from the records at arm edge %0d", anchor, arm_edge));
  endtask

  // One round: lane 1 falls one word behind, the pattern ends at `offset` of word N, and the cut
  // lands while only bits 0 to 7 of word N are delivered. The lanes are put back in step before
  // the next lock, so that lane 0 stays the reference lane.
  task automatic partial_round(input partial_cut_e cut, input int unsigned offset, input longint anchor,
                               output partial_round_t round);
    longint done_edge;
    round.offset      = offset;
    round.fires       = offset < PARTIAL_PHASE;
    round.word        = -1;
    round.search_edge = -1;

    @(negedge clk);
    phy.hold[1] = 1'b1;
    @(negedge clk);
    phy.hold[1] = 1'b0;
    wait_cycles(12);

    // word N is sampled whole on lane 0, and up to bit 7 on lane 1, at edge last_edge
    forever begin
      longint lane1_first;
      longint lane0_first;
      @(negedge clk);
      round.last_edge = edge_count + PARTIAL_LEAD;
      lane1_first = phy.lanes[1].word_tx_first[$] + 32 * (round.last_edge - phy.lanes[1].word_cycle[$]);
      lane0_first = phy.lanes[0].word_tx_first[$] + 32 * (round.last_edge - phy.lanes[0].word_cycle[$]);
      round.word_first = lane1_first + 32 - PARTIAL_PHASE;
      round.end_ui     = round.word_first + offset;
      checks++;
      if (lane0_first != round.word_first) begin
        fail($sformatf("test: lane 0 word of edge %0d begins at UI %0d, lane 1 puts the frontier at UI %0d",
                       round.last_edge, lane0_first, round.word_first + PARTIAL_PHASE));
        return;
      end
      if (partial_marker_clear(round.end_ui - 31, round.end_ui)) break;
    end
    checks++;
    if (phy.tx_front(0, 2) > round.end_ui - 31) begin
      fail($sformatf("test: the pattern from UI %0d is placed after the lanes sent UI %0d", round.end_ui - 31,
                     phy.tx_front(0, 2)));
    end
    phy.force_range(0, 2, round.end_ui - 31, LATENCY_PATTERN, 32);

    // a request placed after edge P completes at P+5
    case (cut)
      PARTIAL_REALIGN: begin
        round.cut_edge = round.last_edge + 1;
        while (edge_count < round.cut_edge - 5) @(negedge clk);
        write_timed(16'(pho_ref_top::REG_GROUP_BASE + 'h20), 32'h1, done_edge);
        round.search_edge = done_edge;
      end
      PARTIAL_DISABLE: begin
        round.cut_edge = round.last_edge + 1;
        while (edge_count < round.cut_edge - 5) @(negedge clk);
        group_word[0][0] = 1'b0;
        write_timed(16'(pho_ref_top::REG_GROUP_BASE), group_word[0], done_edge);
      end
      default: begin
        // lane 1 sends no word from edge last_edge+1, so it is down from cut_edge
        round.cut_edge = round.last_edge + 1 + PARTIAL_DOWN_LIMIT;
        done_edge      = round.cut_edge;
        round.search_edge = round.cut_edge + 1;
        while (edge_count < round.last_edge - 1) @(negedge clk);
        phy.lanes[1].stopped = 1'b1;
        while (edge_count < round.cut_edge - 1) @(negedge clk);
        phy.lanes[1].stopped = 1'b0;
      end
    endcase
    checks++;
    if (done_edge != round.cut_edge) begin
      fail($sformatf("test: cut at edge %0d, wanted %0d", done_edge, round.cut_edge));
    end

    // lane 1 8 UI ahead again
    @(negedge clk);
    phy.hold[0] = 1'b1;
    @(negedge clk);
    phy.hold[0] = 1'b0;
    if (cut == PARTIAL_DISABLE) begin
      wait_cycles(PARTIAL_ENABLE_DELAY);
      group_word[0][0] = 1'b1;
      write_timed(16'(pho_ref_top::REG_GROUP_BASE), group_word[0], round.search_edge);
    end
    wait_locked(0, 800);
    wait_cycles(24);
    latency_check_lock(0, 0);

    // the stimulus is the case it means to be
    begin
      int unsigned position0;
      int unsigned position1;
      int w0 = latency_word(0, round.end_ui, position0);
      int w1 = latency_word(1, round.end_ui, position1);
      longint lane1_edge = (w1 < 0) ? -1 : phy.lanes[1].word_cycle[w1];
      longint lane1_want = round.fires ? round.last_edge : ((cut == PARTIAL_LOSS) ? -1 : round.last_edge + 1);
      round.word = partial_lane0_word_at(round.last_edge);
      checks++;
      if (w0 < 0 || w0 != round.word || position0 != offset || phy.lanes[0].word_tx_first[w0] != round.word_first ||
          lane1_edge != lane1_want) begin
        fail($sformatf("test: pattern end at UI %0d lies at offset %0d of lane 0 word %0d (word of edge %0d is %0d), lane 1 samples it at %0d, wanted offset %0d and lane 1 at %0d",
                       round.end_ui, position0, w0, round.last_edge, round.word, lane1_edge, offset, lane1_want));
      end
      round.stamp = 32 * longint'(round.word) + longint'(offset) - anchor;
    end
  endtask

  // the pulses of output 0 from edge `from` on: one for a pattern in the delivered bits, 18 edges
  // after its last copy, none for one in the bits that the cut kept back
  function automatic void partial_pulse_check(input string label, input partial_round_t round, input int first_pulse);
    int unsigned pulses = 0;
    for (int i = first_pulse; i < seen.size(); i++) begin
      pho_ref_top::trigger_t pulse = seen[i];
      pulses++;
      checks++;
      if (!round.fires) begin
        fail($sformatf("%s: pattern end at offset %0d, kept back by the cut at edge %0d, gave a pulse of output %0d at edge %0d offset %0d timestamp %0d",
                       label, round.offset, round.cut_edge, pulse.out, pulse.out_edge, pulse.offset, pulse.timestamp));
      end else if (pulse.out != 0 || pulse.out_edge != round.last_edge + LATENCY || pulse.offset != round.offset ||
                   pulse.timestamp != TIMESTAMP_W'(round.stamp) || pulse.group != 0) begin
        fail($sformatf("%s: pulse of output %0d at edge %0d offset %0d timestamp %0d group %0d, expected output 0 at edge %0d offset %0d timestamp %0d group 0",
                       label, pulse.out, pulse.out_edge, pulse.offset, pulse.timestamp, pulse.group,
                       round.last_edge + LATENCY, round.offset, round.stamp));
      end
    end
    checks++;
    if (pulses != round.fires) begin
      fail($sformatf("%s: %0d pulses for the pattern ending at offset %0d of the word cut at edge %0d, %0d expected",
                     label, pulses, round.offset, round.cut_edge, round.fires));
    end
  endfunction

  // loss_event after a loss only, then cleared
  task automatic partial_events_check(input string label, input bit loss);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(16'(pho_ref_top::REG_GROUP_BASE + 'h1C), data, setup_edge, done_edge);
    checks++;
    if (data[0] !== loss) fail($sformatf("%s: group 0 loss_event reads %0b, expected %0b", label, data[0], loss));
    write_reg(16'(pho_ref_top::REG_GROUP_BASE + 'h1C), 32'hF);
  endtask

  // The drained records of each triggered round: the entry before the trigger entry holds word
  // N-1 of group 0 in the cycle of the trigger, the trigger entry is the first entry after that
  // cycle, word N is in no record, and the next word of group 0 is the first after the lock,
  // marked first. The segment row carries the trigger's offset and timestamp.
  task automatic partial_capture_check(input string label, input bit second, input partial_cut_e cut,
                                       input partial_round_t rounds[$], input longint arm_edge);
    int unsigned beats = (NUM_LANES + 3) / 4 + 1;
    logic [127:0] meta[$];
    logic [31:0] lane0[$];
    logic [31:0] lane1[$];
    int markers[$];
    int segment_start = 0;
    int fired = 0;
    segment_row_t rows[SEGMENT_ROWS];

    capture_check(label, 0);
    segment_table_check(label, rows);
    for (int r = 0; axi_mem.beat_data.exists(CAPTURE_BASE + 16 * (beats * r + beats - 1)); r++) begin
      logic [127:0] first_beat = axi_mem.beat_data[CAPTURE_BASE + 16 * (beats * r)];
      meta.push_back(axi_mem.beat_data[CAPTURE_BASE + 16 * (beats * r + beats - 1)]);
      lane0.push_back(first_beat[31:0]);
      lane1.push_back(first_beat[63:32]);
      if (meta[r][31]) markers.push_back(r);
    end
    checks++;
    if (markers.size() != PARTIAL_FIRES) begin
      fail($sformatf("%s: %0d trigger records in %0d records, %0d expected", label, markers.size(), meta.size(),
                     PARTIAL_FIRES));
      return;
    end

    foreach (rounds[i]) begin
      partial_round_t round = rounds[i];
      int marker;
      int previous;
      int next = -1;
      longint marker_cycle;
      longint next_cycle;
      int next_word = -1;
      string what;
      if (!round.fires || fired >= int'(markers.size())) continue;
      what = $sformatf("%s: segment %0d, offset %0d", label, fired, round.offset);
      marker = markers[fired];
      previous = marker - 1;
      marker_cycle = longint'(meta[marker][79:32]) + arm_edge;

      // the last whole word of group 0 is N-1, in the entry just before the trigger entry
      checks++;
      if (previous < segment_start || longint'(meta[previous][79:32]) + arm_edge != round.last_edge || !meta[previous][16] ||
          lane0[previous] !== phy.lanes[0].word_data[round.word - 1] ||
          lane1[previous] !== partial_lane_word(1, round.word_first - 32)) begin
        fail($sformatf("%s: entry before the trigger entry is of cycle %0d with group valid %0b and words %08h %08h, expected cycle %0d with word N-1 %08h %08h",
                       what, (previous < segment_start) ? -1 : longint'(meta[previous][79:32]) + arm_edge,
                       (previous < segment_start) ? 1'b0 : meta[previous][16], lane0[previous], lane1[previous],
                       round.last_edge, phy.lanes[0].word_data[round.word - 1],
                       partial_lane_word(1, round.word_first - 32)));
      end

      // the next entry of group 0 is its first word after the lock
      for (int r = marker; r < int'(meta.size()) && next < 0; r++) if (meta[r][16]) next = r;
      checks++;
      if (next < 0) begin
        fail($sformatf("%s: no entry of group 0 after the trigger entry", what));
        fired++;
        continue;
      end
      next_cycle = longint'(meta[next][79:32]) + arm_edge;
      for (int w = round.word + 1; w < int'(phy.lanes[0].words()); w++) begin
        if (latency_sampled(0, 2, phy.lanes[0].word_tx_first[w] + 31) == next_cycle) next_word = w;
      end
      checks++;
      if (!meta[next][20] || next_cycle < round.search_edge + SETTLE_CYCLES + 1 || next_word < 0 ||
          lane0[next] !== phy.lanes[0].word_data[next_word] ||
          lane1[next] !== partial_lane_word(1, phy.lanes[0].word_tx_first[next_word])) begin
        fail($sformatf("%s: next entry of group 0 is of cycle %0d with first %0b and words %08h %08h, expected the first word after the search of %0d, marked first, of a cycle with a whole word (lane 0 word %0d)",
                       what, next_cycle, meta[next][20], lane0[next], lane1[next], round.search_edge, next_word));
      end

      // the trigger entry
      checks++;
      if (second) begin
        if (marker_cycle != round.last_edge + 1 || meta[marker][16] || !meta[marker][17]) begin
          fail($sformatf("%s: trigger entry of cycle %0d with group valid %04b, expected cycle %0d with group 1 alone",
                         what, marker_cycle, meta[marker][19:16], round.last_edge + 1));
        end
      end else if (next != marker) begin
        fail($sformatf("%s: trigger entry of cycle %0d, expected the first word of group 0 after the lock, of cycle %0d",
                       what, marker_cycle, next_cycle));
      end

      // a loss suppresses group 0 in its detection cycle, where group 1 writes an entry
      if (second && cut == PARTIAL_LOSS) begin
        int found = -1;
        for (int r = previous; r < next; r++) if (longint'(meta[r][79:32]) + arm_edge == round.cut_edge) found = r;
        checks++;
        if (found < 0 || meta[found][24] !== 1'b1 || meta[previous][24] !== 1'b0) begin
          fail($sformatf("%s: group 0 lost bit %0s in the entry of the loss cycle %0d, %0b before it", what,
                         (found < 0) ? "missing" : $sformatf("%0b", meta[found][24]), round.cut_edge, meta[previous][24]));
        end
      end

      checks++;
      if (rows[fired].offset != round.offset || rows[fired].group != 0 ||
          rows[fired].timestamp != longint'(TIMESTAMP_W'(round.stamp))) begin
        fail($sformatf("%s: row has offset %0d timestamp %0d group %0d, expected %0d %0d 0", what, rows[fired].offset,
                       rows[fired].timestamp, rows[fired].group, round.offset, round.stamp));
      end
      segment_start += rows[fired].entries;
      fired++;
    end

    // word N of every round is in no record of group 0
    foreach (rounds[i]) begin
      foreach (meta[r]) begin
        checks++;
        if (meta[r][16] && lane0[r] === phy.lanes[0].word_data[rounds[i].word] &&
            lane1[r] === partial_lane_word(1, rounds[i].word_first)) begin
          fail($sformatf("%s: record %0d holds word N of the round cut at edge %0d", label, r, rounds[i].cut_edge));
        end
      end
    end
    $display("%s: %0d records, %0d trigger records checked", label, meta.size(), fired);
  endtask

  task automatic test_partial_word(input partial_cut_e cut);
    string label = cut.name();
    bit second = NUM_LANES >= 16;
    int unsigned offsets[$];
    partial_round_t rounds[$];
    longint arm_edge;
    longint anchor;
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    int unsigned fires = 0;

    for (int unsigned k = 0; k < PARTIAL_PHASE; k++) offsets.push_back(k);
    offsets.push_back(PARTIAL_PHASE);
    offsets.push_back(31);
    while (offsets.size() < PARTIAL_ROUNDS) offsets.push_back($urandom_range(30, PARTIAL_PHASE + 1));
    offsets.shuffle();

    partial_setup(second, arm_edge, anchor);
    foreach (offsets[i]) begin
      partial_round_t round;
      int first_pulse;
      string what = $sformatf("%s round %0d", label, i);

      // one trigger a segment, so a trigger waits for the segment of the last one to end
      if (offsets[i] < PARTIAL_PHASE) begin
        while (CAPTURE_EN && segment_has_trigger()) @(negedge clk);
      end
      first_pulse = seen.size();
      partial_round(cut, offsets[i], anchor, round);
      partial_pulse_check(what, round, first_pulse);
      partial_events_check(what, cut == PARTIAL_LOSS);
      if (round.fires) fires++;
      rounds.push_back(round);
    end

    // hits of the delivered patterns only, none suppressed
    wait_cycles(20);
    read_reg(match_hit_count_addr(0), data, setup_edge, done_edge);
    checks++;
    if (data != fires) fail($sformatf("%s: matcher 0 counted %0d hits, %0d patterns were delivered", label, data, fires));
    read_reg(16'(pho_ref_top::REG_GROUP_BASE + 'h24), data, setup_edge, done_edge);
    checks++;
    if (data != 0) fail($sformatf("%s: group 0 suppressed %0d hits, expected none", label, data));
    checks++;
    if (fires != PARTIAL_FIRES) fail($sformatf("test: %0d rounds in the delivered bits, %0d wanted", fires, PARTIAL_FIRES));

    if (CAPTURE_EN) begin
      partial_capture_check(label, second, cut, rounds, arm_edge);
      capture_end_checks(1, PARTIAL_FIRES);
    end else begin
      final_checks(PARTIAL_FIRES);
    end
  endtask

  task automatic run_frontier_realign_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "partial_realign": test_partial_word(PARTIAL_REALIGN);
      "partial_disable": test_partial_word(PARTIAL_DISABLE);
      "partial_loss": test_partial_word(PARTIAL_LOSS);
      default: found = 1'b0;
    endcase
  endtask
