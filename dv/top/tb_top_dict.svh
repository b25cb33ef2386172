  // dictionary access
  localparam logic [10:0] DICT_ID_ALL = 11'h7FF;
  localparam int unsigned DICT_CHAIN = 24;
  localparam int unsigned DICT_ROUNDS = (DICT_CHAIN + 1 + 3) / 4;
  localparam int unsigned DICT_WORDS = 260;
  localparam int unsigned DICT_RESET_CHAIN = 30;
  localparam int unsigned DICT_FILL = 205;

  logic [31:0] dict_last_status;

  function automatic logic [31:0] dict_positions(input int unsigned p0, input int unsigned p1,
                                                 input int unsigned p2, input int unsigned p3);
    return {2'b00, 6'(p3), 2'b00, 6'(p2), 2'b00, 6'(p1), 2'b00, 6'(p0)};
  endfunction

  function automatic logic [31:0] select_dict(input logic [10:0] id, input logic [10:0] mask);
    pho_selector_cfg_t selector = '0;
    selector.kind         = SEL_DICT;
    selector.dict_id      = id;
    selector.dict_id_mask = mask;
    return pho_ref_top::pack_selector(selector);
  endfunction

  task automatic dict_status(output logic [31:0] data);
    longint setup_edge;
    longint done_edge;
    string message;
    read_reg(pho_ref_dict::REG_STATUS, data, setup_edge, done_edge);
    dict_last_status = data;
    message = model.dict.observe_status(data, setup_edge, done_edge);
    checks++;
    if (message != "") fail($sformatf("dictionary status: %s", message));
  endtask

  task automatic dict_wait_idle(input int unsigned limit = 1000);
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      dict_status(data);
      polls++;
    end while (data[0] === 1'b1 && polls < limit);
    if (data[0] !== 1'b0) fail($sformatf("dictionary busy after %0d status reads", polls));
  endtask

  task automatic dict_load(input int unsigned table_index, input logic [63:0] pattern,
                           input logic [10:0] id);
    write_reg(pho_ref_dict::REG_TABLE, table_index);
    write_reg(pho_ref_dict::REG_PATTERN_LO, pattern[31:0]);
    write_reg(pho_ref_dict::REG_PATTERN_HI, pattern[63:32]);
    write_reg(pho_ref_dict::REG_ID, {21'd0, id});
  endtask

  // one command run to its end; the status read checks result and moves against the model
  task automatic dict_run(input int unsigned op, input int unsigned table_index,
                          input logic [63:0] pattern, input logic [10:0] id);
    dict_load(table_index, pattern, id);
    write_reg(pho_ref_dict::REG_COMMAND, op);
    dict_wait_idle();
  endtask

  task automatic dict_expect_result(input string what, input int unsigned result,
                                    input int unsigned moves);
    checks++;
    if (model.dict.last_result != result || model.dict.last_moves != moves) begin
      fail($sformatf("model: %s gave result %0d moves %0d, the case needs result %0d moves %0d", what,
                     model.dict.last_result, model.dict.last_moves, result, moves));
    end
  endtask

  task automatic dict_search(input int unsigned g, input logic [31:0] positions);
    write_reg(pho_ref_dict::REG_SEARCH, g);
    write_reg(pho_ref_dict::REG_POSITION, positions);
  endtask

  // level 0 completes at the first dictionary hit of each word whose ID matches
  task automatic dict_level(input int unsigned g, input logic [10:0] id, input logic [10:0] mask);
    logic [31:0] select[4];
    select[0] = select_dict(id, mask);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(0, select, 16'hAAAA, 1, 0, 0, 0, 0, g);
  endtask

  task automatic dict_check_counters(input string when);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    for (int k = 0; k < NUM_DICT_PORTS; k++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(16'(pho_ref_dict::REG_HIT_COUNT + 4 * k), data, setup_edge, done_edge);
      low  = model.dict.count_at(k, setup_edge - 12, 1'b0);
      high = model.dict.count_at(k, done_edge - 12, 1'b1);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: dictionary port %0d hit counter reads %0d, model %0d to %0d", when, k, data,
                       low, high));
      end
    end
  endtask

  // group setup for the dictionary tests, marker monitor off unless asked for
  task automatic dict_group(input int unsigned g, input int unsigned first, input int unsigned lanes,
                            input int unsigned period, input bit auto_realign);
    for (int unsigned l = first; l < first + lanes; l++) set_lane(l, l[0], l[1], 0);
    set_group(g, first, lanes, 64, period, auto_realign);
    enable_group(g, 1'b1);
  endtask

  task automatic dict_begin();
    model.dict.log_enable = 1'b1;
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    dict_wait_idle();
  endtask

  // stream placement

  // tx UI of aligned bit 0 of word n of group g, from the record of its reference lane
  function automatic longint dict_word_ui(input int unsigned g, input longint n);
    int unsigned ref_lane = model.align.ref_lane[g];
    int last = phy.lanes[ref_lane].words() - 1;
    return phy.lanes[ref_lane].word_tx_first[last] + 32 * (n - last);
  endfunction

  // first word at least `ahead` words past the transmitter
  function automatic longint dict_next_word(input int unsigned g, input int unsigned ahead);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned lanes = model.align.cfg[g].lane_count;
    longint front = phy.tx_front(first, lanes);
    longint n = model.align.next_word[g];
    while (dict_word_ui(g, n) < front + 96 + 32 * ahead) n++;
    return n;
  endfunction

  // the same with no marker near `span` words
  function automatic longint dict_future_word(input int unsigned g, input int unsigned ahead,
                                              input int unsigned span);
    int unsigned first = model.align.cfg[g].first_lane;
    longint n = dict_next_word(g, ahead);
    int unsigned k;
    forever begin
      bit clear = 1'b1;
      for (longint u = dict_word_ui(g, n) - 96; u < dict_word_ui(g, n + span) + 8; u++) begin
        if (phy.lanes[first].is_marker_ui(u, k)) clear = 1'b0;
      end
      if (clear) return n;
      n++;
    end
  endfunction

  // byte idx of the stream, counted from byte 0 of the word starting at word_ui
  function automatic void dict_force_byte(input int unsigned g, input longint word_ui,
                                          input longint idx, input logic [7:0] value,
                                          input bit skip_markers = 1'b0);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned lanes = model.align.cfg[g].lane_count;
    int unsigned last_end = (model.align.byte_phase[g] + 7) % 8;
    longint lane_byte = pho_ref_align::floor_div(idx, lanes);
    int unsigned lane = first + int'(idx - lane_byte * lanes);
    longint last_ui = word_ui + last_end + 8 * lane_byte;
    int unsigned k;
    if (last_ui - 7 < phy.lanes[lane].tx_position()) begin
      fail($sformatf("stream byte at UI %0d forced after lane %0d sent it", last_ui - 7, lane));
    end
    for (int b = 0; b < 8; b++) begin
      if (skip_markers && phy.lanes[first].is_marker_ui(last_ui - 7 + b, k)) continue;
      phy.forced_lanes[lane].force_bits(last_ui - 7 + b, 64'(value[b]), 1);
    end
  endfunction

  // a window of `bytes` bytes ending with byte last_idx, byte 0 of the pattern the earliest
  function automatic void dict_force_window(input int unsigned g, input longint word_ui,
                                            input longint last_idx, input logic [63:0] pattern,
                                            input int unsigned bytes, input bit skip_markers = 1'b0);
    for (int unsigned c = 0; c < bytes; c++) begin
      dict_force_byte(g, word_ui, last_idx - bytes + 1 + c, pattern[8*c+:8], skip_markers);
    end
  endfunction

  // the model's lookups of one port since a cycle whose last `bytes` bytes equal pattern
  function automatic int unsigned dict_expect(input string what, input int unsigned port,
                                              input logic [63:0] pattern, input int unsigned bytes,
                                              input longint since, input bit hit,
                                              input logic [10:0] id);
    int unsigned found = 0;
    logic [63:0] mask = pho_ref_dict::length_mask(8 * bytes);
    foreach (model.dict.lookup_log[i]) begin
      pho_ref_dict::lookup_t entry = model.dict.lookup_log[i];
      if (entry.cycle < since || entry.port != port) continue;
      if (((entry.window >> (64 - 8 * bytes)) & mask) != (pattern & mask)) continue;
      found++;
      checks++;
      if (!entry.definite || entry.hit != hit || (hit && entry.id != id)) begin
        fail($sformatf("model: %s, port %0d in cycle %0d gives definite %0b hit %0b id %03h, the case needs hit %0b id %03h",
                       what, port, entry.cycle, entry.definite, entry.hit, entry.id, hit, id));
      end
    end
    checks++;
    if (found == 0) fail($sformatf("%s: port %0d never looked up the window", what, port));
    return found;
  endfunction

  // pattern of a table with the given candidate indexes, solved over the linear folds
  function automatic bit dict_solve(input int unsigned table_index, input logic [7:0] index0,
                                    input logic [7:0] index1, input logic [63:0] seed,
                                    output logic [63:0] pattern);
    int unsigned length = pho_ref_dict::table_length(table_index);
    logic [14:0] basis[15];
    logic [63:0] combination[15];
    bit          have[15];
    logic [14:0] need;
    logic [63:0] flips = '0;
    seed &= pho_ref_dict::length_mask(length);
    pattern = seed;
    if (index0[0] != index1[0]) return 1'b0;
    for (int p = 0; p < 15; p++) have[p] = 1'b0;
    for (int unsigned x = 0; x < length; x++) begin
      logic [14:0] column = '0;
      logic [63:0] which = 64'd1 << x;
      column[x%8] = 1'b1;
      if (x >= 1) column[8+(x-1)%7] = 1'b1;
      for (int p = 14; p >= 0; p--) begin
        if (!column[p]) continue;
        if (have[p]) begin
          column ^= basis[p];
          which  ^= combination[p];
        end else begin
          basis[p]       = column;
          combination[p] = which;
          have[p]        = 1'b1;
          break;
        end
      end
    end
    need = {pho_ref_dict::fold7(seed, length), pho_ref_dict::fold8(seed, length)} ^
           {7'((index0 ^ index1) >> 1), index0};
    for (int p = 14; p >= 0; p--) begin
      if (!need[p]) continue;
      if (!have[p]) return 1'b0;
      need  ^= basis[p];
      flips ^= combination[p];
    end
    pattern = seed ^ flips;
    return pho_ref_dict::hash0(pattern, length) == index0 &&
           pho_ref_dict::hash1(pattern, length) == index1;
  endfunction

  function automatic logic [63:0] dict_pattern_at(input int unsigned table_index,
                                                  input logic [7:0] index0, input logic [7:0] index1);
    logic [63:0] pattern;
    if (!dict_solve(table_index, index0, index1, {$urandom(), $urandom()}, pattern)) begin
      fail($sformatf("no pattern of table %0d with indexes %02h and %02h", table_index, index0, index1));
    end
    return pattern;
  endfunction

  // the worked example of the specification and the reach of half 1
  task automatic dict_hash_example();
    bit odd_seen = 1'b0;
    checks++;
    if (pho_ref_dict::fold8(64'h1234, 16) != 8'h26 || pho_ref_dict::fold7(64'h1234, 16) != 7'h08 ||
        pho_ref_dict::hash1(64'h1234, 16) != 8'h36) begin
      fail("model: hashes of 0x1234 differ from the worked example");
    end
    for (int w = 0; w < 4096 && !odd_seen; w++) begin
      if (pho_ref_dict::hash1(64'(w), 16) % 2 == 1) odd_seen = 1'b1;
    end
    checks++;
    if (!odd_seen) fail("model: no 16-bit pattern reaches an odd index of half 1");
  endtask

  // common start: PHY set up before the reset, one group, the dictionary search and level 0
  task automatic dict_start(input int unsigned lanes, input int unsigned rate,
                            input int unsigned jitter, input int unsigned period,
                            input logic [31:0] positions, input logic [10:0] id,
                            input logic [10:0] mask);
    int unsigned skews[] = new[lanes];
    foreach (skews[i]) skews[i] = $urandom_range(120);
    phy_group(0, lanes, skews, rate, jitter, 1600, 24);
    apply_reset(4);
    dict_group(0, 0, lanes, period, 1'b0);
    dict_begin();
    dict_search(0, positions);
    dict_level(0, id, mask);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    wait_cycles(20);
  endtask

  task automatic dict_select(input int unsigned g, input logic [10:0] id, input logic [10:0] mask);
    dict_level(g, id, mask);
    command(CMD_COMMIT);
    wait_cycles(24);
  endtask

  task automatic dict_end(input int unsigned min_triggers);
    wait_cycles(40);
    dict_check_counters("end");
    checks++;
    if (model.dict.ambiguous_relevant != 0) begin
      fail($sformatf("%0d lookups during commands could go either way and reach a selector, so the trigger check does not hold",
                     model.dict.ambiguous_relevant));
    end
    if (model.dict.model_errors != 0) fail($sformatf("%0d dictionary model errors", model.dict.model_errors));
    $display("dictionary: %0d commands, %0d refused, %0d lookups, %0d definite hits, %0d open during commands",
             model.dict.commands, model.dict.refused, model.dict.lookups, model.dict.definite_hits,
             model.dict.ambiguous);
    final_checks(min_triggers);
  endtask

  // several lengths end at one position, the longest reports with its ID
  task automatic test_dict_lengths();
    logic [63:0] full = {$urandom(), $urandom()};
    logic [10:0] ids[4] = '{11'h10D, 11'h20C, 11'h30B, 11'h40A};
    logic [10:0] expect_id[5];
    logic [63:0] windows[5];
    longint since = 0;
    dict_start(2, 85, 10, 0, dict_positions(5, 8, 62, 63), ids[3], DICT_ID_ALL);
    dict_hash_example();
    for (int t = 0; t < 4; t++) begin
      dict_run(pho_ref_dict::OP_INSERT, t, full >> (64 - 16 * (t + 1)), ids[t]);
      dict_expect_result("insert", pho_ref_dict::RESULT_DONE, 0);
    end

    // the first 0, 2, 4, 6 and 8 bytes spoilt
    for (int v = 0; v < 5; v++) begin
      windows[v] = full;
      for (int c = 0; c < 2 * v; c++) windows[v][8*c+:8] = ~full[8*c+:8];
      expect_id[v] = (v < 4) ? ids[3 - v] : '0;
    end

    for (int round = 0; round < 5; round++) begin
      if (round < 4) dict_select(0, ids[round], DICT_ID_ALL);
      else dict_select(0, '0, '0);
      since = model.cycle;
      for (int v = 0; v < 5; v++) begin
        longint n = dict_future_word(0, 2, 3);
        dict_force_window(0, dict_word_ui(0, n), 5, windows[v], 8);
        wait_cycles(40);
      end
      for (int v = 0; v < 5; v++) begin
        void'(dict_expect($sformatf("window %0d", v), 0, windows[v], 8, since, v < 4, expect_id[v]));
      end
    end
    dict_end(5);
  endtask

  // four ports on one position, then on four offsets of one word
  task automatic test_dict_ports();
    logic [63:0] q64 = {$urandom(), $urandom()};
    logic [63:0] q16 = 64'($urandom_range(16'hFFFF));
    logic [63:0] q32 = 64'($urandom());
    logic [63:0] q48;
    logic [10:0] ids[4] = '{11'h641, 11'h162, 11'h323, 11'h484};
    longint since;
    q48 = {16'd0, 16'($urandom()), 16'($urandom()), q32[31:16]};
    dict_start(4, 90, 10, 0, dict_positions(9, 9, 9, 9), '0, '0);
    dict_run(pho_ref_dict::OP_INSERT, 3, q64, ids[0]);
    dict_run(pho_ref_dict::OP_INSERT, 0, q16, ids[1]);
    dict_run(pho_ref_dict::OP_INSERT, 1, q32, ids[2]);
    dict_run(pho_ref_dict::OP_INSERT, 2, q48, ids[3]);

    // one position for all four
    since = model.cycle;
    for (int i = 0; i < 4; i++) begin
      longint n = dict_future_word(0, 2, 3);
      dict_force_window(0, dict_word_ui(0, n), 9, q64, 8);
      wait_cycles(30);
    end
    for (int k = 0; k < 4; k++) void'(dict_expect("shared position", k, q64, 8, since, 1'b1, ids[0]));
    dict_check_counters("shared position");

    // new positions written but not committed yet
    write_reg(pho_ref_dict::REG_POSITION, dict_positions(0, 7, 11, 15));
    for (int round = 0; round < 6; round++) begin
      longint n;
      if (round == 1) begin
        command(CMD_COMMIT);
        wait_cycles(24);
      end
      if (round >= 2) dict_select(0, ids[round - 2], DICT_ID_ALL);
      since = model.cycle;
      n = dict_future_word(0, 2, 3);
      dict_force_window(0, dict_word_ui(0, n), 0, q64, 8);
      dict_force_window(0, dict_word_ui(0, n), 7, q16, 2);
      dict_force_window(0, dict_word_ui(0, n), 11, q32, 4);
      dict_force_window(0, dict_word_ui(0, n), 15, q48, 6);
      wait_cycles(40);
      if (round >= 1) begin
        void'(dict_expect("port 0", 0, q64, 8, since, 1'b1, ids[0]));
        void'(dict_expect("port 1", 1, q16, 2, since, 1'b1, ids[1]));
        void'(dict_expect("port 2", 2, q32, 4, since, 1'b1, ids[2]));
        void'(dict_expect("port 3", 3, q48, 6, since, 1'b1, ids[3]));
      end
    end
    dict_end(8);
  endtask

  // periodic two-byte stream on a group: even lanes carry one byte, odd lanes the other
  task automatic dict_fill_pairs(input int unsigned g, input longint n0, input int unsigned words,
                                 input logic [15:0] pair);
    int unsigned lanes = model.align.cfg[g].lane_count;
    longint word_ui = dict_word_ui(g, n0);
    for (longint idx = 0; idx < 4 * lanes * words; idx++) begin
      dict_force_byte(g, word_ui, idx, idx[0] ? pair[15:8] : pair[7:0]);
    end
  endtask

  // model hit counts of the ports above a start
  function automatic void dict_counts_since(input longint unsigned start_low[4],
                                            input longint unsigned start_high[4],
                                            output longint unsigned low[4],
                                            output longint unsigned high[4]);
    for (int k = 0; k < NUM_DICT_PORTS; k++) begin
      low[k]  = model.dict.count_low[k] - start_low[k];
      high[k] = model.dict.count_high[k] - start_high[k];
    end
  endfunction

  // positions at and beyond 4N give no hits whatever the data, on a group of two lanes and on a
  // group of the remaining lanes
  task automatic test_dict_range();
    int unsigned lanes = NUM_LANES - 2;
    int unsigned skews0[] = '{10, 60};
    int unsigned skews1[] = new[lanes];
    logic [15:0] pair = 16'($urandom());
    logic [15:0] swapped;
    longint n;
    longint unsigned start_low[4];
    longint unsigned start_high[4];
    longint unsigned low[4];
    longint unsigned high[4];
    pair[15:8] = pair[7:0] ^ 8'h5C;
    swapped = {pair[7:0], pair[15:8]};
    foreach (skews1[i]) skews1[i] = $urandom_range(100);
    phy_group(0, 2, skews0, 100, 0, 1600, 24);
    phy_group(2, lanes, skews1, 100, 0, 1700, 24);
    apply_reset(4);
    dict_group(0, 0, 2, 0, 1'b0);
    dict_group(1, 2, lanes, 0, 1'b0);
    dict_begin();
    dict_run(pho_ref_dict::OP_INSERT, 0, 64'(pair), 11'h0A1);
    dict_run(pho_ref_dict::OP_INSERT, 0, 64'(swapped), 11'h0A2);
    dict_search(0, dict_positions(7, 8, 9, 63));
    dict_level(0, '0, '0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);
    command(CMD_ARM);
    wait_cycles(20);

    // two-byte windows of group 0 hit below byte 8 only. hits count from the stream on, because
    // the reset positions can meet random data before the first commit.
    n = dict_future_word(0, 2, 1);
    start_low  = model.dict.count_low;
    start_high = model.dict.count_high;
    dict_fill_pairs(0, n, 120, pair);
    wait_cycles(160);
    dict_check_counters("two lanes");
    dict_counts_since(start_low, start_high, low, high);
    checks++;
    if (low[0] < 60 || high[1] != 0 || high[2] != 0 || high[3] != 0) begin
      fail($sformatf("model: ports found %0d %0d %0d %0d hits, the case needs port 0 only", low[0], high[1],
                     high[2], high[3]));
    end

    // 4N - 1 and 0 hit, 4N and 63 do not
    dict_search(1, dict_positions(4 * lanes - 1, 4 * lanes, 63, 0));
    dict_level(1, '0, '0);
    command(CMD_COMMIT);
    wait_cycles(24);
    n = dict_future_word(1, 2, 1);
    start_low  = model.dict.count_low;
    start_high = model.dict.count_high;
    dict_fill_pairs(1, n, 120, pair);
    wait_cycles(160);
    dict_check_counters($sformatf("%0d lanes", lanes));
    dict_counts_since(start_low, start_high, low, high);
    checks++;
    if (low[0] < 60 || high[1] != 0 || high[2] != 0 || low[3] < 60) begin
      fail($sformatf("model: ports found %0d %0d %0d %0d hits on %0d lanes", low[0], high[1], high[2], low[3],
                     lanes));
    end
    dict_end(100);
  endtask

  // windows that reach before the first word after each lock
  task automatic test_dict_invalid();
    int unsigned skews0[] = '{3};
    int unsigned skews1[] = '{8};
    logic [7:0]  bytes[4];
    logic [63:0] p64;
    logic [63:0] p32;
    logic [63:0] p16;
    logic [63:0] p16_low;
    logic [10:0] ids[4] = '{11'h064, 11'h032, 11'h016, 11'h017};
    int unsigned firsts[2];
    for (int c = 0; c < 4; c++) bytes[c] = 8'($urandom()) | 8'h01;
    bytes[1] ^= 8'h80;
    p32 = {32'd0, bytes[3], bytes[2], bytes[1], bytes[0]};
    p64 = {p32[31:0], p32[31:0]};
    p16 = {48'd0, bytes[3], bytes[2]};
    p16_low = {48'd0, bytes[1], bytes[0]};
    phy_group(0, 1, skews0, 100, 0, 1600, 24);
    phy_group(1, 1, skews1, 100, 0, 1600, 24);
    apply_reset(4);
    dict_group(0, 0, 1, 0, 1'b0);
    dict_group(1, 1, 1, 0, 1'b0);
    dict_begin();
    dict_run(pho_ref_dict::OP_INSERT, 3, p64, ids[0]);
    dict_run(pho_ref_dict::OP_INSERT, 1, p32, ids[1]);
    dict_run(pho_ref_dict::OP_INSERT, 0, p16, ids[2]);
    dict_run(pho_ref_dict::OP_INSERT, 0, p16_low, ids[3]);
    dict_search(0, dict_positions(3, 0, 1, 2));
    dict_level(0, ids[0], DICT_ID_ALL);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);
    command(CMD_ARM);
    checks++;
    if (model.align.byte_phase[0] % 8 == 0 || model.align.byte_phase[1] % 8 != 0) begin
      fail($sformatf("byte phases %0d and %0d, the case needs one within a byte and one on a byte boundary",
                     model.align.byte_phase[0], model.align.byte_phase[1]));
    end

    // the same four bytes in every word, the markers left in place for the relocks
    for (int g = 0; g < 2; g++) begin
      longint n = model.align.next_word[g];
      while (dict_word_ui(g, n) < phy.tx_front(g, 1) + 96) n++;
      for (longint idx = 0; idx < 4 * 2400; idx++) begin
        dict_force_byte(g, dict_word_ui(g, n), idx, bytes[idx % 4], 1'b1);
      end
    end
    wait_cycles(60);

    for (int selected = 0; selected < 3; selected++) begin
      for (int g = 0; g < 2; g++) begin
        dict_search(g, dict_positions(3, 0, 1, 2));
        dict_level(g, ids[selected], DICT_ID_ALL);
        command(CMD_COMMIT);
        wait_cycles(24);
        for (int i = 0; i < 2; i++) begin
          realign_group(g);
          wait_locked(g, 800);
          wait_cycles(40);
        end
      end
    end

    // the first three words after each lock, port 0 at the last byte
    for (int g = 0; g < 2; g++) firsts[g] = 0;
    foreach (model.dict.lookup_log[i]) begin
      pho_ref_dict::lookup_t entry = model.dict.lookup_log[i];
      int unsigned g;
      int age = -1;
      logic [10:0] want;
      if (entry.port != 0) continue;
      for (int s = 0; s < 2; s++) begin
        if (entry.group != s) continue;
        foreach (model.first_word_log[s][j]) begin
          longint d = entry.cycle - model.first_word_log[s][j];
          if (d >= 0 && d < 3) begin
            age = int'(d);
            g = s;
          end
        end
      end
      if (age < 0) continue;
      if (g == 0) want = (age == 0) ? ids[2] : (age == 1) ? ids[1] : ids[0];
      else want = (age == 0) ? ids[1] : ids[0];
      if (age == 0) firsts[g]++;
      checks++;
      if (!entry.definite || !entry.hit || entry.id != want) begin
        fail($sformatf("model: word %0d after a lock of group %0d in cycle %0d gives hit %0b id %03h, the case needs %03h",
                       age, g, entry.cycle, entry.hit, entry.id, want));
      end
    end
    checks++;
    if (firsts[0] < 4 || firsts[1] < 4) fail($sformatf("only %0d and %0d first words looked up", firsts[0], firsts[1]));
    dict_end(10);
  endtask

  // register fields, reserved bits and the window's unmapped addresses
  task automatic dict_check_registers();
    logic [15:0] fields[6] = '{pho_ref_dict::REG_TABLE, pho_ref_dict::REG_PATTERN_LO,
                               pho_ref_dict::REG_PATTERN_HI, pho_ref_dict::REG_ID,
                               pho_ref_dict::REG_SEARCH, pho_ref_dict::REG_POSITION};
    logic [31:0] data;
    logic        err;
    longint      setup_edge;
    longint      done_edge;
    read_reg(pho_ref_dict::REG_POSITION, data, setup_edge, done_edge);
    checks++;
    if (data !== pho_ref_dict::POSITION_RESET) fail($sformatf("position reads %08h after reset", data));
    for (int round = 0; round < 2; round++) begin
      foreach (fields[i]) begin
        write_reg(fields[i], round ? $urandom() : 32'hFFFF_FFFF);
        read_reg(fields[i], data, setup_edge, done_edge);
        checks++;
        if (data !== model.dict.read_value(fields[i])) begin
          fail($sformatf("register %04h reads %08h, expected %08h", fields[i], data,
                         model.dict.read_value(fields[i])));
        end
      end
    end
    read_reg(pho_ref_dict::REG_COMMAND, data, setup_edge, done_edge);
    checks++;
    if (data !== '0) fail($sformatf("command register reads %08h", data));
    write_reg(pho_ref_dict::REG_STATUS, 32'h1);
    write_reg(16'(pho_ref_dict::REG_HIT_COUNT + 4), 32'h1);
    apb_transfer(1'b0, 16'h5030, '0, 4'h0, data, err, setup_edge, done_edge);
    apb_transfer(1'b1, 16'h5FFC, 32'h1, 4'hF, data, err, setup_edge, done_edge);
    apb_transfer(1'b1, pho_ref_dict::REG_TABLE, 32'h1, 4'h7, data, err, setup_edge, done_edge);
  endtask

  // dict_done after a command, cleared by a write of one
  task automatic dict_check_done_interrupt();
    logic [31:0] data;
    longint      setup_edge;
    longint      done_edge;
    read_reg(pho_ref_top::REG_IRQ_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[pho_ref_dict::IRQ_DONE] !== 1'b1) fail($sformatf("interrupt status %08h after a command", data));
    write_reg(pho_ref_top::REG_IRQ_STATUS, 32'(1) << pho_ref_dict::IRQ_DONE);
    read_reg(pho_ref_top::REG_IRQ_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[pho_ref_dict::IRQ_DONE] !== 1'b0) fail($sformatf("interrupt status %08h after clearing dict_done", data));
  endtask

  // a present pattern, a delete, and the odd indexes of half 1 (design review row 14)
  task automatic test_dict_present();
    logic [63:0] p = 64'($urandom_range(16'hFFFF));
    logic [63:0] y;
    logic [63:0] odd_pattern[4];
    logic [63:0] blocker[4];
    logic [10:0] odd_id[4] = '{11'h511, 11'h522, 11'h533, 11'h544};
    longint since;
    pho_ref_dict::slot_t where;
    logic [10:0] id;
    int unsigned skews[] = '{0, 70};
    phy_group(0, 2, skews, 90, 10, 1600, 24);
    apply_reset(4);
    dict_check_registers();
    dict_group(0, 0, 2, 0, 1'b0);
    dict_begin();
    dict_search(0, dict_positions(3, 5, 7, 1));
    dict_level(0, 11'h111, DICT_ID_ALL);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    dict_run(pho_ref_dict::OP_INSERT, 0, p, 11'h111);
    dict_expect_result("insert", pho_ref_dict::RESULT_DONE, 0);
    dict_check_done_interrupt();
    dict_run(pho_ref_dict::OP_INSERT, 0, p, 11'h222);
    dict_expect_result("insert of a present pattern", pho_ref_dict::RESULT_PRESENT, 0);

    // y shares half 0 with p, so it sits in half 1, and is present there too
    y = dict_pattern_at(0, pho_ref_dict::hash0(p, 16), pho_ref_dict::hash0(p, 16) ^ 8'h06);
    dict_run(pho_ref_dict::OP_INSERT, 0, y, 11'h333);
    dict_run(pho_ref_dict::OP_INSERT, 0, y, 11'h444);
    dict_expect_result("insert of a pattern present in half 1", pho_ref_dict::RESULT_PRESENT, 0);
    dict_run(pho_ref_dict::OP_DELETE, 0, y ^ 64'h1, 11'h0);
    dict_expect_result("delete of an absent pattern", pho_ref_dict::RESULT_NOT_FOUND, 0);

    // p reports its first ID only
    for (int round = 0; round < 2; round++) begin
      dict_select(0, round ? 11'h222 : 11'h111, DICT_ID_ALL);
      since = model.cycle;
      for (int i = 0; i < 3; i++) begin
        longint n = dict_future_word(0, 2, 2);
        dict_force_window(0, dict_word_ui(0, n), 3, p, 2);
        dict_force_window(0, dict_word_ui(0, n), 7, y, 2);
        wait_cycles(30);
      end
      void'(dict_expect("present pattern", 0, p, 2, since, 1'b1, 11'h111));
      void'(dict_expect("pattern in half 1", 2, y, 2, since, 1'b1, 11'h333));
    end

    // delete y, then it is gone
    dict_run(pho_ref_dict::OP_DELETE, 0, y, 11'h0);
    dict_expect_result("delete", pho_ref_dict::RESULT_DONE, 0);
    dict_run(pho_ref_dict::OP_DELETE, 0, y, 11'h0);
    dict_expect_result("second delete", pho_ref_dict::RESULT_NOT_FOUND, 0);
    dict_select(0, 11'h333, DICT_ID_ALL);
    since = model.cycle;
    for (int i = 0; i < 3; i++) begin
      longint n = dict_future_word(0, 2, 2);
      dict_force_window(0, dict_word_ui(0, n), 7, y, 2);
      wait_cycles(30);
    end
    void'(dict_expect("deleted pattern", 2, y, 2, since, 1'b0, '0));

    // an entry that needs an odd index of half 1, in every table
    for (int t = 0; t < 4; t++) begin
      logic [7:0] index0 = 8'($urandom()) | 8'h01;
      logic [7:0] index1 = 8'($urandom()) | 8'h01;
      blocker[t]     = dict_pattern_at(t, index0, index1 ^ 8'h02);
      odd_pattern[t] = dict_pattern_at(t, index0, index1);
      dict_run(pho_ref_dict::OP_INSERT, t, blocker[t], 11'h500);
      dict_run(pho_ref_dict::OP_INSERT, t, odd_pattern[t], odd_id[t]);
      dict_expect_result("insert into half 1", pho_ref_dict::RESULT_DONE, 0);
      checks++;
      if (!model.dict.find(t, odd_pattern[t], id, where) || where.half != 1 || where.index % 2 != 1) begin
        fail($sformatf("model: table %0d pattern not at an odd index of half 1", t));
      end
    end
    dict_write_positions_and_select(dict_positions(7, 7, 7, 7), '0, '0);
    since = model.cycle;
    for (int t = 0; t < 4; t++) begin
      longint n = dict_future_word(0, 2, 3);
      dict_force_window(0, dict_word_ui(0, n), 7, odd_pattern[t], 2 * (t + 1));
      wait_cycles(30);
    end
    for (int t = 0; t < 4; t++) begin
      void'(dict_expect("odd index of half 1", 1, odd_pattern[t], 2 * (t + 1), since, 1'b1, odd_id[t]));
    end
    dict_end(7);
  endtask

  task automatic dict_write_positions_and_select(input logic [31:0] positions, input logic [10:0] id,
                                                 input logic [10:0] mask);
    write_reg(pho_ref_dict::REG_POSITION, positions);
    dict_select(0, id, mask);
  endtask

  // slots taken in a chain: entry k sits in half (k + start) % 2 at index[k] and moves to index[k+1]
  task automatic dict_build_chain(input int unsigned table_index, input int unsigned start_half,
                                  input logic [7:0] index[$], input logic [10:0] id_base,
                                  ref logic [63:0] entries[$]);
    int unsigned count = index.size() - 1;
    logic [63:0] chain[$];
    for (int unsigned k = 0; k < count; k++) begin
      bit in_half0 = ((k + start_half) % 2) == 0;
      chain.push_back(in_half0 ? dict_pattern_at(table_index, index[k], index[k+1]) :
                                 dict_pattern_at(table_index, index[k+1], index[k]));
    end
    // half 0 first, so that each half-1 entry finds its half-0 slot taken
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned k = 0; k < count; k++) begin
        if ((((k + start_half) % 2) == 0) != (pass == 0)) continue;
        dict_run(pho_ref_dict::OP_INSERT, table_index, chain[k], 11'(id_base + k));
        dict_expect_result("chain insert", pho_ref_dict::RESULT_DONE, 0);
      end
    end
    foreach (chain[k]) entries.push_back(chain[k]);
  endtask

  // distinct odd indexes, different from every one in used
  function automatic logic [7:0] dict_fresh_index(ref bit used[256]);
    logic [7:0] index;
    do index = 8'($urandom()) | 8'h01; while (used[index]);
    used[index] = 1'b1;
    return index;
  endfunction

  // failed inserts leave every slot as it was
  task automatic test_dict_failed();
    logic [63:0] cycle_entries[$];
    logic [63:0] triple[$];
    logic [63:0] chain_entries[$];
    logic [63:0] fresh;
    logic [7:0]  a;
    logic [7:0]  b;
    logic [7:0]  c;
    logic [7:0]  d;
    bit          used[256];
    logic [7:0]  chain0[$];
    logic [7:0]  chain1[$];
    longint      since;
    dict_start(2, 90, 10, 0, dict_positions(3, 7, 5, 1), '0, '0);
    for (int i = 0; i < 256; i++) used[i] = 1'b0;

    // four entries in a loop of four slots, and a fifth on the loop (32-bit table)
    a = dict_fresh_index(used);
    b = dict_fresh_index(used);
    c = dict_fresh_index(used);
    d = dict_fresh_index(used);
    cycle_entries.push_back(dict_pattern_at(1, a, b));
    cycle_entries.push_back(dict_pattern_at(1, c, b));
    cycle_entries.push_back(dict_pattern_at(1, c, d));
    cycle_entries.push_back(dict_pattern_at(1, a, d));
    dict_run(pho_ref_dict::OP_INSERT, 1, cycle_entries[0], 11'h201);
    dict_run(pho_ref_dict::OP_INSERT, 1, cycle_entries[2], 11'h203);
    dict_run(pho_ref_dict::OP_INSERT, 1, cycle_entries[1], 11'h202);
    dict_run(pho_ref_dict::OP_INSERT, 1, cycle_entries[3], 11'h204);
    fresh = dict_pattern_at(1, a, b);
    dict_run(pho_ref_dict::OP_INSERT, 1, fresh, 11'h2FF);
    dict_expect_result("insert into a loop", pho_ref_dict::RESULT_FAILED, 8);

    // three entries on the same two slots (48-bit table)
    for (int i = 0; i < 3; i++) triple.push_back(dict_pattern_at(2, a, b));
    dict_run(pho_ref_dict::OP_INSERT, 2, triple[0], 11'h301);
    dict_run(pho_ref_dict::OP_INSERT, 2, triple[1], 11'h302);
    dict_run(pho_ref_dict::OP_INSERT, 2, triple[2], 11'h303);
    dict_expect_result("third entry on two slots", pho_ref_dict::RESULT_FAILED, 4);

    // two chains longer than 32 moves (64-bit table)
    for (int i = 0; i < 256; i++) used[i] = 1'b0;
    for (int k = 0; k < 34; k++) chain0.push_back(dict_fresh_index(used));
    for (int k = 0; k < 35; k++) chain1.push_back(dict_fresh_index(used));
    dict_build_chain(3, 0, chain0, 11'h400, chain_entries);
    dict_build_chain(3, 1, chain1, 11'h440, chain_entries);
    fresh = dict_pattern_at(3, chain0[0], chain1[0]);
    dict_run(pho_ref_dict::OP_INSERT, 3, fresh, 11'h4FF);
    dict_expect_result("insert before two long chains", pho_ref_dict::RESULT_FAILED, 64);

    // every entry is still in a candidate slot, and the refused ones are absent
    foreach (cycle_entries[i]) begin
      dict_run(pho_ref_dict::OP_INSERT, 1, cycle_entries[i], 11'h7EE);
      dict_expect_result("insert of a loop entry", pho_ref_dict::RESULT_PRESENT, 0);
    end
    for (int i = 0; i < 2; i++) begin
      dict_run(pho_ref_dict::OP_INSERT, 2, triple[i], 11'h7EE);
      dict_expect_result("insert of a slot pair entry", pho_ref_dict::RESULT_PRESENT, 0);
    end
    foreach (chain_entries[i]) begin
      dict_run(pho_ref_dict::OP_INSERT, 3, chain_entries[i], 11'h7EE);
      dict_expect_result("insert of a chain entry", pho_ref_dict::RESULT_PRESENT, 0);
    end
    dict_run(pho_ref_dict::OP_DELETE, 3, fresh, 11'h0);
    dict_expect_result("delete of the refused entry", pho_ref_dict::RESULT_NOT_FOUND, 0);

    // and each is found with its own ID, one window a word at byte 3
    begin
      logic [63:0] windows[$];
      int unsigned sizes[$];
      bit          hits[$];
      logic [10:0] want[$];
      longint      n;
      foreach (chain_entries[i]) begin
        windows.push_back(chain_entries[i]);
        sizes.push_back(8);
        hits.push_back(1'b1);
        want.push_back((i < 33) ? 11'(11'h400 + i) : 11'(11'h440 + i - 33));
      end
      foreach (cycle_entries[i]) begin
        windows.push_back(cycle_entries[i]);
        sizes.push_back(4);
        hits.push_back(1'b1);
        want.push_back(11'(11'h201 + i));
      end
      for (int i = 0; i < 3; i++) begin
        windows.push_back(triple[i]);
        sizes.push_back(6);
        hits.push_back(i < 2);
        want.push_back((i < 2) ? 11'(11'h301 + i) : '0);
      end
      windows.push_back(fresh);
      sizes.push_back(8);
      hits.push_back(1'b0);
      want.push_back('0);
      dict_write_positions_and_select(dict_positions(3, 3, 3, 3), '0, '0);
      since = model.cycle;
      n = dict_next_word(0, 2);
      foreach (windows[i]) begin
        logic [63:0] filler = {$urandom(), $urandom()};
        int unsigned spare = 64 - 8 * sizes[i];
        dict_force_window(0, dict_word_ui(0, n + i), 3,
                          (windows[i] << spare) | (filler & pho_ref_dict::length_mask(spare)), 8);
      end
      wait_cycles(windows.size() + 80);
      foreach (windows[i]) begin
        void'(dict_expect($sformatf("entry %0d after the failed inserts", i), i % 4, windows[i], sizes[i],
                          since, hits[i], want[i]));
      end
    end
    dict_end(5);
  endtask

  // every relocated pattern is looked up in every cycle of a long relocation, over the rounds
  task automatic test_dict_relocation();
    logic [7:0]  chain[$];
    logic [63:0] entries[$];
    logic [63:0] fresh;
    bit          used[256];
    int unsigned span = 1 << 30;
    bit          covered[DICT_CHAIN+1][256];
    int unsigned missing = 0;
    for (int i = 0; i < 256; i++) used[i] = 1'b0;
    for (int k = 0; k < DICT_CHAIN + 2; k++) chain.push_back(dict_fresh_index(used));
    dict_start(2, 100, 0, 0, dict_positions(1, 3, 5, 7), DICT_ID_ALL, DICT_ID_ALL);
    foreach (covered[k, d]) covered[k][d] = 1'b0;

    for (int round = 0; round < int'(DICT_ROUNDS); round++) begin
      longint n0;
      longint command_edge;
      longint word_ui;
      longint since;
      logic [31:0] data;
      logic err;
      longint setup_edge;
      longint done_edge;
      // random two-byte windows may meet an entry while it is inserted or cleared, so no selector
      // sees that ID until the chain is built
      if (round != 0) begin
        dict_select(0, DICT_ID_ALL, DICT_ID_ALL);
        dict_run(pho_ref_dict::OP_CLEAR, 0, '0, '0);
        dict_expect_result("clear", pho_ref_dict::RESULT_DONE, 0);
      end
      entries.delete();
      dict_build_chain(0, 0, chain, 11'h100, entries);
      dict_select(0, '0, '0);

      // a 16-bit table has two patterns for each pair of indexes, so take the other one
      do fresh = dict_pattern_at(0, chain[0], chain[1]); while (fresh == entries[0]);
      dict_load(0, fresh, 11'h1FF);

      // four relocated patterns a word, rotated by the round
      n0 = dict_next_word(0, 2);
      word_ui = dict_word_ui(0, n0);
      for (int w = 0; w < int'(DICT_WORDS); w++) begin
        for (int k = 0; k < 4; k++) begin
          int unsigned e = (4 * w + k + 4 * round) % (DICT_CHAIN + 1);
          dict_force_window(0, word_ui + 32 * w, 2 * k + 1, entries[e], 2);
        end
      end
      while (model.align.next_word[0] < n0 + 40) @(posedge clk);
      since = model.cycle;
      write_timed(pho_ref_dict::REG_COMMAND, pho_ref_dict::OP_INSERT, command_edge);

      // refused while busy, and with no effect
      if (round == 0) begin
        write_reg(pho_ref_dict::REG_TABLE, 0);
        apb_transfer(1'b1, pho_ref_dict::REG_COMMAND, pho_ref_dict::OP_DELETE, 4'hF, data, err,
                     setup_edge, done_edge);
        checks++;
        if (err !== 1'b1) fail("delete during a relocation was not refused");
      end
      dict_wait_idle();
      dict_expect_result("relocation", pho_ref_dict::RESULT_DONE, DICT_CHAIN + 1);
      if (model.dict.idle_edge - command_edge < span) span = model.dict.idle_edge - command_edge;
      $display("round %0d: relocation of %0d moves from edge %0d, idle seen at edge %0d", round,
               model.dict.last_moves, command_edge, model.dict.idle_edge);

      // every lookup of a relocated pattern while the engine ran was a hit
      foreach (model.dict.lookup_log[i]) begin
        pho_ref_dict::lookup_t entry = model.dict.lookup_log[i];
        longint age = entry.cycle - command_edge;
        if (entry.cycle < since || age < 0 || age > model.dict.idle_edge - command_edge) continue;
        foreach (entries[e]) begin
          if (entry.window[63:48] != entries[e][15:0]) continue;
          if (age < 256) covered[e][age] = 1'b1;
          checks++;
          if (!entry.definite || !entry.hit || entry.id != 11'(11'h100 + e)) begin
            fail($sformatf("model: relocated entry %0d in cycle %0d gives definite %0b hit %0b id %03h",
                           e, entry.cycle, entry.definite, entry.hit, entry.id));
          end
        end
      end
      model.dict.lookup_log.delete();
      while (model.align.next_word[0] < n0 + DICT_WORDS + 8) @(posedge clk);
      wait_cycles(20);
      dict_check_counters($sformatf("round %0d", round));
    end

    // every pattern in every cycle up to the earliest idle
    for (int e = 0; e <= int'(DICT_CHAIN); e++) begin
      for (int d = 0; d < int'(span) && d < 256; d++) missing += !covered[e][d];
    end
    checks++;
    if (missing != 0) fail($sformatf("%0d pattern and cycle pairs not looked up in the %0d cycles", missing, span));
    $display("relocation: %0d patterns looked up in each of %0d cycles after the command", DICT_CHAIN + 1,
             span);
    dict_end(100);
  endtask

  // a command while a commit is in flight is not held, and the held position write lands after it
  task automatic test_dict_commit();
    logic [63:0] pattern = {$urandom(), $urandom()};
    longint commit_edge;
    longint command_edge;
    longint position_edge;
    longint since;
    dict_start(3, 90, 10, 0, dict_positions(2, 2, 2, 2), '0, '0);
    for (int round = 0; round < 4; round++) begin
      int unsigned position = 3 + 2 * round;
      pattern[7:0] = 8'(round);
      dict_level(0, (round % 2) ? 11'h3C0 : '0, (round % 2) ? DICT_ID_ALL : '0);
      dict_load(1 + round % 3, pattern, 11'h3C0 + 11'(round));
      write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, commit_edge);
      write_timed(pho_ref_dict::REG_COMMAND, pho_ref_dict::OP_INSERT, command_edge);
      write_timed(pho_ref_dict::REG_POSITION, dict_positions(position, position, 1, 11), position_edge);
      checks++;
      if (command_edge - commit_edge > 5) fail($sformatf("command held behind the commit of edge %0d to %0d",
                                                         commit_edge, command_edge));
      if (position_edge < commit_edge + pho_ref_top::COMMIT_HOLD) fail("position write not held behind the commit");
      dict_wait_idle();
      dict_expect_result("insert during a commit", pho_ref_dict::RESULT_DONE, 0);
      command(CMD_COMMIT);
      wait_cycles(24);
      since = model.cycle;
      for (int i = 0; i < 3; i++) begin
        longint n = dict_future_word(0, 2, 3);
        dict_force_window(0, dict_word_ui(0, n), position, pattern, 2 * (2 + round % 3));
        wait_cycles(30);
      end
      void'(dict_expect("insert during a commit", 0, pattern, 2 * (2 + round % 3), since, 1'b1,
                        11'h3C0 + 11'(round)));
    end
    dict_end(5);
  endtask

  // reset in the middle of a relocation, a refused command in the first cycle after it
  task automatic test_dict_reset();
    logic [7:0]  chain[$];
    logic [63:0] entries[$];
    logic [63:0] fresh;
    logic [31:0] data;
    logic        err;
    longint      setup_edge;
    longint      done_edge;
    longint      since;
    bit          used[256];
    int unsigned skews[] = '{20, 0};
    for (int i = 0; i < 256; i++) used[i] = 1'b0;
    for (int k = 0; k < DICT_RESET_CHAIN + 2; k++) chain.push_back(dict_fresh_index(used));
    phy_group(0, 2, skews, 90, 10, 1600, 24);
    apply_reset(4);
    dict_group(0, 0, 2, 0, 1'b0);
    dict_begin();
    dict_build_chain(2, 0, chain, 11'h600, entries);
    fresh = dict_pattern_at(2, chain[0], chain[1]);
    dict_load(2, fresh, 11'h6FF);
    write_reg(pho_ref_dict::REG_COMMAND, pho_ref_dict::OP_INSERT);
    wait_cycles(2 + $urandom_range(12));

    // the first access after the reset is a command, refused while the tables clear
    fork
      apply_reset(3);
      begin
        wait_cycles(1);
        apb_transfer(1'b1, pho_ref_dict::REG_COMMAND, pho_ref_dict::OP_CLEAR, 4'hF, data, err,
                     setup_edge, done_edge, 1'b1);
      end
    join
    checks++;
    if (apb_setup_edge != reset_edge + 1) fail("first access did not start right after reset");
    if (err !== 1'b1) fail("command in the first cycle after reset was not refused");
    read_reg(pho_ref_dict::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[0] !== 1'b1) fail($sformatf("status reads %08h right after reset, the clear must show busy", data));
    void'(model.dict.observe_status(data, setup_edge, done_edge));
    read_reg(pho_ref_dict::REG_POSITION, data, setup_edge, done_edge);
    checks++;
    if (data !== pho_ref_dict::POSITION_RESET) fail($sformatf("position reads %08h after reset", data));
    dict_wait_idle();

    // nothing from before the reset is found
    dict_group(0, 0, 2, 0, 1'b0);
    dict_search(0, dict_positions(5, 5, 7, 7));
    dict_level(0, '0, '0);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    since = model.cycle;
    for (int i = 0; i < 4; i++) begin
      longint n = dict_future_word(0, 2, 3);
      dict_force_window(0, dict_word_ui(0, n), 5, entries[2 * i], 6);
      wait_cycles(30);
    end
    void'(dict_expect("entry from before the reset", 0, entries[0], 6, since, 1'b0, '0));

    // and the engine works again
    dict_run(pho_ref_dict::OP_INSERT, 2, entries[2], 11'h602);
    dict_expect_result("insert after reset", pho_ref_dict::RESULT_DONE, 0);
    since = model.cycle;
    for (int i = 0; i < 3; i++) begin
      longint n = dict_future_word(0, 2, 3);
      dict_force_window(0, dict_word_ui(0, n), 7, entries[2], 6);
      wait_cycles(30);
    end
    void'(dict_expect("entry after reset", 2, entries[2], 6, since, 1'b1, 11'h602));
    dict_end(3);
  endtask

  // hits of a lost dictionary group are suppressed and counted as such
  task automatic test_dict_lost();
    longint n;
    dict_start(1, 90, 0, 24, dict_positions(1, 2, 3, 0), '0, '0);
    dict_run(pho_ref_dict::OP_INSERT, 0, 64'h0, 11'h0E1);
    n = model.align.next_word[0];
    while (dict_word_ui(0, n) < phy.tx_front(0, 1) + 96) n++;
    for (longint idx = 0; idx < 4 * 1500; idx++) dict_force_byte(0, dict_word_ui(0, n), idx, 8'h00, 1'b1);
    wait_cycles(200);
    dict_check_counters("locked");
    phy.lanes[0].slip(1'b0);
    wait_cycles(400);
    dict_check_counters("lost");
    checks++;
    if (model.align.loss_count[0] < 1 || model.suppressed_count[0] == 0) begin
      fail($sformatf("model: %0d losses, %0d suppressed", model.align.loss_count[0], model.suppressed_count[0]));
    end
    realign_group(0);
    wait_locked(0, 800);
    wait_cycles(200);
    dict_end(50);
  endtask

  // each table filled to 40% with random patterns, then every placed entry looked up
  task automatic test_dict_placement();
    int unsigned skews[] = new[NUM_LANES];
    logic [63:0] patterns[4][$];
    logic [63:0] windows[4][$];
    logic [10:0] ids[4][$];
    int unsigned ports[4][$];
    int unsigned placed[4];
    int unsigned worst_moves[4];
    int unsigned failures = 0;
    longint n;
    int unsigned streamed = 0;
    longint unsigned count_before[4];
    longint since;
    int unsigned slots = (NUM_LANES >= 8) ? 4 : NUM_LANES / 2;
    int unsigned stride = 4 * NUM_LANES / slots;
    foreach (skews[i]) skews[i] = $urandom_range(100);
    phy_group(0, NUM_LANES, skews, 95, 5, 1600, 24);
    apply_reset(4);
    dict_group(0, 0, NUM_LANES, 0, 1'b0);
    dict_begin();
    model.dict.log_enable = 1'b0;

    for (int t = 0; t < 4; t++) begin
      int unsigned length = pho_ref_dict::table_length(t);
      bit tried[logic [63:0]];
      placed[t] = 0;
      worst_moves[t] = 0;
      write_reg(pho_ref_dict::REG_TABLE, t);
      for (int i = 0; i < int'(DICT_FILL); i++) begin
        logic [63:0] pattern;
        logic [10:0] id = 11'($urandom());
        bit          repeated;

        // distinct patterns, so that every miss is a failed placement
        do begin
          pattern  = {$urandom(), $urandom()} & pho_ref_dict::length_mask(length);
          repeated = tried.exists(pattern);
        end while (repeated);
        tried[pattern] = 1'b1;
        write_reg(pho_ref_dict::REG_PATTERN_LO, pattern[31:0]);
        write_reg(pho_ref_dict::REG_PATTERN_HI, pattern[63:32]);
        write_reg(pho_ref_dict::REG_ID, {21'd0, id});
        write_reg(pho_ref_dict::REG_COMMAND, pho_ref_dict::OP_INSERT);
        dict_wait_idle();

        // counted as the block reports it in a second read, the first having been checked against the model
        begin
          longint setup_edge;
          longint done_edge;
          read_reg(pho_ref_dict::REG_STATUS, dict_last_status, setup_edge, done_edge);
          checks++;
          if (dict_last_status[9:8] != model.dict.last_result || dict_last_status[22:16] != model.dict.last_moves) begin
            fail($sformatf("second status read %08h, expected result %0d moves %0d", dict_last_status,
                           model.dict.last_result, model.dict.last_moves));
          end
        end
        if (dict_last_status[22:16] > worst_moves[t]) worst_moves[t] = dict_last_status[22:16];
        if (dict_last_status[9:8] == pho_ref_dict::RESULT_DONE) begin
          placed[t]++;
          patterns[t].push_back(pattern);
          ids[t].push_back(id);
        end else begin
          $display("miss: table %0d entry %0d pattern %016h result %0d moves %0d, model result %0d moves %0d",
                   t, i, pattern, dict_last_status[9:8], dict_last_status[22:16], model.dict.last_result,
                   model.dict.last_moves);
        end
      end
    end
    for (int t = 0; t < 4; t++) begin
      $display("placement: table %0d (%0d bits) placed %0d of %0d (%0.1f%%), occupancy %0d, longest insert %0d moves",
               t, pho_ref_dict::table_length(t), placed[t], DICT_FILL, 100.0 * placed[t] / DICT_FILL,
               model.dict.occupancy(t), worst_moves[t]);
      checks++;
      if (100 * placed[t] < 99 * DICT_FILL) begin
        fail($sformatf("table %0d placed %0d of %0d, below 99%%", t, placed[t], DICT_FILL));
      end
    end

    // every placed entry once, in the eight-byte slots of each word (four, or two in a build of
    // fewer than eight lanes, where ports 2 and 3 read the slots of ports 0 and 1)
    model.dict.log_enable = 1'b1;
    since = model.cycle + 1;
    dict_search(0, dict_positions(7, stride * (1 % slots) + 7, stride * (2 % slots) + 7,
                                  stride * (3 % slots) + 7));
    dict_level(0, '0, '0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    wait_cycles(20);
    for (int k = 0; k < 4; k++) count_before[k] = model.dict.count_low[k];
    n = dict_next_word(0, 4);
    for (int t = 0; t < 4; t++) begin
      foreach (patterns[t][i]) begin
        int unsigned k = streamed % slots;
        longint word_ui = dict_word_ui(0, n + streamed / slots);
        logic [63:0] filler = {$urandom(), $urandom()};
        int unsigned spare = 64 - 16 * (t + 1);
        logic [63:0] window = (patterns[t][i] << spare) | (filler & pho_ref_dict::length_mask(spare));
        dict_force_window(0, word_ui, stride * k + 7, window, 8);
        windows[t].push_back(window);
        ports[t].push_back(k);
        streamed++;
      end
    end
    wait_cycles(4 * streamed / (3 * slots) + 120);
    foreach (patterns[t, i]) begin
      if (i % 8 != 0) continue;
      void'(dict_expect("placed entry", ports[t][i], windows[t][i], 8, since, 1'b1, ids[t][i]));
    end
    for (int k = 0; k < 4; k++) begin
      checks++;
      if (model.dict.count_low[k] - count_before[k] < streamed / slots) begin
        fail($sformatf("model: port %0d found %0d of %0d placed entries", k, model.dict.count_low[k] - count_before[k],
                       streamed / slots));
      end
    end
    dict_end(streamed / 8);
  endtask

  task automatic run_dict_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "dict_lengths": test_dict_lengths();
      "dict_ports": test_dict_ports();
      "dict_range": test_dict_range();
      "dict_invalid": test_dict_invalid();
      "dict_present": test_dict_present();
      "dict_failed": test_dict_failed();
      "dict_relocation": test_dict_relocation();
      "dict_commit": test_dict_commit();
      "dict_reset": test_dict_reset();
      "dict_lost": test_dict_lost();
      "dict_placement": test_dict_placement();
      default: found = 1'b0;
    endcase
  endtask
