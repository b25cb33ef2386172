  // commits while the frontier of group 0 lies 8 bits into every aligned word and that of group 1
  // on word boundaries

  localparam int unsigned FRONTIER_LENGTH = 16;
  localparam int unsigned FRONTIER_KINDS = 5;
  localparam int unsigned FRONTIER_ROUNDS = 2 * FRONTIER_KINDS;
  localparam int unsigned FRONTIER_LEAD = 24;
  localparam int unsigned FRONTIER_REPORTS = 8;
  localparam longint FRONTIER_LATENCY = TRIGGER_LATENCY;

  typedef struct {
    int unsigned group;
    bit          new_setup;
    int unsigned word;
    int unsigned last_bit;
    int          cycle;
    int unsigned position;
    bit          fires;
  } frontier_place_t;

  typedef struct {
    frontier_place_t place;
    int unsigned     round;
    longint          commit;
    longint          last_ui;
  } frontier_placed_t;

  typedef struct {
    longint          cycle;
    int unsigned     position;
    int unsigned     group;
    int unsigned     offset;
    longint unsigned timestamp;
    bit              second_output;
  } frontier_trigger_t;

  longint            frontier_commits[$];
  frontier_placed_t  frontier_placed[$];
  bit [1:0]          frontier_xtrig[longint];
  bit                frontier_bits[longint];
  int unsigned       frontier_hits[longint];
  longint            frontier_anchor[2];
  int unsigned       frontier_ref_lane[2];
  int unsigned       frontier_xtrig_faults;

  function automatic logic [15:0] frontier_pattern(input int unsigned g, input int unsigned parity);
    case ({g[0], parity[0]})
      2'b00: return 16'hC3A5;
      2'b01: return 16'h5A3C;
      2'b10: return 16'h96E1;
      default: return 16'h1E69;
    endcase
  endfunction

  // matcher 0 on lane 0 for group 0, matcher 8 on lane 2 for group 1
  function automatic int unsigned frontier_lane(input int unsigned g);
    return 2 * g;
  endfunction

  function automatic int frontier_setup(input longint t);
    int k = -1;
    foreach (frontier_commits[i]) if (frontier_commits[i] <= t) k = i;
    return k;
  endfunction

  // first tx UI that edge t has not sampled on both lanes of group g
  function automatic longint frontier_front(input int unsigned g, input longint t);
    return phy_range_front(2 * g, 2, t);
  endfunction

  // the same for a coming edge, while every lane sends a word in every cycle
  function automatic longint frontier_predict(input int unsigned g, input longint t);
    longint front = -1;
    for (int unsigned l = 2 * g; l < 2 * g + 2; l++) begin
      longint last = longint'(phy.lanes[l].words()) - 1;
      longint lane_front = phy.lanes[l].rx_tx_index(32 * last + 31) + 1 +
                           32 * (t - phy.lanes[l].word_cycle[last]);
      if (front < 0 || lane_front < front) front = lane_front;
    end
    return front;
  endfunction

  // placements of each kind of round, relative to word n of group 0, whose bits 0 to 7 are
  // delivered in Tc - 1 and the others in Tc, and word m of group 1, delivered whole in Tc - 1
  function automatic void frontier_plan(input int unsigned kind, ref frontier_place_t places[$]);
    places.delete();
    case (kind)
      0: begin
        places.push_back('{0, 1'b0, 0, 3, -1, 27, 1'b1});
        places.push_back('{0, 1'b1, 0, 20, 0, 12, 1'b1});
        places.push_back('{1, 1'b1, 0, 5, -1, 5, 1'b0});
        places.push_back('{1, 1'b0, 1, 4, 0, 4, 1'b0});
      end
      1: begin
        places.push_back('{1, 1'b0, 0, 31, -1, 31, 1'b1});
        places.push_back('{1, 1'b1, 1, 15, 0, 15, 1'b1});
        places.push_back('{0, 1'b1, 0, 2, -1, 26, 1'b0});
        places.push_back('{0, 1'b0, 0, 18, 0, 10, 1'b0});
      end
      2: begin
        places.push_back('{0, 1'b0, 0, 7, -1, 31, 1'b1});
        places.push_back('{0, 1'b1, 0, 24, 0, 16, 1'b1});
        places.push_back('{1, 1'b1, 0, 20, -1, 20, 1'b0});
        places.push_back('{1, 1'b0, 1, 10, 0, 10, 1'b0});
      end
      3: begin
        places.push_back('{0, 1'b1, 0, 7, -1, 31, 1'b0});
        places.push_back('{0, 1'b0, 0, 23, 0, 15, 1'b0});
        places.push_back('{0, 1'b1, 1, 7, 0, 31, 1'b1});
        places.push_back('{1, 1'b0, 1, 20, 0, 20, 1'b0});
      end
      default: ;
    endcase
  endfunction

  // setup k: patterns of parity k mod 2, cross-trigger input k mod 2, distance group k mod 2,
  // output 1 enabled for even k
  task automatic frontier_shadow(input int unsigned parity);
    logic [15:0] level = pho_ref_top::REG_LEVEL_BASE;
    write_reg(pho_ref_top::REG_MATCH_BASE, 32'(frontier_pattern(0, parity)));
    write_reg(16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * 8), 32'(frontier_pattern(1, parity)));
    write_reg(level + 16'h08, select_xtrig(parity));
    write_reg(level + 16'h24, pho_ref_top::pack_level(0, parity));
    write_reg(16'(pho_ref_top::REG_TRIG_BASE + 4), pho_ref_top::pack_trig(parity == 0, 0));
  endtask

  // One commit, at an edge chosen before the placed bits are sent. The commit is set up without
  // waiting for it, because the cross-trigger inputs are driven cycle by cycle around it.
  task automatic frontier_round(input int unsigned round, input int unsigned kind);
    int unsigned parity = (round + 1) % 2;
    frontier_place_t places[$];
    longint target;
    longint base[2];
    bit issued = 1'b0;

    frontier_shadow(parity);
    @(negedge clk);
    target = edge_count + FRONTIER_LEAD;
    base[0] = frontier_predict(0, target - 1) - 8;
    base[1] = frontier_predict(1, target - 1) - 32;

    frontier_plan(kind, places);
    foreach (places[i]) begin
      frontier_placed_t placed;
      int unsigned g = places[i].group;
      int unsigned lane = frontier_lane(g);
      placed.place   = places[i];
      placed.round   = round;
      placed.commit  = target;
      placed.last_ui = base[g] + 32 * longint'(places[i].word) + longint'(places[i].last_bit);
      checks++;
      if (phy.tx_front(2 * g, 2) > placed.last_ui - FRONTIER_LENGTH + 1) begin
        fail($sformatf("test: round %0d: the pattern from UI %0d is placed after lane %0d sent UI %0d", round,
                       placed.last_ui - FRONTIER_LENGTH + 1, lane, phy.tx_front(2 * g, 2)));
      end
      phy.force_range(lane, 1, placed.last_ui - FRONTIER_LENGTH + 1,
                      64'(frontier_pattern(g, places[i].new_setup ? parity : 1 - parity)), FRONTIER_LENGTH);
      frontier_placed.push_back(placed);
    end

    // old input at Tc - 2 and Tc, new input at Tc - 1 and Tc + 1
    if (kind == FRONTIER_KINDS - 1) begin
      frontier_xtrig[target - 2] = 2'b01 << (1 - parity);
      frontier_xtrig[target]     = 2'b01 << (1 - parity);
      frontier_xtrig[target - 1] = 2'b01 << parity;
      frontier_xtrig[target + 1] = 2'b01 << parity;
    end

    while (edge_count < target + 30) begin
      bit [1:0] want = frontier_xtrig.exists(edge_count + 1) ? frontier_xtrig[edge_count + 1] : 2'b00;
      for (int i = 0; i < 2; i++) begin
        xtrig_density[i] = (frontier_xtrig.exists(edge_count + 2) && frontier_xtrig[edge_count + 2][i]) ? 100 : 0;
      end
      if (xtrig_in[1:0] !== want) frontier_xtrig_faults++;
      if (edge_count == target - 5) begin
        pho_apb_host::post(apb_request, 1'b1, pho_ref_top::REG_CONTROL, CMD_COMMIT, 4'hF, 1'b0);
        issued = 1'b1;
      end
      @(negedge clk);
    end
    if (issued) wait (apb_request.done);
    checks++;
    if (!issued || apb_done_edge != target) begin
      fail($sformatf("test: round %0d: commit completed at edge %0d, planned for %0d", round, apb_done_edge,
                     target));
    end
    frontier_commits.push_back(apb_done_edge);
  endtask

  // bits of lanes 0 and 2 by tx UI, from the PHY records
  function automatic void frontier_load_bits(input longint from);
    frontier_bits.delete();
    for (int unsigned g = 0; g < 2; g++) begin
      int unsigned l = frontier_lane(g);
      for (int w = 0; w < int'(phy.lanes[l].words()); w++) begin
        bit [31:0] data;
        if (phy.lanes[l].word_cycle[w] < from - 8) continue;
        data = phy.lanes[l].word_data[w];
        for (int p = 0; p < 32; p++) begin
          frontier_bits[2 * phy.lanes[l].rx_tx_index(32 * longint'(w) + longint'(p)) + longint'(g)] = data[p];
        end
      end
    end
  endfunction

  function automatic bit frontier_window(input int unsigned g, input longint last_ui, input logic [15:0] pattern,
                                         output bit known);
    known = 1'b1;
    for (int k = 0; k < int'(FRONTIER_LENGTH); k++) begin
      longint key = 2 * (last_ui - longint'(FRONTIER_LENGTH) + 1 + longint'(k)) + longint'(g);
      if (!frontier_bits.exists(key)) begin
        known = 1'b0;
        return 1'b0;
      end
      if (frontier_bits[key] != pattern[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // offset and timestamp of window position i of cycle t on distance group d, from the bit that the
  // position names
  function automatic bit frontier_report(input int unsigned d, input longint t, input int unsigned i,
                                         output int unsigned offset, output longint unsigned timestamp);
    longint front = frontier_front(d, t);
    longint start = 32 - (front - frontier_front(d, t - 1));
    longint ui = (start >= 32) ? front : front - 32 + ((longint'(i) > start) ? longint'(i) : start);
    int unsigned position;
    int w;
    offset = 0;
    timestamp = 0;
    if (latency_word(frontier_ref_lane[d], ui, position) < 0) return 1'b0;
    offset = position;
    w = latency_word(frontier_lane(d), ui, position);
    if (w < 0) return 1'b0;
    timestamp = TIMESTAMP_W'(32 * longint'(w) + longint'(position) - frontier_anchor[d]);
    return 1'b1;
  endfunction

  // Triggers of cycles from to to, from the rule: a window whose last bit is delivered in cycle t
  // is compared with the pattern of the setup committed at or before t, and so are the level's
  // cross-trigger input, distance group and outputs. The level restarts to itself at every
  // trigger, so each cycle with an occurrence gives one trigger at its earliest position.
  function automatic void frontier_expect(input longint from, input longint to, ref frontier_trigger_t expected[$],
                                          output int unsigned unknown);
    unknown = 0;
    expected.delete();
    frontier_hits.delete();
    for (longint t = from; t <= to; t++) begin
      int k = frontier_setup(t);
      int unsigned parity = k % 2;
      int best = 32;
      for (int unsigned g = 0; g < 2; g++) begin
        longint front = frontier_front(g, t);
        int unsigned hits = 0;
        for (longint ui = frontier_front(g, t - 1); ui < front; ui++) begin
          bit known;
          int position = 31 - int'(front - 1 - ui);
          if (frontier_window(g, ui, frontier_pattern(g, parity), known)) begin
            hits++;
            if (position < best) best = position;
          end
          if (!known) unknown++;
        end
        frontier_hits[2 * t + longint'(g)] = hits;
      end
      if (frontier_xtrig.exists(t) && frontier_xtrig[t][parity]) best = (best < 31) ? best : 31;
      if (best < 32) begin
        frontier_trigger_t trigger;
        trigger.cycle         = t;
        trigger.position      = best;
        trigger.group         = parity;
        trigger.second_output = parity == 0;
        if (!frontier_report(parity, t, best, trigger.offset, trigger.timestamp)) unknown++;
        expected.push_back(trigger);
      end
    end
  endfunction

  function automatic longint unsigned frontier_count(input int unsigned g, input longint from, input longint to);
    longint unsigned total = 0;
    for (longint t = from; t <= to; t++) if (frontier_hits.exists(2 * t + longint'(g))) total += frontier_hits[2 * t + longint'(g)];
    return total;
  endfunction

  // the case of each placement, and whether it fires
  function automatic void frontier_check_places(ref frontier_trigger_t expected[$]);
    int unsigned fired = 0;
    int unsigned refused = 0;
    foreach (frontier_placed[i]) begin
      frontier_placed_t placed = frontier_placed[i];
      int unsigned g = placed.place.group;
      longint done = latency_sampled(2 * g, 2, placed.last_ui);
      longint want = placed.commit + longint'(placed.place.cycle);
      longint front = frontier_front(g, done);
      int position = 31 - int'(front - 1 - placed.last_ui);
      int k = frontier_setup(done);
      bit known;
      bit hit = frontier_window(g, placed.last_ui, frontier_pattern(g, k % 2), known);
      bit first = 1'b0;
      foreach (expected[j]) if (expected[j].cycle == done && expected[j].position == position) first = 1'b1;
      checks++;
      if (done != want || position != int'(placed.place.position) || !known || hit != placed.place.fires ||
          (placed.place.fires && !first)) begin
        fail($sformatf({"test: round %0d: group %0d %0s pattern ending at bit %0d of word %0d delivered in cycle ",
                        "%0d at position %0d (planned %0d at %0d), %0s under setup %0d, %0s"}, placed.round, g,
                       placed.place.new_setup ? "new" : "old", placed.place.last_bit, placed.place.word, done,
                       position, want, placed.place.position, hit ? "hits" : "no hit", k,
                       first ? "first of its cycle" : "not the first of its cycle"));
      end
      if (placed.place.fires) fired++;
      else refused++;
    end
    $display("frontier commit: %0d placed patterns that fire and %0d that must not", fired, refused);
  endfunction

  // the phase of each group at every commit, 8 for group 0 and 0 for group 1
  function automatic void frontier_check_phases();
    foreach (frontier_commits[i]) begin
      if (i == 0) continue;
      for (int unsigned g = 0; g < 2; g++) begin
        longint t = frontier_commits[i] - 1;
        longint front = frontier_front(g, t);
        int unsigned position;
        int w = latency_word(frontier_ref_lane[g], front - 1, position);
        checks++;
        if (w < 0 || position != ((g == 0) ? 7 : 31) || front - frontier_front(g, t - 1) != 32) begin
          fail($sformatf("test: commit %0d: group %0d has its last bit of cycle %0d at offset %0d, advance %0d", i, g,
                         t, position, front - frontier_front(g, t - 1)));
        end
      end
    end
  endfunction

  function automatic void frontier_check_pulses(input longint from, input longint to,
                                                ref frontier_trigger_t expected[$]);
    int index[longint];
    bit found[longint];
    int unsigned pulses = 0;
    int unsigned wrong = 0;
    int unsigned missing = 0;
    int unsigned reports = 0;
    foreach (expected[i]) index[expected[i].cycle] = i;
    foreach (seen[i]) begin
      pho_ref_top::trigger_t pulse = seen[i];
      longint t = pulse.out_edge - FRONTIER_LATENCY;
      bit good = 1'b0;
      if (t < from || t > to) continue;
      pulses++;
      if (index.exists(t) && pulse.out < 2) begin
        frontier_trigger_t want = expected[index[t]];
        good = (pulse.out == 0 || want.second_output) && pulse.offset == want.offset &&
               TIMESTAMP_W'(pulse.timestamp) == TIMESTAMP_W'(want.timestamp) && pulse.group == want.group;
      end
      checks++;
      if (good) begin
        found[4 * t + longint'(pulse.out)] = 1'b1;
        continue;
      end
      wrong++;
      if (reports++ < FRONTIER_REPORTS) begin
        fail($sformatf("frontier commit: output %0d pulsed at edge %0d with offset %0d timestamp %0d group %0d, %0s",
                       pulse.out, pulse.out_edge, pulse.offset, pulse.timestamp, pulse.group,
                       index.exists(t) ? $sformatf("the trigger of cycle %0d is at position %0d, offset %0d timestamp %0d group %0d%0s",
                                                   t, expected[index[t]].position, expected[index[t]].offset,
                                                   expected[index[t]].timestamp, expected[index[t]].group,
                                                   expected[index[t]].second_output ? "" : " on output 0 only") :
                                         $sformatf("cycle %0d has no occurrence", t)));
      end
    end
    foreach (expected[i]) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (k == 1 && !expected[i].second_output) continue;
        checks++;
        if (found.exists(4 * expected[i].cycle + longint'(k))) continue;
        missing++;
        if (reports++ < FRONTIER_REPORTS) begin
          fail($sformatf("frontier commit: no pulse of output %0d at edge %0d for position %0d of cycle %0d (offset %0d timestamp %0d group %0d)",
                         k, expected[i].cycle + FRONTIER_LATENCY, expected[i].position, expected[i].cycle,
                         expected[i].offset, expected[i].timestamp, expected[i].group));
        end
      end
    end
    $display("frontier commit: cycles %0d to %0d, %0d triggers due, %0d pulses, %0d wrong, %0d missing", from, to,
             expected.size(), pulses, wrong, missing);
    if (wrong != 0 || missing != 0) fail($sformatf("frontier commit: %0d wrong and %0d missing pulses", wrong, missing));
  endfunction

  // a read of the hit counter of group g's matcher, checked once the windows are known
  task automatic frontier_read_counter(input int unsigned g, output logic [31:0] data, output longint setup_edge,
                                       output longint done_edge);
    int unsigned m = 4 * frontier_lane(g);
    read_reg(match_hit_count_addr(m), data, setup_edge, done_edge);
  endtask

  function automatic void frontier_check_counter(input int unsigned g, input longint clear_edge, input logic [31:0] data,
                                                 input longint setup_edge, input longint done_edge);
    longint unsigned low = frontier_count(g, clear_edge - 10, setup_edge - 12);
    longint unsigned high = frontier_count(g, clear_edge - 10, done_edge - 12);
    checks++;
    if (data < low || data > high) begin
      fail($sformatf("frontier commit: hit counter %0d reads %0d, the windows give %0d to %0d", 4 * frontier_lane(g),
                     data, low, high));
    end
    $display("frontier commit: hit counter %0d reads %0d, windows %0d to %0d", 4 * frontier_lane(g), data, low, high);
  endfunction

  task automatic test_frontier_commit();
    int unsigned skews0[] = '{8, 0};
    int unsigned skews1[] = '{0, 20};
    logic [31:0] select[4];
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    longint arm_edge;
    longint clear_edge;
    longint from;
    longint to;
    int unsigned unknown;
    frontier_trigger_t expected[$];
    logic [31:0] counter_data[2];
    longint counter_setup[2];
    longint counter_done[2];

    phy_group(0, 2, skews0, 100, 0, 1600, 24);
    phy_group(2, 2, skews1, 100, 0, 1650, 20);
    for (int l = 0; l < 4; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    frontier_xtrig_faults = 0;
    apply_reset(4);
    for (int l = 0; l < 4; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 0, 1'b0);
    set_group(1, 2, 2, 64, 0, 1'b0);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'(frontier_pattern(0, 0)), 64'hFFFF, FRONTIER_LENGTH, 1'b0);
    set_matcher(8, 64'(frontier_pattern(1, 0)), 64'hFFFF, FRONTIER_LENGTH, 1'b0);
    set_xtrig(0, 1'b1, 1'b0, 1'b0);
    set_xtrig(1, 1'b1, 1'b0, 1'b0);
    select[0] = select_lane(0);
    select[1] = select_lane(8);
    select[2] = select_xtrig(0);
    select[3] = select_lane(NEVER);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 0);
    set_trig(2, 1'b0, 0);
    set_trig(3, 1'b0, 0);
    write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, done_edge);
    frontier_commits.push_back(done_edge);
    wait_locked(0, 800);
    wait_locked(1, 800);
    wait_cycles(40);

    // the latest lane of each group is its reference
    frontier_ref_lane = '{0, 3};
    for (int unsigned g = 0; g < 2; g++) begin
      read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h18), data, setup_edge, done_edge);
      checks++;
      if (data[1:0] != 2'(ALIGN_LOCKED) || data[19:16] != 4'(frontier_ref_lane[g])) begin
        fail($sformatf("group %0d status reads state %0d reference lane %0d, lane %0d expected", g, data[1:0],
                       data[19:16], frontier_ref_lane[g]));
      end
    end

    write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, arm_edge);
    for (int unsigned g = 0; g < 2; g++) begin
      bit word_at_arm;
      frontier_anchor[g] = latency_record_anchor(2 * g, 2, frontier_ref_lane[g], arm_edge, word_at_arm);
      checks++;
      if (frontier_anchor[g] < 0) fail($sformatf("test: no anchor of group %0d in the records at edge %0d", g, arm_edge));
    end

    // one valid gap leaves lane 1 a word late for good
    @(negedge clk);
    phy.hold[1] = 1'b1;
    @(negedge clk);
    phy.hold[1] = 1'b0;
    wait_cycles(12);
    write_timed(pho_ref_top::REG_CONTROL, CMD_CLEAR_HITS, clear_edge);
    from = clear_edge - 10;
    wait_cycles(20);

    for (int unsigned round = 0; round < FRONTIER_ROUNDS; round++) frontier_round(round, round % FRONTIER_KINDS);
    for (int i = 0; i < 2; i++) xtrig_density[i] = 0;
    wait_cycles(40);
    for (int unsigned g = 0; g < 2; g++) frontier_read_counter(g, counter_data[g], counter_setup[g], counter_done[g]);
    wait_cycles(30);
    to = edge_count - 20;

    checks++;
    if (frontier_xtrig_faults != 0) fail($sformatf("test: cross-trigger inputs differ from their plan in %0d cycles",
                                                   frontier_xtrig_faults));
    frontier_load_bits(from - 4);
    frontier_expect(from, to, expected, unknown);
    checks++;
    if (unknown != 0) fail($sformatf("test: %0d windows or positions without a PHY record", unknown));
    for (int unsigned g = 0; g < 2; g++) begin
      frontier_check_counter(g, clear_edge, counter_data[g], counter_setup[g], counter_done[g]);
    end
    frontier_check_phases();
    frontier_check_places(expected);
    frontier_check_pulses(from, to, expected);
    foreach (expected[i]) begin
      $display("frontier commit: cycle %0d setup %0d position %0d, offset %0d timestamp %0d group %0d", expected[i].cycle,
               frontier_setup(expected[i].cycle), expected[i].position, expected[i].offset, expected[i].timestamp,
               expected[i].group);
    end
    final_checks(expected.size());
  endtask

  task automatic run_frontier_commit_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "frontier_commit": test_frontier_commit();
      default: found = 1'b0;
    endcase
  endtask
