  // trigger latency counted from the PHY's sampling edges of each event's last bit

  typedef struct {
    int unsigned matcher;
    logic [63:0] pattern;
    logic [63:0] mask;
    int unsigned length;
    bit          not_equal;
  } latency_matcher_t;

  localparam logic [63:0] LATENCY_PATTERN = 64'hDEAD_BEEF;
  localparam int unsigned LATENCY_REPORTS = 6;
  localparam int WANDER_BEFORE_WORD = 100;
  localparam logic [63:0] RESTART_PATTERN = 64'hC3A5;
  localparam int unsigned RESTART_WORDS = 6;
  localparam int unsigned WANDER_RELOCKS = 16;
  localparam int unsigned WANDER_MARKER_PERIOD = 40;
  localparam int unsigned BEYOND_SEGMENTS = 32;
  localparam int unsigned BEYOND_DEPTH = 4;
  localparam int unsigned BEYOND_SPACING = 90;
  localparam longint LATENCY = TRIGGER_LATENCY;
  localparam longint NUM_OUTPUTS = NUM_TRIG_OUT;

  latency_matcher_t latency_selected[$];
  latency_matcher_t latency_busy[$];
  latency_matcher_t latency_directed;

  // tx UI of the first bit of the aligned stream, or -1 when the stream began before the check
  longint latency_stream_first = -1;

  // time origin of the timestamps when the test finds it in the records, else -1 for the model's
  longint latency_anchor = -1;

  function automatic int unsigned latency_width();
    return (NUM_LANES >= 16) ? 8 : 4;
  endfunction

  task automatic latency_matcher(input int unsigned m, input logic [63:0] pattern, input logic [63:0] mask,
                                 input int unsigned length, output latency_matcher_t entry,
                                 input bit not_equal = 1'b0);
    set_matcher(m, pattern, mask, length, not_equal);
    entry.matcher   = m;
    entry.pattern   = pattern;
    entry.mask      = mask;
    entry.length    = length;
    entry.not_equal = not_equal;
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

  // a window of some selected matcher ends at tx UI ui and lies wholly in the stream
  function automatic bit latency_occurrence(input longint ui, output bit known);
    known = 1'b1;
    foreach (latency_selected[s]) begin
      int unsigned lane = latency_selected[s].matcher / MATCHERS_PER_LANE;
      int unsigned length = latency_selected[s].length;
      bit hit = 1'b1;
      if (ui - longint'(length) + 1 < latency_stream_first) continue;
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
      if (hit != latency_selected[s].not_equal) return 1'b1;
    end
    return 1'b0;
  endfunction

  // latest sampling edge of bit 31 of the aligned word that holds tx UI ui, or -1
  function automatic longint latency_word_done(input int unsigned first, input int unsigned count,
                                               input int unsigned ref_lane, input longint ui);
    int unsigned position;
    int w = latency_word(ref_lane, ui, position);
    if (w < 0) return -1;
    return latency_sampled(first, count, phy.lanes[ref_lane].rx_tx_index(32 * longint'(w) + 31));
  endfunction

  // tx UI of a timestamp of group g, through the received bits of the group's first lane, or -1
  function automatic longint latency_stamp_ui(input int unsigned g, input int unsigned first,
                                              input longint unsigned timestamp);
    longint index = ((latency_anchor >= 0) ? latency_anchor : longint'(model.anchor[g])) + longint'(timestamp);
    if (index < 0 || index >= 32 * longint'(phy.lanes[first].words())) return -1;
    return phy.lanes[first].rx_tx_index(index);
  endfunction

  // first tx UI whose copies are not all sampled by edge t, which is the first bit of a stream
  // whose settle ends at t, or -1
  function automatic longint latency_stream_start(input int unsigned first, input int unsigned count,
                                                  input int unsigned ref_lane, input longint t);
    int w = int'(phy.lanes[ref_lane].words()) - 1;
    longint low;
    while (w > 0 && phy.lanes[ref_lane].word_cycle[w] > t - 40) w--;
    if (w < 0) return -1;
    low = phy.lanes[ref_lane].rx_tx_index(32 * longint'(w));
    for (longint ui = low; ui < low + 4096; ui++) begin
      longint sampled = latency_sampled(first, count, ui);
      if (sampled < 0) return -1;
      if (sampled > t) return ui;
    end
    return -1;
  endfunction

  // index on the first lane of bit 0 of the first aligned word whose bit 31 is sampled on every
  // lane at edge t or later, which is the anchor of an arm at t, or -1
  function automatic longint latency_record_anchor(input int unsigned first, input int unsigned count,
                                                   input int unsigned ref_lane, input longint t,
                                                   output bit word_at_arm);
    int found = -1;
    int unsigned position;
    int w;
    word_at_arm = 1'b0;
    for (w = int'(phy.lanes[ref_lane].words()) - 1; w >= 0 && phy.lanes[ref_lane].word_cycle[w] >= t - 40; w--) begin
      if (latency_sampled(first, count, phy.lanes[ref_lane].rx_tx_index(32 * longint'(w) + 31)) >= t) found = w;
    end
    if (found < 0) return -1;
    word_at_arm = latency_sampled(first, count, phy.lanes[ref_lane].rx_tx_index(32 * longint'(found) + 31)) == t;
    w = latency_word(first, phy.lanes[ref_lane].rx_tx_index(32 * longint'(found)), position);
    if (w < 0) return -1;
    return 32 * longint'(w) + longint'(position);
  endfunction

  // Every pulse of `outputs` on group g whose event has its last bit sampled between edges from
  // and to is placed by its timestamp and checked against the PHY records. The completion edge of
  // an occurrence is the latest sampling edge of its last bit over the group's lanes. A continuous
  // count-1 level that restarts to itself takes effect again in the next reference cycle, so every
  // completion edge with an occurrence triggers once, for its earliest occurrence, exactly 18
  // edges later. Due triggers whose edge comes before that of their aligned word's bit 31 are
  // counted, and min_before_word asks for at least that many, or for none when it is negative.
  // The summary is printed before the first failure, because Verilator stops at the first $error.
  function automatic void latency_check(input string label, input int unsigned g, input int unsigned first,
                                        input int unsigned count, input int unsigned ref_lane,
                                        input longint from, input longint to,
                                        input bit [NUM_TRIG_OUT-1:0] outputs, input int unsigned min_expected,
                                        input int min_before_word = 0);
    longint earliest[longint];
    bit found[longint];
    string details[$];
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
    int unsigned before_word = 0;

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
      longint ui;
      longint sampled;
      longint due;
      int unsigned position;
      bit known;
      if (!outputs[pulse.out] || pulse.group != g) begin
        if (in_window) stray++;
        continue;
      end
      ui = latency_stamp_ui(g, first, pulse.timestamp);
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
      if (latency_word_done(first, count, ref_lane, earliest[sampled]) > sampled) before_word++;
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

    $display("%s: edges %0d to %0d, %0d triggers due (%0d of their edges before their word's), %0d pulses, %0d late%s, %0d early, %0d missing, %0d not the first event of their cycle, %0d not on an event, %0d at a wrong offset, %0d repeated, %0d stray, %0d unplaced, %0d windows without a record",
             label, from, to, expected, before_word, pulses, late,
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
    if (min_before_word < 0 && before_word != 0) fail($sformatf("test: %s: %0d triggers due before their word, the setup wants none", label, before_word));
    if (min_before_word > 0 && before_word < min_before_word) begin
      fail($sformatf("test: %s: only %0d triggers due before their word, the setup wants %0d", label, before_word, min_before_word));
    end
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
  task automatic latency_pair_setup(input logic [63:0] pattern = LATENCY_PATTERN, input int unsigned length = 32,
                                    input bit arm = 1'b1, input int unsigned period_words = 24);
    int unsigned skews[] = '{8, 0};
    phy_group(0, 2, skews, 100, 0, 1600, period_words);
    for (int l = 0; l < 2; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int l = 0; l < 2; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 0, 1'b0);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    latency_matcher(0, pattern, (length == 64) ? '1 : (64'(1) << length) - 1, length, latency_directed);
    latency_selected.delete();
    latency_selected.push_back(latency_directed);
    latency_level(0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    if (!arm) return;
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

    latency_check("wander gap", 0, 0, 2, 0, from, to, 4'b0001, before_gap.size() + after_gap.size() + 1, 6);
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
    latency_check("wander random", 0, 0, width, 0, from, to, 4'b0111, 3000, WANDER_BEFORE_WORD);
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
    latency_check("steady pattern", 0, 0, width, 0, from, to, 4'b0111, 3 * 32, -1);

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
    latency_check("steady busy", 0, 0, width, 0, from, to, 4'b0111, 3000, -1);
    final_checks(1000);
  endtask

  // A continuous level 0 restarting to itself, with its pattern ending at bits 3 and 20 of one
  // aligned word: one trigger while the frontier stays on word boundaries, two once lane 1 is one
  // word late, because bit 3 then completes a cycle before bit 20.
  task automatic test_restart_next_cycle();
    longint first_ends[$];
    longint from;
    longint to;
    int unsigned steady_words = 0;
    int unsigned split_words = 0;
    latency_pair_setup(RESTART_PATTERN, 16);
    from = edge_count + 4;

    for (int round = 0; round < 2 * RESTART_WORDS; round++) begin
      longint last_ui;
      if (round == RESTART_WORDS) begin
        @(negedge clk);
        phy.hold[1] = 1'b1;
        @(negedge clk);
        phy.hold[1] = 1'b0;
        wait_cycles(12);
      end
      last_ui = inject(0, 0, 2, RESTART_PATTERN, 16, 3, 17);
      phy.force_range(0, 2, last_ui + 17 - 15, RESTART_PATTERN, 16);
      first_ends.push_back(last_ui);
      wait_cycles(10);
    end
    wait_cycles(40);
    to = edge_count - 24;

    foreach (first_ends[i]) begin
      longint ends[2];
      longint done[2];
      int unsigned offsets[2];
      bit pulsed[2];
      bit split;
      int unsigned pulses;
      ends[0] = first_ends[i];
      ends[1] = first_ends[i] + 17;
      pulsed  = '{1'b0, 1'b0};
      split   = i >= RESTART_WORDS;
      pulses  = 0;
      for (int k = 0; k < 2; k++) begin
        done[k] = latency_sampled(0, 2, ends[k]);
        void'(latency_word(0, ends[k], offsets[k]));
      end
      foreach (seen[j]) begin
        longint ui = latency_stamp_ui(0, 0, seen[j].timestamp);
        if (seen[j].out != 0) continue;
        for (int k = 0; k < 2; k++) begin
          if (ui == ends[k]) begin
            pulsed[k] = 1'b1;
            pulses++;
          end
        end
      end

      // the stimulus is the case it means to be
      checks++;
      if (offsets[0] != 3 || offsets[1] != 20 || done[0] < 0 || done[1] < 0 || (done[1] != done[0]) != split) begin
        fail($sformatf("test: word %0d ends at offsets %0d and %0d completed at edges %0d and %0d, wanted %0s edges",
                       i, offsets[0], offsets[1], done[0], done[1], split ? "two" : "one"));
        continue;
      end
      checks++;
      if (!pulsed[0] || pulsed[1] != split || pulses != 1 + split) begin
        fail($sformatf("word %0d: %0d pulses for the ends at offsets 3 and 20 (%0b, %0b) completed at edges %0d and %0d, %0d wanted",
                       i, pulses, pulsed[0], pulsed[1], done[0], done[1], 1 + split));
      end
      if (split) split_words++;
      else steady_words++;
    end
    $display("restart: %0d words with both ends in one cycle, %0d with the ends a cycle apart", steady_words,
             split_words);

    latency_check("restart", 0, 0, 2, 0, from, to, 4'b0001, 3 * RESTART_WORDS, RESTART_WORDS);
    final_checks(3 * RESTART_WORDS);
  endtask

  // edge at which lane l samples its copy of the last bit of the first marker instance that ends
  // in a word sampled at edge `since` or later, or -1 while that word is not recorded
  function automatic longint relock_hit_edge(input int unsigned l, input longint since);
    longint span = 32 * longint'(phy.lanes[l].marker_period);
    longint length = longint'(phy.lanes[l].marker_len);
    longint repeat_index;
    longint end_ui;
    int unsigned position;
    int w = int'(phy.lanes[l].words()) - 1;
    if (w < 0 || phy.lanes[l].word_cycle[w] < since) return -1;
    while (w > 0 && phy.lanes[l].word_cycle[w - 1] >= since) w--;
    repeat_index = phy.lanes[l].word_tx_first[w] - phy.lanes[l].marker_start - length + 1;
    repeat_index = (repeat_index <= 0) ? 0 : (repeat_index + span - 1) / span;
    end_ui = phy.lanes[l].marker_start + repeat_index * span + length - 1;
    w = latency_word(l, end_ui, position);
    return (w < 0) ? -1 : phy.lanes[l].word_cycle[w];
  endfunction


  // Relocks of the pair with lane 1 falling one word behind four cycles before t_end, so that the
  // stream begins 8 bits into an aligned word. Even rounds place the pattern so that it reaches
  // 1 to 8 bits before the stream's first bit, odd rounds so that it begins on that bit.
  task automatic test_latency_relock_wander();
    int unsigned began = 0;
    int unsigned refused = 0;
    latency_pair_setup(LATENCY_PATTERN, 32, 1'b1, WANDER_MARKER_PERIOD);

    for (int round = 0; round < WANDER_RELOCKS; round++) begin
      string label = $sformatf("relock %0d", round);
      bit reach = round % 2 == 0;
      int unsigned reach_by = 1 + (round / 2) % 8;
      longint realign_edge;
      longint search_edge;
      longint hit[2];
      longint lock_edge;
      longint settle_end;
      longint predicted;
      longint stream_first;
      longint placed_end;
      longint later_end;
      longint placed_done;
      int unsigned quiet_pulses = 0;
      bit placed_pulsed = 1'b0;
      bit placed_on_time = 1'b0;

      // lanes in step before the search
      if (round != 0) begin
        @(negedge clk);
        phy.hold[0] = 1'b1;
        @(negedge clk);
        phy.hold[0] = 1'b0;
      end
      wait_cycles(20 + $urandom_range(40));
      write_timed(16'(pho_ref_top::REG_GROUP_BASE + 'h20), 32'h1, realign_edge);

      // t_lock from the records: the later of the two lanes' marker hits, unless they lie more than
      // the search window apart, which fails the attempt and searches again from t_first+11
      search_edge = realign_edge;
      forever begin
        @(negedge clk);
        hit[0] = relock_hit_edge(0, search_edge);
        hit[1] = relock_hit_edge(1, search_edge);
        if (edge_count > realign_edge + 400) break;
        if (hit[0] < 0 || hit[1] < 0) continue;
        if (hit[0] > hit[1] + SEARCH_WINDOW_CYCLES || hit[1] > hit[0] + SEARCH_WINDOW_CYCLES) begin
          search_edge = ((hit[0] < hit[1]) ? hit[0] : hit[1]) + SEARCH_WINDOW_CYCLES + 1;
          continue;
        end
        break;
      end
      lock_edge  = (hit[0] > hit[1]) ? hit[0] : hit[1];
      settle_end = lock_edge + SETTLE_CYCLES;
      checks++;
      if (hit[0] < 0 || hit[1] < 0 || edge_count > lock_edge + 10) begin
        fail($sformatf("test: %s: marker hits at %0d and %0d after the realign at %0d, seen at %0d", label, hit[0],
                       hit[1], realign_edge, edge_count));
        break;
      end

      // lane 1 one word late from edge t_lock+12 on
      while (edge_count < lock_edge + 10) @(negedge clk);
      phy.hold[1] = 1'b1;
      @(negedge clk);
      phy.hold[1] = 1'b0;

      // lane 0 sends a word every cycle, so its word of t_end is known
      predicted = phy.lanes[0].word_tx_first[$] + 32 * (settle_end - phy.lanes[0].word_cycle[$]) + 8;
      if (reach) begin
        placed_end = predicted - longint'(reach_by) + 31;
        later_end  = predicted + 71 + longint'($urandom_range(31));
        phy.force_range(0, 2, later_end - 31, LATENCY_PATTERN, 32);
      end else begin
        placed_end = predicted + 31;
        later_end  = -1;
      end
      checks++;
      if (phy.tx_front(0, 2) > placed_end - 31) begin
        fail($sformatf("test: %s: the pattern for UI %0d is placed after the lanes sent UI %0d", label, placed_end - 31,
                       phy.tx_front(0, 2)));
      end
      phy.force_range(0, 2, placed_end - 31, LATENCY_PATTERN, 32);
      while (edge_count < settle_end + 40) @(negedge clk);

      // the stimulus is the case it means to be
      stream_first = latency_stream_start(0, 2, 0, settle_end);
      checks++;
      if (stream_first != predicted) begin
        fail($sformatf("test: %s: t_lock %0d, the stream begins at UI %0d, placed for %0d (%s)", label, lock_edge,
                       stream_first, predicted, latency_lane_edges(0, 2, predicted)));
        continue;
      end
      checks++;
      if (model.align.lock_cycle[0] != lock_edge || model.align.ref_lane[0] != 0) begin
        fail($sformatf("model: %s: t_lock %0d on reference lane %0d, the records give %0d on lane 0 (hits at %0d and %0d from %0d)",
                       label, model.align.lock_cycle[0], model.align.ref_lane[0], lock_edge, hit[0], hit[1], search_edge));
      end

      // nothing is delivered from the realign to t_end, and the placed pattern triggers only when
      // it begins at or after the stream's first bit
      placed_done = latency_sampled(0, 2, placed_end);
      foreach (seen[i]) begin
        if (seen[i].out != 0) continue;
        if (seen[i].out_edge >= realign_edge + LATENCY && seen[i].out_edge <= settle_end + LATENCY) quiet_pulses++;
        if (latency_stamp_ui(0, 0, seen[i].timestamp) == placed_end) begin
          placed_pulsed = 1'b1;
          if (seen[i].out_edge == placed_done + LATENCY) placed_on_time = 1'b1;
        end
      end
      checks++;
      if (quiet_pulses != 0) fail($sformatf("%s: %0d pulses of cycles %0d to %0d, between the realign and t_end",
                                            label, quiet_pulses, realign_edge, settle_end));
      checks++;
      if (reach && placed_pulsed) begin
        fail($sformatf("%s: the pattern ending at UI %0d reaches %0d bits before the stream's first bit %0d and triggered",
                       label, placed_end, reach_by, stream_first));
      end
      if (!reach && !placed_on_time) begin
        fail($sformatf("%s: the pattern from the stream's first bit %0d to UI %0d gave %0s, due at %0d (%s)", label,
                       stream_first, placed_end, placed_pulsed ? "a pulse at another edge" : "no pulse",
                       placed_done + LATENCY, latency_lane_edges(0, 2, placed_end)));
      end
      if (reach) refused++;
      else began++;

      latency_stream_first = stream_first;
      latency_check(label, 0, 0, 2, 0, settle_end + 1, settle_end + 12, 4'b0001, 1, reach ? 0 : 1);
      latency_stream_first = -1;
    end
    $display("relock: %0d streams whose first pattern began on the first bit, %0d with a pattern reaching before it",
             began, refused);
    final_checks(WANDER_RELOCKS / 2);
  endtask

  // Lane 1 one word late puts the frontier 8 bits into every aligned word. A pattern ending at
  // offsets 0 to 7 then completes in the cycle that pops the word before its own, so its trigger
  // entry is the first entry of the next cycle, which holds its word. Offsets 8 to 31 complete
  // with their word. Each of 32 segments takes one trigger.
  task automatic test_capture_trigger_beyond();
    int unsigned beats = (NUM_LANES + 3) / 4 + 1;
    int unsigned order[BEYOND_SEGMENTS];
    longint ends[$];
    longint arm_edge;
    longint from;
    longint to;
    int unsigned record = 0;
    int unsigned beyond = 0;
    segment_row_t rows[SEGMENT_ROWS];
    latency_pair_setup(LATENCY_PATTERN, 32, 1'b0);
    axi_port_checks = 1'b1;
    memory_timing(90, 90, 20);

    // lane 1 one word late for good
    @(negedge clk);
    phy.hold[1] = 1'b1;
    @(negedge clk);
    phy.hold[1] = 1'b0;
    wait_cycles(12);

    segment_settings(1'b1, BEYOND_SEGMENTS, BEYOND_DEPTH, CAPTURE_BASE);
    axi_mem.clear();
    axi_errors_passed = 0;
    write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, arm_edge);
    capture_origin = arm_edge;
    capture_derived_on();
    wait_cycles(20);
    latency_check_lock(0, 0);
    from = edge_count;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      ends.push_back(inject(0, 0, 2, LATENCY_PATTERN, 32, order[i]));
      wait_cycles(BEYOND_SPACING);
    end
    to = edge_count - 24;
    capture_check("beyond", 0);
    segment_table_check("beyond", rows);

    for (int unsigned k = 0; k < BEYOND_SEGMENTS; k++) begin
      longint ui = ends[k];
      longint done = latency_sampled(0, 2, ui);
      bit past = latency_word_done(0, 2, 0, ui) > done;
      int unsigned position;
      int w = latency_word(0, ui, position);
      int marker = -1;
      int unsigned markers = 0;
      logic [127:0] meta;
      logic [127:0] lanes;
      longint entry_cycle;

      for (int unsigned r = record; r < record + rows[k].entries; r++) begin
        longint unsigned addr = CAPTURE_BASE + 16 * (beats * r + beats - 1);
        if (!axi_mem.beat_data.exists(addr)) continue;
        meta = axi_mem.beat_data[addr];
        if (meta[31]) begin
          markers++;
          marker = int'(r);
        end
      end
      record += rows[k].entries;
      checks++;
      if (w < 0 || done < 0 || position != order[k] || past != (order[k] < 8)) begin
        fail($sformatf("test: segment %0d: pattern end at offset %0d (placed for %0d) completed at %0d, %0s its word",
                       k, position, order[k], done, past ? "before" : "with"));
        continue;
      end
      if (past) beyond++;
      checks++;
      if (markers != 1) begin
        fail($sformatf("beyond: segment %0d has %0d trigger records", k, markers));
        continue;
      end

      // the trigger entry holds the word of the trigger's UI, in the cycle after the UI completed
      // when that word was not yet popped
      meta  = axi_mem.beat_data[CAPTURE_BASE + 16 * (beats * marker + beats - 1)];
      lanes = axi_mem.beat_data[CAPTURE_BASE + 16 * (beats * marker)];
      entry_cycle = longint'(meta[79:32]) + arm_edge;
      checks++;
      if (!meta[16] || lanes[31:0] !== phy.lanes[0].word_data[w] || entry_cycle != done + longint'(past)) begin
        fail($sformatf("beyond: segment %0d, UI at offset %0d completed at %0d %0s its word: trigger entry of cycle %0d with group valid %0b and lane 0 word %08h, expected cycle %0d and word %08h",
                       k, position, done, past ? "before" : "with", entry_cycle, meta[16], lanes[31:0],
                       done + longint'(past), phy.lanes[0].word_data[w]));
      end
      checks++;
      if (rows[k].offset != position || rows[k].group != 0 || latency_stamp_ui(0, 0, rows[k].timestamp) != ui) begin
        fail($sformatf("beyond: segment %0d row has offset %0d timestamp %0d group %0d for UI %0d at offset %0d", k,
                       rows[k].offset, rows[k].timestamp, rows[k].group, ui, position));
      end
    end
    checks++;
    if (beyond != 8) fail($sformatf("test: %0d triggers completed before their word, the setup wants 8", beyond));
    $display("beyond: %0d segments, %0d triggers completed before their word", BEYOND_SEGMENTS, beyond);

    latency_check("capture beyond", 0, 0, 2, 0, from, to, 4'b0001, BEYOND_SEGMENTS, 8);
    capture_end_checks(1, BEYOND_SEGMENTS);
  endtask

  task automatic run_latency_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "latency_wander_gap": test_latency_wander_gap();
      "latency_wander_random": test_latency_wander_random();
      "latency_steady": test_latency_steady();
      "restart_next_cycle": test_restart_next_cycle();
      "latency_relock_wander": test_latency_relock_wander();
      "capture_trigger_beyond": test_capture_trigger_beyond();
      default: found = 1'b0;
    endcase
  endtask
