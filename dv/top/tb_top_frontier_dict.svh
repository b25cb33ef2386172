  // dictionary byte order after a group is enabled again without a commit

  typedef struct {
    int unsigned table_index;
    logic [63:0] pattern;
    logic [10:0] id;
  } reorder_entry_t;

  typedef struct {
    longint      ui;
    longint      sampled;
    int unsigned port;
    logic [10:0] id;
  } reorder_event_t;

  // one pattern forced into the stream in the byte order of first_lane and lane_count
  typedef struct {
    string       label;
    int unsigned entry;
    int unsigned first_lane;
    int unsigned lane_count;
    int unsigned position;
    bit          hits;
  } reorder_place_t;

  localparam int unsigned REORDER_ROUNDS = 3;
  localparam int unsigned REORDER_SPACING = 14;
  localparam int unsigned REORDER_LANES = 4;

  reorder_entry_t reorder_entries[$];
  int unsigned    reorder_positions[NUM_DICT_PORTS] = '{5, 9, 6, 0};
  pho_ref_top::trigger_t reorder_due[$];

  function automatic int unsigned reorder_lane_end(input int unsigned phase, input int unsigned column);
    return (phase + 7) % 8 + 8 * column;
  endfunction

  // tx UI of the last bit of byte j of the group word starting at word_ui, j counted from byte 0
  // of that word and below 0 into earlier words
  function automatic longint reorder_byte_end(input longint word_ui, input int unsigned phase,
                                              input int unsigned first, input int unsigned count,
                                              input int j, output int unsigned lane);
    int per_word = 4 * int'(count);
    int word = (j >= 0) ? j / per_word : -((-j + per_word - 1) / per_word);
    int index = j - word * per_word;
    lane = first + index % count;
    return word_ui + 32 * longint'(word) + longint'(reorder_lane_end(phase, index / count));
  endfunction

  // the latest lane of a range is the reference lane, the lowest on a tie
  function automatic int unsigned reorder_ref_lane(input int unsigned first, input int unsigned count);
    int unsigned latest = first;
    for (int unsigned l = first + 1; l < first + count; l++) begin
      if (phy.lanes[l].tx_position() < phy.lanes[latest].tx_position()) latest = l;
    end
    return latest;
  endfunction

  // offset of a recorded marker instance's first bit in the reference lane's ingress word
  function automatic int reorder_byte_phase(input int unsigned ref_lane);
    longint span = 32 * longint'(phy.lanes[ref_lane].marker_period);
    int last = int'(phy.lanes[ref_lane].words()) - 1;
    longint start;
    longint repeat_index;
    int unsigned position;
    if (last < 0 || span == 0) return -1;
    start = phy.lanes[ref_lane].marker_start;
    repeat_index = (phy.lanes[ref_lane].word_tx_first[last] - start) / span - 1;
    if (repeat_index < 0) return -1;
    if (latency_word(ref_lane, start + repeat_index * span, position) < 0) return -1;
    return int'(position);
  endfunction

  // start of a word on the reference lane's boundaries, ahead of every lane that carries stimulus
  // and clear of the markers that the relocks need
  function automatic longint reorder_future_word(input int unsigned ref_lane, input int unsigned span_words);
    int last = int'(phy.lanes[ref_lane].words()) - 1;
    longint front = phy.tx_front(0, REORDER_LANES);
    longint word_ui = phy.lanes[ref_lane].word_tx_first[last];
    int unsigned k;
    forever begin
      bit clear = 1'b1;
      word_ui += 32;
      if (word_ui - 64 < front + 96) continue;
      for (longint u = word_ui - 96; u < word_ui + 32 * longint'(span_words) + 16; u++) begin
        if (phy.lanes[ref_lane].is_marker_ui(u, k)) clear = 1'b0;
      end
      if (clear) return word_ui;
    end
  endfunction

  // the bytes of a pattern ending at `position` of the word at word_ui, in the order of first and
  // count, byte 0 of the pattern the earliest; returns the tx UI of the last bit
  function automatic longint reorder_force(input longint word_ui, input int unsigned phase,
                                           input int unsigned first, input int unsigned count,
                                           input int unsigned position, input logic [63:0] pattern,
                                           input int unsigned bytes, output longint low_ui);
    longint end_ui = 0;
    low_ui = word_ui;
    for (int unsigned c = 0; c < bytes; c++) begin
      int unsigned lane;
      end_ui = reorder_byte_end(word_ui, phase, first, count, int'(position) - int'(bytes) + 1 + int'(c), lane);
      if (end_ui - 7 < low_ui) low_ui = end_ui - 7;
      checks++;
      if (end_ui - 7 < phy.lanes[lane].tx_position()) begin
        fail($sformatf("test: byte at UI %0d forced after lane %0d sent it", end_ui - 7, lane));
      end
      phy.forced_lanes[lane].force_bits(end_ui - 7, 64'(pattern[8*c+:8]), 8);
    end
    return end_ui;
  endfunction

  // one byte of the de-striped stream from the PHY records
  function automatic logic [7:0] reorder_read_byte(input longint end_ui, input int unsigned lane,
                                                   output bit known);
    logic [7:0] value = '0;
    known = 1'b1;
    for (int b = 0; b < 8; b++) begin
      bit found;
      value[b] = latency_bit(lane, end_ui - 7 + b, found);
      if (!found) known = 1'b0;
    end
    return value;
  endfunction

  // Each lookup of the words of the reference lane sampled from edge `from` to edge `to`, in the
  // byte order of first and count, taken from the records: the longest table that holds its
  // window gives an event at the tx UI of the position's last bit.
  function automatic void reorder_scan(input string label, input int unsigned first, input int unsigned count,
                                       input int unsigned ref_lane, input int unsigned phase,
                                       input longint from, input longint to, ref reorder_event_t events[$]);
    int unsigned unknown = 0;
    for (int w = 0; w < int'(phy.lanes[ref_lane].words()); w++) begin
      longint word_edge = phy.lanes[ref_lane].word_cycle[w];
      longint word_ui = phy.lanes[ref_lane].word_tx_first[w];
      if (word_edge < from || word_edge > to) continue;
      for (int unsigned k = 0; k < NUM_DICT_PORTS; k++) begin
        int unsigned position = reorder_positions[k];
        logic [63:0] window = '0;
        bit known = 1'b1;
        bit found = 1'b0;
        reorder_event_t event_found;
        if (position >= 4 * count) continue;
        for (int c = 0; c < 8; c++) begin
          int unsigned lane;
          longint end_ui = reorder_byte_end(word_ui, phase, first, count, int'(position) - 7 + c, lane);
          bit byte_known;
          window[8*c+:8] = reorder_read_byte(end_ui, lane, byte_known);
          if (!byte_known) known = 1'b0;
        end
        if (!known) begin
          unknown++;
          continue;
        end

        // the last 8, 6, 4 or 2 bytes, longest first
        for (int t = 3; t >= 0 && !found; t--) begin
          int unsigned bits = 16 * (t + 1);
          logic [63:0] tail = window >> (64 - bits);
          foreach (reorder_entries[e]) begin
            if (reorder_entries[e].table_index != t) continue;
            if (reorder_entries[e].pattern != tail) continue;
            found = 1'b1;
            event_found.id = reorder_entries[e].id;
          end
        end
        if (!found) continue;
        begin
          int unsigned lane;
          event_found.ui      = reorder_byte_end(word_ui, phase, first, count, int'(position), lane);
          event_found.sampled = latency_sampled(first, count, event_found.ui);
          event_found.port    = k;
          events.push_back(event_found);
        end
      end
    end
    checks++;
    if (unknown != 0) fail($sformatf("test: %s: %0d windows not in the records", label, unknown));
  endfunction

  // GROUP_STATUS until LOCKED, then the reference lane and byte phase that the records give
  task automatic reorder_wait_locked(input string label, input int unsigned first, input int unsigned count,
                                     output int unsigned ref_lane, output int unsigned phase);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    int unsigned reads = 0;
    int expected_phase;
    do begin
      wait_cycles(8);
      read_reg(16'(pho_ref_top::REG_GROUP_BASE + 'h18), data, setup_edge, done_edge);
      reads++;
    end while (data[1:0] != 2'(ALIGN_LOCKED) && reads < 200);
    ref_lane = reorder_ref_lane(first, count);
    expected_phase = reorder_byte_phase(ref_lane);
    phase = (expected_phase < 0) ? 0 : expected_phase;
    checks++;
    if (data[1:0] != 2'(ALIGN_LOCKED) || int'(data[12:8]) != expected_phase || data[19:16] != ref_lane) begin
      fail($sformatf("%s: group 0 status reads state %0d byte phase %0d reference lane %0d, the records give LOCKED, %0d and %0d",
                     label, data[1:0], data[12:8], data[19:16], expected_phase, ref_lane));
    end
  endtask

  task automatic reorder_group_write(input int unsigned first, input int unsigned count, input bit enable);
    group_word[0] = pho_ref_top::pack_group(enable, 1'b0, first, count, 64);
    write_reg(16'(pho_ref_top::REG_GROUP_BASE), group_word[0]);
  endtask

  // One setting of the group, from its lock to its disable: arm, clear the hit counters, place the
  // patterns, disarm, then the counters and the pulses that the records give. Nothing is delivered
  // from the disable to the next lock, and nothing is processed from the disarm to the next arm.
  task automatic reorder_phase(input string label, input int unsigned first, input int unsigned count,
                               input reorder_place_t places[$], input int held_lane = -1,
                               input int unsigned min_before_word = 0);
    int unsigned ref_lane;
    int unsigned phase;
    longint arm_edge;
    longint clear_edge;
    longint anchor;
    longint from;
    longint disarm_edge;
    longint disable_edge;
    longint read_setup[NUM_DICT_PORTS];
    longint read_done[NUM_DICT_PORTS];
    logic [31:0] counts[NUM_DICT_PORTS];
    int unsigned expected_counts[NUM_DICT_PORTS];
    reorder_event_t events[$];
    longint earliest[longint];
    longint placed_end[$];
    longint placed_low[$];
    int unsigned placed_index[$];
    int unsigned before_word = 0;
    bit word_at_arm;

    reorder_wait_locked(label, first, count, ref_lane, phase);
    wait_cycles(30);
    write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, arm_edge);
    anchor = latency_record_anchor(first, count, ref_lane, arm_edge, word_at_arm);
    checks++;
    if (anchor < 0) fail($sformatf("test: %s: no anchor in the records for the arm at %0d", label, arm_edge));
    write_timed(pho_ref_top::REG_CONTROL, CMD_CLEAR_HITS, clear_edge);
    from = clear_edge - 16;

    // a leading lane one word late for good moves the frontier inside the aligned words
    if (held_lane >= 0) begin
      @(negedge clk);
      phy.hold[held_lane] = 1'b1;
      @(negedge clk);
      phy.hold[held_lane] = 1'b0;
      wait_cycles(12);
      checks++;
      if (reorder_ref_lane(first, count) != held_lane) begin
        fail($sformatf("test: %s: lane %0d is not the latest after its gap", label, held_lane));
      end
    end

    for (int unsigned round = 0; round < REORDER_ROUNDS; round++) begin
      foreach (places[i]) begin
        reorder_entry_t entry = reorder_entries[places[i].entry];
        int unsigned bytes = pho_ref_dict::table_length(entry.table_index) / 8;
        longint word_ui = reorder_future_word(ref_lane, 3);
        longint low_ui;
        placed_end.push_back(reorder_force(word_ui, phase, places[i].first_lane, places[i].lane_count,
                                           places[i].position, entry.pattern, bytes, low_ui));
        placed_low.push_back(low_ui);
        placed_index.push_back(i);
        wait_cycles(REORDER_SPACING);
      end
    end
    wait_cycles(40);

    for (int k = 0; k < NUM_DICT_PORTS; k++) begin
      read_reg(16'(pho_ref_dict::REG_HIT_COUNT + 4 * k), counts[k], read_setup[k], read_done[k]);
    end
    write_timed(pho_ref_top::REG_CONTROL, CMD_DISARM, disarm_edge);
    wait_cycles(30);
    group_word[0][0] = 1'b0;
    write_timed(16'(pho_ref_top::REG_GROUP_BASE), group_word[0], disable_edge);
    reorder_scan(label, first, count, ref_lane, phase, from, disable_edge, events);

    // the stimulus is the case it means to be
    foreach (placed_end[i]) begin
      reorder_place_t place = places[placed_index[i]];
      logic [10:0] id = reorder_entries[place.entry].id;
      bit hit = 1'b0;
      bit overlapped = 1'b0;
      foreach (events[j]) begin
        if (events[j].ui == placed_end[i] && events[j].id == id) hit = 1'b1;
        if (events[j].ui >= placed_low[i] && events[j].ui <= placed_end[i] + 8) overlapped = 1'b1;
      end
      checks++;
      if (place.hits ? !hit : overlapped) begin
        fail($sformatf("test: %s: %s ending at UI %0d %0s in the byte order of %0d lanes from lane %0d", label,
                       place.label, placed_end[i], place.hits ? "is not looked up" : "meets a lookup", count,
                       first));
      end
    end

    // hit counters, which take the hits of cycles W - 10 of the clear up to about 12 before the read
    foreach (expected_counts[k]) expected_counts[k] = 0;
    foreach (events[j]) begin
      int unsigned k = events[j].port;
      checks++;
      if ((events[j].sampled >= clear_edge - 13 && events[j].sampled <= clear_edge - 7) ||
          (events[j].sampled >= read_setup[k] - 14 && events[j].sampled <= read_done[k] - 10)) begin
        fail($sformatf("test: %s: a hit of port %0d at edge %0d meets the clear at %0d or the read from %0d", label,
                       k, events[j].sampled, clear_edge, read_setup[k]));
      end
      if (events[j].sampled >= clear_edge - 10 && events[j].sampled < read_setup[k] - 12) expected_counts[k]++;
    end
    for (int k = 0; k < NUM_DICT_PORTS; k++) begin
      checks++;
      if (counts[k] != expected_counts[k]) begin
        fail($sformatf("%s: dictionary port %0d (position %0d) counted %0d hits, the stream has %0d", label, k,
                       reorder_positions[k], counts[k], expected_counts[k]));
      end
    end

    // one pulse for the earliest event of each completion edge while armed
    foreach (events[j]) begin
      if (events[j].sampled < arm_edge || events[j].sampled >= disarm_edge) continue;
      if (!earliest.exists(events[j].sampled) || events[j].ui < earliest[events[j].sampled]) begin
        earliest[events[j].sampled] = events[j].ui;
      end
    end
    foreach (earliest[last_edge]) begin
      pho_ref_top::trigger_t due;
      int unsigned offset;
      int unsigned lane_bit;
      int w = latency_word(first, earliest[last_edge], lane_bit);
      checks++;
      if (w < 0 || latency_word(ref_lane, earliest[last_edge], offset) < 0) begin
        fail($sformatf("test: %s: event at UI %0d not in the records", label, earliest[last_edge]));
        continue;
      end
      if (latency_word_done(first, count, ref_lane, earliest[last_edge]) > last_edge) before_word++;
      due.out_edge  = last_edge + LATENCY;
      due.cycle     = last_edge;
      due.out       = 0;
      due.level     = 0;
      due.offset    = offset;
      due.timestamp = 32 * longint'(w) + longint'(lane_bit) - anchor;
      due.group     = 0;
      reorder_due.push_back(due);
    end
    checks++;
    if (before_word < min_before_word) begin
      fail($sformatf("test: %s: %0d pulses due before their word, the setup wants %0d", label, before_word,
                     min_before_word));
    end
    $display("%s: %0d lanes from lane %0d, reference lane %0d, byte phase %0d, %0d lookups hit, %0d pulses due (%0d before their word), port counts %0d %0d %0d %0d",
             label, count, first, ref_lane, phase, events.size(), earliest.size(), before_word, counts[0], counts[1],
             counts[2], counts[3]);
  endtask

  // Every pulse of the test against the pulses due: output 0 at 18 edges after the latest sampling
  // edge of the event's last bit, with its offset, timestamp and group, and no other pulse.
  function automatic void reorder_check_pulses(input int unsigned min_due);
    bit taken[$];
    int unsigned stray = 0;
    int unsigned missing = 0;
    foreach (reorder_due[i]) taken.push_back(1'b0);
    foreach (seen[i]) begin
      bit found = 1'b0;
      foreach (reorder_due[j]) begin
        if (taken[j] || seen[i].out != reorder_due[j].out || seen[i].out_edge != reorder_due[j].out_edge) continue;
        checks++;
        if (seen[i].offset != reorder_due[j].offset ||
            seen[i].timestamp != (reorder_due[j].timestamp & ((longint'(1) << TIMESTAMP_W) - 1)) ||
            seen[i].group != reorder_due[j].group) begin
          fail($sformatf("pulse at edge %0d: offset %0d timestamp %0d group %0d, expected offset %0d timestamp %0d group %0d",
                         seen[i].out_edge, seen[i].offset, seen[i].timestamp, seen[i].group, reorder_due[j].offset,
                         reorder_due[j].timestamp, reorder_due[j].group));
        end
        taken[j] = 1'b1;
        found = 1'b1;
        break;
      end
      if (found) continue;
      stray++;
      fail($sformatf("pulse of output %0d at edge %0d with offset %0d timestamp %0d group %0d was not due",
                     seen[i].out, seen[i].out_edge, seen[i].offset, seen[i].timestamp, seen[i].group));
    end
    foreach (reorder_due[j]) begin
      if (taken[j]) continue;
      missing++;
      fail($sformatf("no pulse at edge %0d, 18 after the last bit's latest sampling edge %0d (offset %0d timestamp %0d)",
                     reorder_due[j].out_edge, reorder_due[j].cycle, reorder_due[j].offset, reorder_due[j].timestamp));
    end
    checks++;
    if (reorder_due.size() < min_due) begin
      fail($sformatf("test: only %0d pulses due, the test needs %0d", reorder_due.size(), min_due));
    end
    $display("dictionary order: %0d pulses due, %0d seen, %0d missing, %0d stray", reorder_due.size(), seen.size(),
             missing, stray);
  endfunction

  // Group 0 is searched at position 5 with 4 lanes from lane 0, then disabled and enabled again with
  // 2 lanes from lane 0 and then 2 lanes from lane 2, with no commit after the first. Each setting
  // places patterns in its own byte order, which must hit, and in the orders of the earlier
  // settings, which must not. Position 9 lies beyond 4N for 2 lanes. In the last setting lane 2
  // falls a word behind lane 3, so the frontier lies 8 bits into every aligned word and a byte
  // ending at offset 0 completes before its word.
  task automatic test_dict_reenable_order();
    int unsigned skews[] = '{43, 0, 17, 25};
    reorder_place_t wide[$];
    reorder_place_t narrow[$];
    reorder_place_t moved[$];
    logic [63:0] value_a = 64'($urandom());
    logic [63:0] value_b = 64'($urandom());
    logic [63:0] value_c = 64'($urandom_range(16'hFFFF));
    if (value_b == value_a) value_b = ~value_a & 64'hFFFF_FFFF;
    reorder_entries.delete();
    reorder_entries.push_back('{1, value_a, 11'h1A1});
    reorder_entries.push_back('{1, value_b, 11'h2B2});
    reorder_entries.push_back('{0, value_c, 11'h3C3});

    wide.push_back('{"pattern A at position 5", 0, 0, 4, 5, 1'b1});
    wide.push_back('{"pattern C at position 5", 2, 0, 4, 5, 1'b1});
    wide.push_back('{"pattern B at position 9", 1, 0, 4, 9, 1'b1});
    narrow.push_back('{"pattern B at position 5", 1, 0, 2, 5, 1'b1});
    narrow.push_back('{"pattern A at position 6", 0, 0, 2, 6, 1'b1});
    narrow.push_back('{"pattern C at position 5 of 4 lanes", 2, 0, 4, 5, 1'b0});
    narrow.push_back('{"pattern A at position 5 of 4 lanes", 0, 0, 4, 5, 1'b0});
    narrow.push_back('{"pattern B at position 9 of 4 lanes", 1, 0, 4, 9, 1'b0});
    moved.push_back('{"pattern B at position 5", 1, 2, 2, 5, 1'b1});
    moved.push_back('{"pattern A at position 0", 0, 2, 2, 0, 1'b1});
    moved.push_back('{"pattern B at position 5 from lane 0", 1, 0, 2, 5, 1'b0});
    moved.push_back('{"pattern C at position 5 of 4 lanes from lane 2", 2, 2, 4, 5, 1'b0});
    moved.push_back('{"pattern A at position 5 of 4 lanes from lane 0", 0, 0, 4, 5, 1'b0});

    phy_group(0, REORDER_LANES, skews, 100, 0, 1600, 24);
    for (int l = 0; l < REORDER_LANES; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int unsigned l = 0; l < REORDER_LANES; l++) set_lane(l, l[0], l[1], 0);
    set_group(0, 0, 4, 64, 0, 1'b0);
    enable_group(0, 1'b1);
    dict_begin();
    foreach (reorder_entries[e]) begin
      dict_run(pho_ref_dict::OP_INSERT, reorder_entries[e].table_index, reorder_entries[e].pattern,
               reorder_entries[e].id);
      dict_expect_result("insert", pho_ref_dict::RESULT_DONE, 0);
    end
    dict_search(0, dict_positions(reorder_positions[0], reorder_positions[1], reorder_positions[2],
                                  reorder_positions[3]));
    dict_level(0, '0, '0);
    command(CMD_COMMIT);
    reorder_phase("4 lanes", 0, 4, wide);

    // enabled again with another lane count, then with another first lane, without a commit
    reorder_group_write(0, 2, 1'b0);
    reorder_group_write(0, 2, 1'b1);
    reorder_phase("2 lanes", 0, 2, narrow);
    reorder_group_write(2, 2, 1'b0);
    reorder_group_write(2, 2, 1'b1);
    reorder_phase("2 lanes from lane 2", 2, 2, moved, 2, REORDER_ROUNDS);

    checks++;
    if (model.commit_log.size() != 1) fail($sformatf("test: %0d commits, the case allows one", model.commit_log.size()));
    reorder_check_pulses(REORDER_ROUNDS * 7);
    dict_end(REORDER_ROUNDS * 7);
  endtask

  task automatic run_frontier_dict_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "dict_reenable_order": test_dict_reenable_order();
      default: found = 1'b0;
    endcase
  endtask
