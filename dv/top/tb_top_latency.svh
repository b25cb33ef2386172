  // trigger latency counted from the PHY's sampling edges of each event's last bit

  typedef struct {
    int unsigned matcher;
    logic [63:0] pattern;
    logic [63:0] mask;
    int unsigned length;
  } latency_matcher_t;

  localparam logic [63:0] LATENCY_PATTERN = 64'hDEAD_BEEF;
  localparam int unsigned LATENCY_REPORTS = 6;
  localparam longint LATENCY = TRIGGER_LATENCY;
  localparam longint NUM_OUTPUTS = NUM_TRIG_OUT;

  latency_matcher_t latency_selected[$];
  latency_matcher_t latency_busy[$];
  latency_matcher_t latency_directed;

  function automatic int unsigned latency_width();
    return (NUM_LANES >= 16) ? 8 : 4;
  endfunction

  task automatic latency_matcher(input int unsigned m, input logic [63:0] pattern, input logic [63:0] mask,
                                 input int unsigned length, output latency_matcher_t entry);
    set_matcher(m, pattern, mask, length, 1'b0);
    entry.matcher = m;
    entry.pattern = pattern;
    entry.mask    = mask;
    entry.length  = length;
  endtask

  // level 0 on any of the selected matchers, distance group g
  task automatic latency_level(input int unsigned g);
    logic [31:0] select[4];
    for (int s = 0; s < 4; s++) begin
      select[s] = select_lane((s < latency_selected.size()) ? latency_selected[s].matcher : NEVER);
    end
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, g);
  endtask

  // record word of lane l that holds its copy of tx UI ui, or -1
  function automatic int latency_word(input int unsigned l, input longint ui, output int unsigned position);
    int low = 0;
    int high = int'(phy.lanes[l].words()) - 1;
    longint start;
    position = 0;
    if (high < 0) return -1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (phy.lanes[l].word_tx_first[middle] <= ui) low = middle;
      else high = middle - 1;
    end
    start = phy.lanes[l].word_tx_first[low];
    if (start < 0 || ui < start || ui > start + 31) return -1;
    position = int'(ui - start);
    if (phy.lanes[l].rx_tx_index(32 * longint'(low) + longint'(position)) != ui) return -1;
    return low;
  endfunction

  // latest sampling edge of the copies of tx UI ui over the group's lanes, or -1
  function automatic longint latency_sampled(input int unsigned first, input int unsigned count,
                                             input longint ui);
    longint latest = -1;
    for (int unsigned l = first; l < first + count; l++) begin
      int unsigned position;
      int w = latency_word(l, ui, position);
      if (w < 0) return -1;
      if (phy.lanes[l].word_cycle[w] > latest) latest = phy.lanes[l].word_cycle[w];
    end
    return latest;
  endfunction

  function automatic string latency_lane_edges(input int unsigned first, input int unsigned count,
                                               input longint ui);
    string text = "";
    for (int unsigned l = first; l < first + count; l++) begin
      int unsigned position;
      int w = latency_word(l, ui, position);
      longint sampled = (w < 0) ? -1 : phy.lanes[l].word_cycle[w];
      text = {text, $sformatf("%slane %0d bit %0d at %0d", (l == first) ? "" : ", ", l, position, sampled)};
    end
    return text;
  endfunction

  function automatic bit latency_bit(input int unsigned l, input longint ui, output bit known);
    int unsigned position;
    int w = latency_word(l, ui, position);
    bit [31:0] data;
    known = (w >= 0);
    if (!known) return 1'b0;
    data = phy.lanes[l].word_data[w];
    return data[position];
  endfunction

  // a window of some selected matcher ends at tx UI ui
  function automatic bit latency_occurrence(input longint ui, output bit known);
    known = 1'b1;
    foreach (latency_selected[s]) begin
      int unsigned lane = latency_selected[s].matcher / MATCHERS_PER_LANE;
      int unsigned length = latency_selected[s].length;
      bit hit = 1'b1;
      for (int k = int'(length) - 1; k >= 0 && hit; k--) begin
        bit value;
        bit found;
        if (!latency_selected[s].mask[k]) continue;
        value = latency_bit(lane, ui - longint'(length) + 1 + longint'(k), found);
        if (!found) begin
          known = 1'b0;
          return 1'b0;
        end
        if (value != latency_selected[s].pattern[k]) hit = 1'b0;
      end
      if (hit) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every pulse of `outputs` on group g whose event has its last bit sampled between edges from
  // and to is placed by its timestamp and checked against the PHY records. In continuous mode with
  // final_level 0 each reference cycle triggers once, at its earliest event in bit order.
  // The summary is printed before the first failure, because Verilator stops at the first $error.
  function automatic void latency_check(input string label, input int unsigned g, input int unsigned first,
                                        input int unsigned count, input int unsigned ref_lane,
                                        input longint from, input longint to,
                                        input bit [NUM_TRIG_OUT-1:0] outputs, input int unsigned min_expected);
    longint earliest[longint];
    bit found[longint];
    string details[$];
    longint anchor = longint'(model.anchor[g]);
    int unsigned expected = 0;
    int unsigned pulses = 0;
    int unsigned late = 0;
    int unsigned late_by[4] = '{0, 0, 0, 0};
    int unsigned early = 0;
    int unsigned missing = 0;
    int unsigned not_first = 0;
    int unsigned not_event = 0;
    int unsigned wrong_offset = 0;
    int unsigned twice = 0;
    int unsigned stray = 0;
    int unsigned unplaced = 0;
    int unsigned unknown = 0;
    int unsigned late_low = 32;
    int unsigned late_high = 0;

    // earliest event of each reference edge
    for (int w = 0; w < int'(phy.lanes[ref_lane].words()); w++) begin
      longint word_edge = phy.lanes[ref_lane].word_cycle[w];
      if (word_edge < from - 40 || word_edge > to) continue;
      for (int p = 0; p < 32; p++) begin
        longint ui = phy.lanes[ref_lane].word_tx_first[w] + longint'(p);
        longint sampled = latency_sampled(first, count, ui);
        bit known;
        if (sampled < from || sampled > to) continue;
        if (latency_occurrence(ui, known) && !earliest.exists(sampled)) earliest[sampled] = ui;
        if (!known) unknown++;
      end
    end

    // pulses, by the tx UI of their timestamp
    foreach (seen[i]) begin
      pho_ref_top::trigger_t pulse = seen[i];
      bit in_window = pulse.out_edge >= from + LATENCY && pulse.out_edge <= to + LATENCY + 1;
      longint index = anchor + longint'(pulse.timestamp);
      longint ui = -1;
      longint sampled;
      longint due;
      int unsigned position;
      bit known;
      if (!outputs[pulse.out] || pulse.group != g) begin
        if (in_window) stray++;
        continue;
      end
      if (index >= 0 && index < 32 * longint'(phy.lanes[first].words())) ui = phy.lanes[first].rx_tx_index(index);
      sampled = (ui >= 0) ? latency_sampled(first, count, ui) : -1;
      if (sampled < 0) begin
        if (in_window) unplaced++;
        continue;
      end
      if (sampled < from || sampled > to) continue;

      pulses++;
      checks++;
      due = sampled + LATENCY;
      if (latency_word(ref_lane, ui, position) < 0 || pulse.offset != position) wrong_offset++;
      if (!latency_occurrence(ui, known)) not_event++;
      if (!earliest.exists(sampled) || earliest[sampled] != ui) not_first++;
      if (found.exists(NUM_OUTPUTS * ui + longint'(pulse.out))) twice++;
      found[NUM_OUTPUTS * ui + longint'(pulse.out)] = 1'b1;
      if (pulse.out_edge == due) continue;
      if (pulse.out_edge > due) begin
        late++;
        late_by[(pulse.out_edge - due > 3) ? 3 : int'(pulse.out_edge - due)]++;
        if (pulse.offset < late_low) late_low = pulse.offset;
        if (pulse.offset > late_high) late_high = pulse.offset;
      end else begin
        early++;
      end
      if (details.size() < LATENCY_REPORTS) begin
        details.push_back($sformatf("%s: output %0d pulsed at edge %0d for offset %0d timestamp %0d (tx UI %0d), due at %0d, 18 after its last copy (%s)",
                                    label, pulse.out, pulse.out_edge, pulse.offset, pulse.timestamp, ui, due,
                                    latency_lane_edges(first, count, ui)));
      end
    end

    foreach (earliest[sampled]) begin
      for (int k = 0; k < NUM_TRIG_OUT; k++) begin
        if (!outputs[k]) continue;
        expected++;
        if (found.exists(NUM_OUTPUTS * earliest[sampled] + longint'(k))) continue;
        missing++;
        if (details.size() < 2 * LATENCY_REPORTS) begin
          details.push_back($sformatf("%s: no pulse of output %0d at edge %0d for tx UI %0d (%s)", label, k,
                                      sampled + LATENCY, earliest[sampled],
                                      latency_lane_edges(first, count, earliest[sampled])));
        end
      end
    end

    $display("%s: edges %0d to %0d, %0d triggers due, %0d pulses, %0d late%s, %0d early, %0d missing, %0d not the first event of their cycle, %0d not on an event, %0d at a wrong offset, %0d repeated, %0d stray, %0d unplaced, %0d windows without a record",
             label, from, to, expected, pulses, late,
             (late != 0) ? $sformatf(" (offsets %0d to %0d, %0d by one cycle, %0d by two, %0d by three or more)",
                                     late_low, late_high, late_by[1], late_by[2], late_by[3]) : "",
             early, missing, not_first, not_event, wrong_offset, twice, stray, unplaced, unknown);
    foreach (details[i]) fail(details[i]);
    checks++;
    if (late != 0 || early != 0) fail($sformatf("%s: %0d of %0d pulses late and %0d early", label, late, pulses, early));
    if (missing != 0 || not_first != 0 || not_event != 0 || wrong_offset != 0 || twice != 0 || stray != 0 ||
        unplaced != 0 || unknown != 0) begin
      fail($sformatf("%s: %0d missing, %0d not the first event of their cycle, %0d not on an event, %0d at a wrong offset, %0d repeated, %0d stray, %0d unplaced, %0d windows without a record",
                     label, missing, not_first, not_event, wrong_offset, twice, stray, unplaced, unknown));
    end
    if (expected < min_expected) fail($sformatf("%s: only %0d triggers due, the test needs %0d", label, expected, min_expected));
  endfunction

  // the reference lane and skews that the setup intends, and an anchor on a word boundary
  task automatic latency_check_lock(input int unsigned g, input int unsigned ref_lane);
    checks++;
    if (model.align.state[g] != ALIGN_LOCKED || model.align.ref_lane[g] != ref_lane) begin
      fail($sformatf("test: group %0d in %0s with reference lane %0d, the setup wants LOCKED on lane %0d", g,
                     model.align.state[g].name(), model.align.ref_lane[g], ref_lane));
    end
    if (model.anchor[g] % 32 != 0) fail($sformatf("test: anchor %0d of group %0d is not a word boundary", model.anchor[g], g));
    skew_check_lanes(g, "locked");
    skew_check_state(g, 1'b1, "locked");
  endtask

  // lanes 0 and 1 with lane 1 8 UI ahead, the pattern on matcher 0
  task automatic latency_pair_setup();
    int unsigned skews[] = '{8, 0};
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    for (int l = 0; l < 2; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int l = 0; l < 2; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 0, 1'b0);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    latency_matcher(0, LATENCY_PATTERN, 64'hFFFF_FFFF, 32, latency_directed);
    latency_selected.delete();
    latency_selected.push_back(latency_directed);
    latency_level(0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    wait_cycles(20);
    latency_check_lock(0, 0);
  endtask

  // lanes 0 to width-1, lane 0 the reference, lane 1 8 UI ahead and the others 4 to 28.
  // The busy matchers compare one bit of eight, so that most words trigger.
  task automatic latency_wide_setup(input bit directed, output int unsigned width);
    int unsigned skews[];
    int unsigned busy_lanes[3];
    width = latency_width();
    skews = new[width];
    skews[0] = 28;
    skews[1] = 20;
    for (int unsigned l = 2; l < width; l++) skews[l] = 28 - $urandom_range(28, 4);
    phy_group(0, width, skews, 100, 0, 1600, 24);
    for (int unsigned l = 0; l < width; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int unsigned l = 0; l < width; l++) set_lane(l, l[0], l[1], 0);
    set_group(0, 0, width, 64, 0, 1'b0);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);

    busy_lanes = '{0, 1, width - 1};
    latency_busy.delete();
    foreach (busy_lanes[i]) begin
      latency_matcher_t entry;
      int unsigned position = $urandom_range(7);
      latency_matcher(MATCHERS_PER_LANE * busy_lanes[i], 64'($urandom_range(1)) << position,
                      64'(1) << position, 8, entry);
      latency_busy.push_back(entry);
    end
    latency_matcher(1, LATENCY_PATTERN, 64'hFFFF_FFFF, 32, latency_directed);
    latency_selected = latency_busy;
    if (directed) begin
      latency_selected.delete();
      latency_selected.push_back(latency_directed);
    end
    latency_level(0);

    set_seq(0, 1'b1);
    for (int k = 0; k < 3; k++) set_trig(k, 1'b1, 0);
    set_trig(3, 1'b0, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    wait_cycles(20);
    latency_check_lock(0, 0);
  endtask

  function automatic void latency_gap_shares(input int unsigned width, input longint from, input longint to);
    string text = "";
    for (int unsigned l = 0; l < width; l++) begin
      int unsigned words = 0;
      foreach (phy.lanes[l].word_cycle[i]) begin
        if (phy.lanes[l].word_cycle[i] >= from && phy.lanes[l].word_cycle[i] <= to) words++;
      end
      text = {text, $sformatf(" %0d%%", 100 - (100 * words) / int'(to - from + 1))};
    end
    $display("valid gaps per lane, edges %0d to %0d:%s", from, to, text);
  endfunction

  // One valid gap on lane 1 at edge X leaves it one word late for good. The pattern ends at bit 3 of
  // lane 0's word of edge X+8, and its copy on lane 1 lies in bit 27 of lane 1's word of that edge.
  task automatic test_latency_wander_gap();
    int unsigned before_gap[] = '{3, 20};
    int unsigned after_gap[] = '{0, 8, 5, 31, 7, 12, 1, 24, 6, 16};
    longint from;
    longint to;
    longint gap_edge;
    longint last_ui;
    longint pulse_edge = -1;
    int unsigned lane0_bit;
    int unsigned lane1_bit;
    int lane0_word;
    int lane1_word;
    int unsigned lane1_words = 0;
    bit lane1_gap = 1'b1;
    latency_pair_setup();
    from = edge_count + 4;

    foreach (before_gap[i]) begin
      void'(inject(0, 0, 1, LATENCY_PATTERN, 32, before_gap[i]));
      wait_cycles(10);
    end

    // lane 0's next word is sampled two edges on, at the gap
    @(negedge clk);
    gap_edge = edge_count + 2;
    last_ui  = phy.lanes[0].tx_position() + 8 * 32 + 3;
    phy.force_range(0, 1, last_ui - 31, LATENCY_PATTERN, 32);
    phy.hold[1] = 1'b1;
    @(negedge clk);
    phy.hold[1] = 1'b0;
    wait_cycles(12);

    foreach (after_gap[i]) begin
      void'(inject(0, 0, 1, LATENCY_PATTERN, 32, after_gap[i]));
      wait_cycles(10);
    end
    wait_cycles(40);
    to = edge_count - 24;

    // the stimulus is the case it means to be
    lane0_word = latency_word(0, last_ui, lane0_bit);
    lane1_word = latency_word(1, last_ui, lane1_bit);
    foreach (phy.lanes[1].word_cycle[i]) begin
      if (phy.lanes[1].word_cycle[i] == gap_edge) lane1_gap = 1'b0;
      if (phy.lanes[1].word_cycle[i] > gap_edge && phy.lanes[1].word_cycle[i] <= to) lane1_words++;
    end
    checks++;
    if (lane0_word < 0 || lane1_word < 0 || !lane1_gap || longint'(lane1_words) != to - gap_edge ||
        lane0_bit != 3 || lane1_bit != 27 || phy.lanes[0].word_cycle[lane0_word] != gap_edge + 8 ||
        phy.lanes[1].word_cycle[lane1_word] != gap_edge + 8) begin
      fail($sformatf("test: gap at %0d (lane 1 word there %0b, %0d words after it), pattern end at %s",
                     gap_edge, !lane1_gap, lane1_words, latency_lane_edges(0, 2, last_ui)));
    end
    foreach (seen[i]) begin
      if (seen[i].out == 0 && longint'(model.anchor[0]) + longint'(seen[i].timestamp) == 32 * longint'(lane0_word) + 3) begin
        pulse_edge = seen[i].out_edge;
      end
    end
    $display("wander gap: lane 1 gap at edge X = %0d, pattern ends at offset 3 of lane 0's word of edge Y = %0d, pulse at edge %0d, due at Y+18 = %0d",
             gap_edge, gap_edge + 8, pulse_edge, gap_edge + 8 + LATENCY);

    latency_check("wander gap", 0, 0, 2, 0, from, to, 4'b0001, before_gap.size() + after_gap.size() + 1);
    final_checks(before_gap.size() + after_gap.size() + 1);
  endtask

  // The gaps are drawn at 40%, which the PHY model's floor of 8 valid words in any 10 cycles brings
  // to about 18% on every lane. Each lane is free to fall one word behind the others.
  task automatic test_latency_wander_random();
    int unsigned width;
    longint from;
    longint to;
    latency_wide_setup(1'b0, width);

    phy.set_domain(0, width, 0, 60, 20);
    from = edge_count + 20;
    wait_cycles(3000);
    to = edge_count;
    phy.set_domain(0, width, 0, 100, 0);
    wait_cycles(40);

    latency_gap_shares(width, from, to);
    latency_check("wander random", 0, 0, width, 0, from, to, 4'b0111, 3000);
    final_checks(1000);
  endtask

  // the pattern at every offset without gaps, then the busy matchers with gaps common to every lane
  task automatic test_latency_steady();
    int unsigned width;
    longint from;
    longint to;
    latency_wide_setup(1'b1, width);

    from = edge_count + 4;
    for (int unsigned offset = 0; offset < 32; offset++) begin
      void'(inject(0, 0, 1, LATENCY_PATTERN, 32, offset));
      wait_cycles(10);
    end
    wait_cycles(40);
    to = edge_count - 24;
    latency_check("steady pattern", 0, 0, width, 0, from, to, 4'b0111, 3 * 32);

    latency_selected = latency_busy;
    latency_level(0);
    command(CMD_COMMIT);
    phy.set_domain(0, width, 0, 60, 0);
    from = edge_count + 30;
    wait_cycles(2000);
    to = edge_count;
    phy.set_domain(0, width, 0, 100, 0);
    wait_cycles(40);

    latency_gap_shares(width, from, to);
    latency_check("steady busy", 0, 0, width, 0, from, to, 4'b0111, 3000);
    final_checks(1000);
  endtask

  task automatic run_latency_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "latency_wander_gap": test_latency_wander_gap();
      "latency_wander_random": test_latency_wander_random();
      "latency_steady": test_latency_steady();
      default: found = 1'b0;
    endcase
  endtask
