  // chained matcher pairs: the even matcher is the head, the odd one the tail

  task automatic chain_config(input int unsigned m, input int unsigned length, input bit not_equal,
                              input bit chain);
    write_reg(16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * m + 'h10),
              pho_ref_top::pack_match(length, not_equal, chain));
  endtask

  // the tail's length field is ignored while chained, so it gets a stray value, and the head's
  // reserved bit 12 is written to show that it is ignored
  task automatic chain_lane_pair(input int unsigned tail, input logic [63:0] head_pattern,
                                 input logic [63:0] head_mask, input int unsigned head_length,
                                 input logic [63:0] tail_pattern, input logic [63:0] tail_mask,
                                 input bit not_equal);
    set_matcher(tail - 1, head_pattern, head_mask, head_length, !not_equal);
    chain_config(tail - 1, head_length, !not_equal, 1'b1);
    set_matcher(tail, tail_pattern, tail_mask, 8 + $urandom_range(50), not_equal);
    chain_config(tail, 8 + $urandom_range(50), not_equal, 1'b1);
  endtask

  task automatic chain_group_pair(input int unsigned tail, input logic [63:0] head_pattern,
                                  input logic [63:0] head_mask, input int unsigned head_length,
                                  input logic [63:0] tail_pattern, input logic [63:0] tail_mask,
                                  input bit not_equal, input int unsigned g);
    logic [15:0] base = 16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * tail);
    set_group_matcher(tail - 1, head_pattern, head_mask, head_length, !not_equal, (g + 1) % NUM_GROUPS);
    write_reg(16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * (tail - 1) + pho_ref_group::REG_MATCH_CONFIG),
              pho_ref_group::pack_config(head_length, !not_equal, (g + 1) % NUM_GROUPS, 1'b1));
    set_group_matcher(tail, tail_pattern, tail_mask, 8, not_equal, g);
    write_reg(base + 16'h10, pho_ref_group::pack_config(8 + $urandom_range(50), not_equal, g, 1'b1));
  endtask

  // pair window, earliest bit in bit 0: the head's bits, then the tail's 64
  function automatic logic [127:0] chain_window(input logic [63:0] head_pattern, input int unsigned head_bits,
                                                input logic [63:0] tail_pattern);
    logic [127:0] window = 128'(head_pattern & pho_ref_match::length_mask(head_bits));
    return window | (128'(tail_pattern) << head_bits);
  endfunction

  // up to 128 bits on one lane of a locked group, the last at an aligned offset
  function automatic longint chain_inject(input int unsigned g, input int unsigned lane,
                                          input logic [127:0] bits, input int unsigned length,
                                          input int unsigned end_offset, input int unsigned tail = 0);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned count = model.align.cfg[g].lane_count;
    longint last_ui = phy.future_ui(first, count, model.align.byte_phase[g], end_offset,
                                    96 + length, length, 1 + tail);
    chain_force(lane, last_ui - (length - 1), bits, length);
    return last_ui;
  endfunction

  function automatic void chain_force(input int unsigned lane, input longint start, input logic [127:0] bits,
                                      input int unsigned length);
    phy.force_range(lane, 1, start, bits[63:0], (length > 64) ? 64 : length);
    if (length > 64) phy.force_range(lane, 1, start + 64, bits[127:64], length - 64);
  endfunction

  // up to 16 bytes in a group's stream, the last one byte `last_byte` of a coming word
  function automatic longint chain_inject_stream(input int unsigned g, input logic [127:0] bits,
                                                 input int unsigned bytes, input int unsigned last_byte,
                                                 input int unsigned ahead = 200);
    int unsigned count = model.align.cfg[g].lane_count;
    int unsigned phase = model.align.byte_phase[g];
    int unsigned first = model.align.cfg[g].first_lane;
    longint zero_ui;
    bit taken = 1'b1;
    for (int unsigned tries = 0; taken && tries < 64; tries++) begin
      zero_ui = phy.future_ui(first, count, phase, (phase + 7) % 8, ahead + 32 * tries, 160, 40);
      taken = 1'b0;
      for (int unsigned b = 0; b < bytes; b++) begin
        int unsigned lane;
        longint end_ui = stream_byte_ui(g, int'(last_byte) - int'(bytes) + 1 + int'(b), zero_ui, lane);
        for (int k = 0; k < 8; k++) if (phy.forced_lanes[lane].is_forced(end_ui - k)) taken = 1'b1;
      end
    end
    checks++;
    if (taken) fail($sformatf("group %0d: no free word for a %0d-byte window", g, bytes));
    for (int unsigned b = 0; b < bytes; b++) begin
      int unsigned lane;
      longint end_ui = stream_byte_ui(g, int'(last_byte) - int'(bytes) + 1 + int'(b), zero_ui, lane);
      phy.forced_lanes[lane].force_bits(end_ui - 7, 64'(bits[8 * b +: 8]), 8);
    end
    return zero_ui;
  endfunction

  // MATCH_CONFIG of lane and group matchers reads back its chain bit on odd matchers only
  task automatic chain_check_config(input int unsigned m, input bit group_matcher);
    logic [31:0] data;
    logic [31:0] want;
    longint setup_edge;
    longint done_edge;
    logic [15:0] addr;
    if (group_matcher) begin
      addr = 16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m + pho_ref_group::REG_MATCH_CONFIG);
      want = model.group.read_setup(addr);
    end else begin
      addr = 16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * m + 'h10);
      want = pho_ref_top::pack_match(model.match.shadow[m].length, model.match.shadow[m].not_equal,
                                     model.match.shadow[m].chain);
    end
    read_reg(addr, data, setup_edge, done_edge);
    checks++;
    if (data !== want) fail($sformatf("MATCH_CONFIG at %04h reads %08h, expected %08h", addr, data, want));
  endtask

  // group 0 on lanes 0 to 2 with valid gaps
  task automatic chain_lane_setup(input int unsigned rate);
    int unsigned skews[] = '{40, 0, 90};
    phy_group(0, 3, skews, rate, 10, 1600, 24);
    apply_reset(4);
    for (int l = 0; l < 3; l++) set_lane(l, l == 1, l == 2, 0);
    set_group(0, 0, 3, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
  endtask

  // 128-, 65- and 100-bit lane patterns over five words with valid gaps, at every offset
  task automatic test_chain_lane_offsets();
    logic [63:0] head[3];
    logic [63:0] tail[3];
    logic [63:0] head_mask[3] = '{'1, 64'h1, 64'hFFFF_FFFF_F0F0_FFFF};
    logic [63:0] tail_mask[3] = '{'1, '1, 64'hFFFF_0FFF_FFFF_FFFF};
    int unsigned lengths[3] = '{64, 0, 36};
    int unsigned head_bits[3] = '{64, 1, 36};
    int unsigned tails[3] = '{5, 11, 1};
    int unsigned lanes[3] = '{1, 2, 0};
    logic [31:0] select[4];
    longint unsigned prior[3];
    bit offsets_seen[3][32];
    chain_lane_setup(70);
    foreach (head[p]) begin
      head[p] = {$urandom(), $urandom()};
      tail[p] = {$urandom(), $urandom()};
      chain_lane_pair(tails[p], head[p], head_mask[p], lengths[p], tail[p], tail_mask[p], 1'b0);
    end
    set_matcher(2, tail[2], '1, 64, 1'b0);
    for (int m = 0; m < 12; m++) chain_check_config(m, 1'b0);
    select[0] = select_lane(5);
    select[1] = select_lane(11);
    select[2] = select_lane(1);
    select[3] = select_lane(4);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);

    for (int o = 0; o < 32; o++) begin
      foreach (head[p]) begin
        int unsigned length = 64 + head_bits[p];
        longint hits_before = model.completion_log.size();
        prior[p] = model.hit_count[tails[p]];
        void'(chain_inject(0, lanes[p], chain_window(head[p], head_bits[p], tail[p]), length, o));
        wait_cycles(30 + $urandom_range(8));
        checks++;
        if (model.hit_count[tails[p]] != prior[p] + 1) begin
          fail($sformatf("model: pair of tail %0d hit %0d times at offset %0d", tails[p],
                         model.hit_count[tails[p]] - prior[p], o));
        end
        for (int i = hits_before; i < model.completion_log.size(); i++) begin
          if (model.completion_log[i].offset == o) offsets_seen[p][o] = 1'b1;
        end
      end
    end

    foreach (head[p]) begin
      int unsigned missing = 0;
      for (int o = 0; o < 32; o++) if (!offsets_seen[p][o]) missing++;
      checks++;
      if (missing != 0) fail($sformatf("model: pair of tail %0d completed at %0d of 32 offsets", tails[p], 32 - missing));
      checks++;
      if (model.hit_count[tails[p] - 1] != 0) fail($sformatf("model: head %0d counted %0d hits", tails[p] - 1,
                                                             model.hit_count[tails[p] - 1]));
    end
    final_checks(96);
  endtask

  // chained group pairs at every byte phase; head lengths 64, 8, 29 (24 bits) and 0 (8 bits)
  task automatic test_chain_group_phases(input int unsigned sizes[$], input int unsigned rounds);
    int unsigned groups;
    int unsigned head_lengths[4] = '{64, 8, 29, 0};
    logic [63:0] head[4];
    logic [63:0] tail[4];
    logic [31:0] select[4];
    bit covered[NUM_GROUPS][32];
    group_ranges_of(sizes);
    groups = group_ranges.size();
    for (int g = 0; g < int'(groups); g++) group_phy(g, 80 + 5 * g, 10, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) set_lane(l, l[0], l[1], 0);
    set_never_matcher();
    for (int p = 0; p < 4; p++) begin
      head[p] = {$urandom(), $urandom()};
      tail[p] = {$urandom(), $urandom()};
      chain_group_pair(2 * p + 1, head[p], '1, head_lengths[p], tail[p], '1, 1'b0, p % groups);
    end
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) chain_check_config(m, 1'b1);
    for (int s = 0; s < 4; s++) select[s] = select_group(2 * s + 1);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);

    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned phases[NUM_GROUPS];
      for (int g = 0; g < int'(groups); g++) enable_group(g, 1'b0);
      for (int g = 0; g < int'(groups); g++) begin
        phases[g] = (round + 8 * g) % 32;
        lock_at_phase(g, phases[g], 1'b1);
      end
      set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, round % groups);
      if (round == 0) command(CMD_COMMIT | CMD_ARM);
      else command(CMD_COMMIT);
      for (int g = 0; g < int'(groups); g++) wait_locked(g, 800);
      for (int g = 0; g < int'(groups); g++) begin
        check_phase(g, phases[g]);
        covered[g][model.align.byte_phase[g]] = 1'b1;
      end

      for (int shot = 0; shot < 2; shot++) begin
        longint unsigned prior[4];
        wait_cycles(8);
        for (int p = 0; p < 4; p++) begin
          int unsigned g = p % groups;
          int unsigned head_bytes = pho_ref_group::length_bytes(head_lengths[p]);
          prior[p] = model.group.total_byte_hits[2 * p + 1];
          void'(chain_inject_stream(g, chain_window(head[p], 8 * head_bytes, tail[p]), 8 + head_bytes,
                                    $urandom_range(4 * group_ranges[g].count - 1), 200 + 160 * p));
        end
        wait_cycles(50);
        for (int p = 0; p < 4; p++) begin
          checks++;
          if (model.group.total_byte_hits[2 * p + 1] != prior[p] + 1) begin
            fail($sformatf("model: group pair of tail %0d hit %0d times in round %0d", 2 * p + 1,
                           model.group.total_byte_hits[2 * p + 1] - prior[p], round));
          end
          checks++;
          if (model.group.total_byte_hits[2 * p] != 0) fail($sformatf("model: group head %0d hit", 2 * p));
        end
      end
      if (round % 8 == 7) check_counters($sformatf("round %0d", round));
    end

    for (int g = 0; g < int'(groups); g++) begin
      int unsigned missing = 0;
      for (int p = 0; p < 32; p++) if (!covered[g][p]) missing++;
      checks++;
      if (rounds >= 32 && missing != 0) fail($sformatf("group %0d of %0d lanes missed %0d byte phases", g,
                                                       group_ranges[g].count, missing));
    end
    final_checks(rounds);
  endtask

  // not-equal pairs: the head's own mode is ignored, an equal window leaves a hole, a pair
  // with both masks empty never hits, and a head mask alone is enough
  task automatic test_chain_not_equal();
    logic [63:0] head = {$urandom(), $urandom()};
    logic [63:0] tail = {$urandom(), $urandom()};
    logic [63:0] group_head = {$urandom(), $urandom()};
    logic [63:0] group_tail = {$urandom(), $urandom()};
    logic [31:0] select[4];
    int unsigned sizes[$] = '{2};
    int unsigned holes = 0;
    group_ranges_of(sizes);
    group_phy(0, 75, 10, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < 2; l++) set_lane(l, l == 1, 1'b0, 0);
    set_never_matcher();
    lock_at_phase(0, 13, 1'b1);

    chain_lane_pair(1, head, '1, 40, tail, '1, 1'b1);
    chain_lane_pair(3, '0, '0, 64, '0, '0, 1'b1);
    chain_lane_pair(5, head, 64'h8, 12, tail, '0, 1'b1);
    chain_lane_pair(7, head, 64'hF0, 8, tail, 64'hFFFF_0000_0000_0000, 1'b0);
    chain_group_pair(1, group_head, '1, 40, group_tail, '1, 1'b1, 0);
    chain_group_pair(3, '0, '0, 64, '0, '0, 1'b1, 0);

    // level 0 completes on the lowest hole-free offset of each word
    select[0] = select_lane(1);
    select[1] = select_lane(3);
    select[2] = select_group(3);
    select[3] = select_lane(0);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    select[0] = select_group(1);
    select[1] = select_lane(5);
    select[2] = select_lane(7);
    select[3] = select_group(2);
    set_level(1, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);

    for (int shot = 0; shot < 24; shot++) begin
      longint unsigned prior = model.hit_count[1];
      longint words_before = model.align.word_count[0];
      void'(chain_inject(0, 0, chain_window(head, 40, tail), 104, (shot < 12) ? 0 : $urandom_range(31)));
      if (shot % 4 == 3) begin
        void'(chain_inject_stream(0, chain_window(group_head, 40, group_tail), 13, $urandom_range(7), 360));
      end
      wait_cycles(30);
      if (model.hit_count[1] - prior < 32 * (model.align.word_count[0] - words_before)) holes++;
      if (shot == 11) begin
        set_seq(1, 1'b1);
        command(CMD_COMMIT);
      end
    end
    checks++;
    if (holes < 24) fail($sformatf("model: only %0d of 24 equal windows left a hole in the not-equal pair", holes));
    checks++;
    if (model.hit_count[3] != 0 || model.group.total_byte_hits[3] != 0) fail("model: a pair with empty masks hit");
    checks++;
    if (model.hit_count[5] == 0) fail("model: a not-equal pair with a head mask alone never hit");
    final_checks(40);
  endtask

  // chain set and cleared by commits while windows arrive, with one commit inside a window and
  // one in the cycle of a chained hit
  task automatic test_chain_commit();
    logic [63:0] head = {$urandom(), $urandom()};
    logic [63:0] tail = {$urandom(), $urandom()};
    logic [31:0] select[4];
    bit chain = 1'b1;
    int unsigned in_window = 0;
    int unsigned on_hit = 0;
    int unsigned tries = 0;
    chain_lane_setup(75);
    chain_lane_pair(5, head, '1, 64, tail, '1, 1'b0);
    set_matcher(4, head, '1, 64, 1'b0);
    chain_config(5, 64, 1'b0, 1'b1);
    select[0] = select_lane(5);
    select[1] = select_lane(4);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);

    while ((in_window < 3 || on_hit < 3) && tries < 120) begin
      longint last_ui;
      longint done_edge;
      longint base;
      int unsigned lead = $urandom_range(5);
      tries++;
      chain = !chain;
      chain_config(5, 64, 1'b0, chain);
      wait_cycles(2);
      last_ui = chain_inject(0, 1, chain_window(head, 64, tail), 128, $urandom_range(31));

      // the commit is sent when the aligned stream is a few words short of the window's end
      while (model.align.word_index[0] < 0 || !model.align.align[0].word_valid ||
             phy.lanes[model.align.ref_lane[0]].word_tx_first[model.align.word_index[0]] + 31 + 32 * lead < last_ui) begin
        @(posedge clk);
      end
      write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, done_edge);
      if (model.align.align[0].word_valid) begin
        base = phy.lanes[model.align.ref_lane[0]].word_tx_first[model.align.word_index[0]];
        if (base + 31 >= last_ui - 127 && base + 31 < last_ui) in_window++;
      end
      if (model.match.active[5].chain && model.match.hit[5] != '0) on_hit++;
      wait_cycles(30);
    end
    $display("%0d commits, %0d inside a window, %0d in the cycle of a chained hit", tries, in_window, on_hit);
    checks++;
    if (in_window == 0) fail("no commit landed inside a window");
    checks++;
    if (on_hit == 0) fail("no commit landed in the cycle of a chained hit");
    final_checks(20);
  endtask

  // a not-equal pair hits first once 64 + Lh bits follow the group's first word, also when the
  // group is lost and realigned while a window is on the lanes
  task automatic test_chain_realign();
    int unsigned tails[2] = '{1, 5};
    int unsigned first_bit[2] = '{64, 127};
    int unsigned first_hits[2] = '{0, 0};
    logic [31:0] select[4];
    logic [63:0] head = {$urandom(), $urandom()};
    logic [63:0] tail = {$urandom(), $urandom()};
    chain_lane_setup(80);
    chain_lane_pair(1, '0, 64'h1, 0, '0, '1, 1'b1);
    chain_lane_pair(5, '0, '1, 64, '0, '1, 1'b1);
    chain_lane_pair(9, head, '1, 64, tail, '1, 1'b0);
    select[0] = select_lane(1);
    select[1] = select_lane(9);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);

    for (int round = 0; round < 8; round++) begin
      longint words = -1;
      bit found[2] = '{1'b0, 1'b0};
      int unsigned waited = 0;

      // the first trigger after a lock comes from the pair of this round
      select[0] = select_lane(tails[round % 2]);
      set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
      command(CMD_COMMIT);
      wait_cycles(20 + $urandom_range(30));
      void'(chain_inject(0, 2, chain_window(head, 64, tail), 128, $urandom_range(31)));
      wait_cycles(2 + $urandom_range(3));
      if (round % 3 == 0) phy.lanes[2].slip(round[1]);
      else if (round % 3 == 1) realign_group(0);
      else begin
        enable_group(0, 1'b0);
        enable_group(0, 1'b1);
      end

      // stream bit of the first hit of each pair after the next first word
      while (!(found[0] && found[1]) && waited < 2000) begin
        @(negedge clk);
        waited++;
        if (model.align.align[0].first_word) words = 0;
        else if (words >= 0 && model.align.align[0].word_valid) words++;
        if (words < 0) continue;
        for (int p = 0; p < 2; p++) begin
          int o = -1;
          if (found[p] || model.lane_hit[tails[p]] == '0) continue;
          for (int k = 31; k >= 0; k--) if (model.lane_hit[tails[p]][k]) o = k;
          found[p] = 1'b1;
          checks++;
          if (32 * words + o != first_bit[p]) begin
            fail($sformatf("model: pair of tail %0d hit first at bit %0d after the first word, expected %0d",
                           tails[p], 32 * words + o, first_bit[p]));
          end else first_hits[p]++;
        end
      end
      checks++;
      if (!(found[0] && found[1])) fail($sformatf("round %0d: no relock with both pairs hitting", round));
    end
    $display("first windows of 65 and 128 bits after %0d and %0d locks", first_hits[0], first_hits[1]);
    final_checks(8);
  endtask

  // minimum distance from the span of a chained pair: 128 and 65 UI, met to the UI and missed by one
  task automatic test_chain_span();
    logic [63:0] head = {$urandom(), $urandom()};
    logic [63:0] tail = {$urandom(), $urandom()};
    logic [63:0] short_head = {$urandom(), $urandom()};
    logic [63:0] short_tail = {$urandom(), $urandom()};
    logic [63:0] start = {$urandom(), $urandom()};
    int unsigned met[2] = '{0, 0};
    int unsigned missed[2] = '{0, 0};
    chain_lane_setup(75);
    set_matcher(0, start, '1, 64, 1'b0);
    chain_lane_pair(5, head, '1, 64, tail, '1, 1'b0);
    chain_lane_pair(11, short_head, 64'h1, 1, short_tail, '1, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_simple_level(1, 5, 1, 0, 400, 0, 0);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);

    for (int round = 0; round < 24; round++) begin
      int unsigned pair = round / 12;
      int unsigned span = pair ? 65 : 128;
      int unsigned lane = pair ? 2 : 1;
      logic [127:0] window = pair ? chain_window(short_head, 1, short_tail) : chain_window(head, 64, tail);
      bit miss = round % 2 == 1;
      int unsigned prior = model.completion_log.size();
      bit done = 1'b0;
      longint last_ui;
      if (round == 12) begin
        set_simple_level(1, 11, 1, 0, 400, 0, 0);
        command(CMD_COMMIT);
        wait_cycles(30);
      end
      last_ui = inject(0, 0, 1, start, 64, $urandom_range(31), 160);
      chain_force(lane, last_ui + span - miss - (span - 1), window, span);
      wait_cycles(60);
      for (int i = prior; i < model.completion_log.size(); i++) if (model.completion_log[i].level == 1) done = 1'b1;
      checks++;
      if (done == miss) begin
        fail($sformatf("model: %0d-bit pair at distance %0d %s", span, span - miss,
                       done ? "completed level 1" : "did not complete level 1"));
      end else if (miss) missed[pair]++;
      else met[pair]++;
    end
    $display("span 128: %0d met, %0d missed by one; span 65: %0d met, %0d missed by one", met[0], missed[0],
             met[1], missed[1]);
    final_checks(24);
  endtask

  task automatic run_chain_test(input string name, output bit found);
    int unsigned sizes_small[$] = '{1, 2, 3};
    int unsigned sizes_two[$] = '{2, 2};
    int unsigned sizes_whole[$] = '{NUM_LANES};
    if (NUM_LANES < 16) sizes_small = '{1, 3};
    found = 1'b1;
    case (name)
      "chain_lane_offsets": test_chain_lane_offsets();
      "chain_group_small": test_chain_group_phases(sizes_small, 32);
      "chain_group_two": test_chain_group_phases(sizes_two, 32);
      "chain_group_whole": test_chain_group_phases(sizes_whole, 32);
      "chain_not_equal": test_chain_not_equal();
      "chain_commit": test_chain_commit();
      "chain_realign": test_chain_realign();
      "chain_span": test_chain_span();
      default: found = 1'b0;
    endcase
  endtask

  // chained pairs in the random setups: a share of the odd matchers, +chain_percent (25 unless set)
  function automatic int unsigned chain_share();
    int unsigned percent;
    if ($value$plusargs("chain_percent=%d", percent)) return percent;
    return 25;
  endfunction

  // the head of a pair must not be a level's first selector, since a chained head never hits
  function automatic bit chain_draw(input int unsigned m);
    if (m % 2 == 0 || $urandom_range(99) >= chain_share()) return 1'b0;
    foreach (level_matcher[l]) if (level_matcher[l] == int'(m - 1)) return 1'b0;
    return 1'b1;
  endfunction

  // both halves of a random pair; the tail always compares a few bits, so the pair can hit
  task automatic chain_random_pair(input int unsigned tail);
    int unsigned length = $urandom_range(127);
    int unsigned head_bits = pho_ref_match::head_length(length);
    logic [63:0] head_pattern = {$urandom(), $urandom()};
    logic [63:0] tail_pattern = {$urandom(), $urandom()};
    logic [63:0] head_mask = '0;
    logic [63:0] tail_mask = '0;
    bit not_equal = $urandom_range(9) == 0;
    if ($urandom_range(9) == 0) begin
      head_mask = pho_ref_match::length_mask(head_bits);
      tail_mask = '1;
      not_equal = 1'b1;
    end else begin
      for (int i = 0; i < $urandom_range(3); i++) head_mask[$urandom_range(head_bits - 1)] = 1'b1;
      for (int i = 0; i < 3 + $urandom_range(2); i++) tail_mask[$urandom_range(63)] = 1'b1;
    end
    set_matcher(tail - 1, head_pattern, head_mask, length, $urandom_range(1));
    set_matcher(tail, tail_pattern, tail_mask, $urandom_range(127), not_equal);
    chain_config(tail, $urandom_range(127), not_equal, 1'b1);
    matcher_live[tail - 1]    = 1'b0;
    matcher_live[tail]        = 1'b1;
    matcher_setting[tail - 1] = '{pattern: head_pattern, mask: head_mask, length: head_bits, not_equal: 1'b0};
    matcher_setting[tail]     = '{pattern: tail_pattern, mask: tail_mask, length: 64, not_equal: not_equal};
  endtask

  // a window that the pair of tail m hits, earliest bit in bit 0, and its length
  function automatic logic [127:0] chain_random_window(input int unsigned tail, output int unsigned length);
    random_setting_t head = matcher_setting[tail - 1];
    random_setting_t pair = matcher_setting[tail];
    logic [127:0] window = chain_window(head.pattern, head.length, pair.pattern);
    logic [127:0] used = chain_window(head.mask, head.length, pair.mask);
    length = 64 + head.length;
    if (pair.not_equal) begin
      for (int k = 0; k < int'(length); k++) begin
        if (used[k]) begin
          window[k] = ~window[k];
          break;
        end
      end
    end
    return window;
  endfunction

  function automatic bit chain_tail_drawn(input int unsigned m);
    return m % 2 == 1 && model.match.shadow[m].chain && matcher_setting.exists(m - 1);
  endfunction
