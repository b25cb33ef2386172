  // trigger entries derived from the trigger outputs and the PHY records

  // off unless the test asks for it; Ta is the completion edge of the arm that started the capture
  bit          capture_derived = 1'b0;
  longint      capture_origin = -1;
  int unsigned capture_output = 0;

  typedef struct {
    int unsigned first;
    int unsigned count;
    int unsigned ref_lane;
    bit          locked;
  } derived_group_t;

  task automatic capture_derived_on();
    capture_derived = 1'b1;
    record_seen     = 1'b1;
  endtask

  // frontier after edge t in received bits of the reference lane, whose word boundaries are the
  // aligned ones, or -1
  function automatic longint derived_frontier(input derived_group_t group, input longint t);
    longint front = phy_range_front(group.first, group.count, t);
    longint r;
    if (front <= 0) return -1;
    r = phy.forced_lanes[group.ref_lane].rx_of(front - 1);
    return (r < 0) ? -1 : r + 1;
  endfunction

  // trigger entry rule of one pulse: the cycle from which the entry is taken, whether the
  // trigger lies beyond the word of its cycle, and the reference-lane word that holds its UI
  function automatic bit derived_entry(input derived_group_t group, input pho_ref_top::trigger_t pulse,
                                       output longint from, output bit beyond, output bit delivered,
                                       output int unsigned phase, output longint word);
    longint now = derived_frontier(group, pulse.cycle);
    longint earlier = derived_frontier(group, pulse.cycle - 1);
    from      = pulse.cycle;
    beyond    = 1'b0;
    delivered = 1'b0;
    phase     = 0;
    word      = -1;
    if (!group.locked) return 1'b1;
    if (now < 0 || earlier < 0) return 1'b0;
    phase     = int'(now & 31);
    delivered = (now >>> 5) > (earlier >>> 5);

    // offset (phase + max(i, s)) mod 32 falls below the phase exactly when the position is
    // 32 - phase or more, because a delivered word leaves s below 32 - phase
    beyond = delivered && pulse.offset < phase;
    from   = pulse.cycle + longint'(beyond);
    word   = (now >>> 5) - longint'(delivered && !beyond);
    return 1'b1;
  endfunction

  // Every drained segment against the first pulse of the capture output after Ta whose entry
  // lies after the previous segment's last record: its record with the trigger marker, the
  // distance group's word that holds the trigger's UI, and its table row.
  task automatic capture_derived_check(input string what);
    int unsigned beats = (NUM_LANES + 3) / 4 + 1;
    longint unsigned base;
    logic [31:0] data;
    segment_row_t rows[SEGMENT_ROWS];
    derived_group_t groups[NUM_GROUPS];
    int unsigned ended;
    int unsigned total = 0;
    int unsigned next_pulse = 0;
    int unsigned beyond_count = 0;
    longint cycles[$];
    logic [127:0] metas[$];
    longint previous_last;
    longint setup_edge;
    longint done_edge;
    int unsigned first = 0;

    checks++;
    if (capture_origin < 0 || axi_mem.bursts.size() == 0) begin
      fail($sformatf("%s: derived capture check without %0s", what,
                     (capture_origin < 0) ? "the arm edge" : "a drain"));
      return;
    end
    base = axi_mem.bursts[0].addr;

    // groups as the test configured them, with the reference lane and state the block reports
    for (int g = 0; g < NUM_GROUPS; g++) begin
      groups[g].first = group_word[g][7:4];
      groups[g].count = group_word[g][12:8];
      read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h18), data, setup_edge,
               done_edge);
      groups[g].ref_lane = data[19:16];
      groups[g].locked   = group_word[g][0] && data[1:0] == 2'(ALIGN_LOCKED);
    end

    segment_read_check(SEGMENT_STATUS_ADDR, what, data);
    ended = data[5:0];
    for (int unsigned k = 0; k < ended; k++) segment_read_row(k, what, rows[k]);
    for (int unsigned k = 0; k < ended; k++) total += rows[k].entries;
    checks++;
    if (ended == 0 || axi_mem.beat_data.size() != beats * total) begin
      fail($sformatf("%s: %0d ended segments hold %0d entries, %0d beats drained", what, ended, total,
                     axi_mem.beat_data.size()));
      return;
    end

    // metadata of every record
    for (int unsigned r = 0; r < total; r++) begin
      longint unsigned addr = base + pho_ref_capture::BEAT_BYTES * (beats * r + beats - 1);
      logic [127:0] meta = axi_mem.beat_data.exists(addr) ? axi_mem.beat_data[addr] : 'x;
      metas.push_back(meta);
      cycles.push_back(longint'(meta[79:32]) + capture_origin);
    end

    previous_last = capture_origin - 1;
    for (int unsigned k = 0; k < ended; k++) begin
      int unsigned last = first + rows[k].entries - 1;
      pho_ref_top::trigger_t pulse;
      derived_group_t group;
      bit found = 1'b0;
      bit known;
      bit beyond;
      bit delivered;
      int unsigned phase;
      longint from;
      longint word;
      int marker = -1;
      int unsigned markers = 0;
      int holder = -1;

      // the segment's trigger
      while (next_pulse < seen.size() && !found) begin
        pulse = seen[next_pulse++];
        if (pulse.out != capture_output || pulse.cycle < capture_origin) continue;
        group = groups[pulse.group];
        known = derived_entry(group, pulse, from, beyond, delivered, phase, word);
        if (!known) begin
          fail($sformatf("%s: no PHY record places the trigger of cycle %0d on group %0d", what, pulse.cycle,
                         pulse.group));
          return;
        end
        if (from > previous_last) found = 1'b1;
      end
      checks++;
      if (!found) begin
        fail($sformatf("%s: segment %0d has no trigger pulse after cycle %0d", what, k, previous_last));
        return;
      end
      if (beyond) beyond_count++;

      // the marked record
      for (int unsigned r = first; r <= last; r++) begin
        if (metas[r][31] === 1'b1) begin
          markers++;
          marker = int'(r);
        end
      end
      checks++;
      if (markers != 1) begin
        fail($sformatf("%s: segment %0d has %0d trigger records", what, k, markers));
        return;
      end
      checks++;
      if (cycles[marker] < from || (marker > int'(first) && cycles[marker-1] >= from) ||
          (delivered && !beyond && cycles[marker] != pulse.cycle)) begin
        fail($sformatf({"%s: segment %0d, trigger of cycle %0d at offset %0d on group %0d (phase %0d, word %0s, ",
                        "%0s): marked record of cycle %0d, the one before of cycle %0d, entry due from cycle %0d"},
                       what, k, pulse.cycle, pulse.offset, pulse.group, phase, delivered ? "delivered" : "none",
                       beyond ? "beyond it" : "within", cycles[marker],
                       (marker > int'(first)) ? cycles[marker-1] : -1, from));
      end

      // the first word of the distance group from the marked record on holds the trigger's UI
      if (group.locked) begin
        longint ui = phy.forced_lanes[group.ref_lane].tx_of(32 * word + 31);
        longint due = phy_range_sampled(group.first, group.count, ui);
        for (int r = marker; r <= int'(last) && holder < 0; r++) if (metas[r][16+pulse.group] === 1'b1) holder = r;
        checks++;
        if (holder < 0 || cycles[holder] != due) begin
          fail($sformatf("%s: segment %0d, trigger of cycle %0d: group %0d word %0d due in cycle %0d, first record with it from the marker is of cycle %0d",
                         what, k, pulse.cycle, pulse.group, word, due, (holder < 0) ? -1 : cycles[holder]));
        end else begin
          int unsigned lane = group.ref_lane;
          longint unsigned addr = base + pho_ref_capture::BEAT_BYTES * (beats * holder + lane / 4);
          logic [127:0] lanes = axi_mem.beat_data.exists(addr) ? axi_mem.beat_data[addr] : 'x;
          checks++;
          if (lanes[32*(lane%4)+:32] !== phy.lanes[lane].word_data[word]) begin
            fail($sformatf("%s: segment %0d, record of cycle %0d holds %08h on lane %0d, its word %0d is %08h", what,
                           k, cycles[holder], lanes[32*(lane%4)+:32], lane, word, phy.lanes[lane].word_data[word]));
          end
        end
      end

      // the table row names the pulse
      checks++;
      if (rows[k].offset != pulse.offset || rows[k].group != pulse.group ||
          rows[k].timestamp != (pulse.timestamp & 48'hFFFF_FFFF_FFFF)) begin
        fail($sformatf("%s: segment %0d row offset %0d timestamp %0d group %0d, its trigger of cycle %0d has %0d %0d %0d",
                       what, k, rows[k].offset, rows[k].timestamp, rows[k].group, pulse.cycle, pulse.offset,
                       pulse.timestamp, pulse.group));
      end
      previous_last = cycles[last];
      first += rows[k].entries;
    end
    $display("%s: %0d segments derived from their pulses, %0d triggers beyond their word", what, ended, beyond_count);
  endtask
