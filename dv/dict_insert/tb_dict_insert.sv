package pho_dict_insert_tb_pkg;
  `include "pho_ref_dict_insert.svh"
endpackage

module tb_dict_insert;
  import pho_pkg::*;
  import pho_dict_insert_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned COMMAND_LIMIT = 2000;
  localparam int unsigned FILL_ENTRIES = 205;
  localparam int unsigned SEARCH_LIMIT = 200000;
  localparam int unsigned CHAIN_TABLE = 3;

  typedef struct {
    int        table_index;
    bit [63:0] pattern;
    bit [10:0] id;
  } kept_t;

  logic             clk;
  logic             rst_n;
  pho_dict_cmd_t    tb_dict_cmd;
  pho_dict_write_t  insert_tb_write;
  pho_dict_status_t dict_tb_status;

  pho_dict_insert u_insert (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dict_cmd      (tb_dict_cmd),
      .insert_lookup_write(insert_tb_write),
      .dict_regs_status   (dict_tb_status)
  );

  pho_ref_dict_insert model;

  // a search copy, written from the write port at the same edges as the engine's own
  pho_dict_entry_t mirror[NUM_DICT_TABLES][DICT_HALVES][DICT_HALF_ENTRIES];

  // entries present before and after the running command, looked up at every edge
  kept_t kept[$];
  pho_ref_dict_entry_t snapshot[DICT_HALVES][DICT_HALF_ENTRIES];
  bit watch_kept;

  // last write seen, for the hand-worked slots
  pho_dict_write_t last_write;

  // results
  int unsigned errors;
  int unsigned checks;
  int unsigned commands;
  int unsigned done_pulses;
  int unsigned total_writes;
  int unsigned kept_checks;
  int unsigned ignored;
  int unsigned resets;
  int unsigned placed;
  int unsigned refused;
  int unsigned longest;
  int unsigned reset_writes;
  int unsigned reset_dones;
  string test_name;
  longint unsigned random_state;
  bit used[bit [63:0]];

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

  function automatic void expect_equal(string what, longint unsigned actual,
                                       longint unsigned expected);
    checks++;
    if (actual != expected) fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
  endfunction

  // xorshift stimulus, the same under both simulators
  function automatic longint unsigned random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return int'(random_word() % longint'(limit));
  endfunction

  // write port monitor
  always @(posedge clk) begin
    if (insert_tb_write.enable != '0) begin
      total_writes++;
      last_write = insert_tb_write;
      for (int t = 0; t < NUM_DICT_TABLES; t++) begin
        for (int h = 0; h < DICT_HALVES; h++) begin
          if (insert_tb_write.enable[t][h])
            mirror[t][h][insert_tb_write.index] = insert_tb_write.entry;
        end
      end
    end
    if (dict_tb_status.done) done_pulses++;
    if (watch_kept) check_kept();
  end

  function automatic bit mirror_holds(int t, int h, bit [63:0] pattern, bit [10:0] id);
    pho_dict_entry_t entry = mirror[t][h][pho_ref_dict_insert::candidate(t, h, pattern)];
    return entry.valid && entry.pattern == pattern && entry.id == id;
  endfunction

  // a lookup reads the two candidate slots only
  function automatic void check_kept();
    foreach (kept[k]) begin
      kept_checks++;
      if (!mirror_holds(
              kept[k].table_index, 0, kept[k].pattern, kept[k].id
          ) && !mirror_holds(
              kept[k].table_index, 1, kept[k].pattern, kept[k].id
          )) begin
        fail($sformatf(
             "table %0d pattern %h missing from its slots during a command",
             kept[k].table_index,
             kept[k].pattern
             ));
      end
    end
  endfunction

  // tables compared entry by entry
  function automatic void compare_tables(string where);
    int mismatches = 0;
    for (int t = 0; t < NUM_DICT_TABLES; t++) begin
      for (int h = 0; h < DICT_HALVES; h++) begin
        for (int i = 0; i < DICT_HALF_ENTRIES; i++) begin
          pho_ref_dict_entry_t expected = model.table_entry[t][h][i];
          pho_dict_entry_t actual = mirror[t][h][i];
          checks++;
          if (actual.valid !== expected.valid ||
              (expected.valid && (actual.pattern !== expected.pattern || actual.id !== expected.id))) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf(
                   "%s: table %0d half %0d index %0d holds %0b %h id %0d, expected %0b %h id %0d",
                   where,
                   t,
                   h,
                   i,
                   actual.valid,
                   actual.pattern,
                   actual.id,
                   expected.valid,
                   expected.pattern,
                   expected.id
                   ));
            end
          end
        end
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d slots differ in all", where, mismatches));
  endfunction

  function automatic void collect_kept(int t);
    kept.delete();
    for (int h = 0; h < DICT_HALVES; h++) begin
      for (int i = 0; i < DICT_HALF_ENTRIES; i++) begin
        pho_ref_dict_entry_t entry = snapshot[h][i];
        if (entry.valid && model.present(t, entry.pattern)) begin
          kept.push_back('{t, entry.pattern, entry.id});
        end
      end
    end
  endfunction

  // one command through the engine and the model, checked when done
  task automatic run_command(pho_dict_op_e op, int t, bit [63:0] pattern, bit [10:0] id,
                             int expected_result = -1, int expected_moves = -1);
    int unsigned writes_before;
    int unsigned dones_before;
    int unsigned cycles;
    string what;

    // called at a falling edge, so that a command can follow busy in its first low cycle
    while (dict_tb_status.busy) @(negedge clk);

    for (int h = 0; h < DICT_HALVES; h++) begin
      for (int i = 0; i < DICT_HALF_ENTRIES; i++) snapshot[h][i] = model.table_entry[t][h][i];
    end
    unique case (op)
      DICT_OP_INSERT: model.insert(t, pattern, id);
      DICT_OP_DELETE: model.delete_pattern(t, pattern);
      default: model.clear_command();
    endcase
    if (op != DICT_OP_CLEAR) collect_kept(t);
    else kept.delete();
    what = $sformatf("command %0d (%s table %0d pattern %h)", commands, op.name(), t, pattern);

    tb_dict_cmd = '{
        valid: 1'b1,
        op: op,
        table_index: DICT_TABLE_IDX_W'(t),
        pattern: pattern,
        id: id
    };
    writes_before = total_writes;
    dones_before = done_pulses;
    watch_kept = 1'b1;
    @(negedge clk);
    tb_dict_cmd = '0;
    commands++;
    checks++;
    if (!dict_tb_status.busy) fail({what, ": not busy after the command"});

    cycles = 0;
    while (!dict_tb_status.done) begin
      if (!dict_tb_status.busy) fail({what, ": busy fell without done"});
      @(negedge clk);
      if (++cycles > COMMAND_LIMIT) $fatal(1, "%s: no done after %0d cycles", what, cycles);
    end
    checks++;
    if (dict_tb_status.busy) fail({what, ": busy in the done cycle"});
    watch_kept = 1'b0;

    expect_equal({what, " result"}, dict_tb_status.result, model.result);
    expect_equal({what, " moves"}, dict_tb_status.moves, model.moves);
    expect_equal({what, " writes"}, total_writes - writes_before, model.writes);
    expect_equal({what, " done pulses"}, done_pulses - dones_before, 0);
    if (expected_result >= 0)
      expect_equal({what, " hand result"}, dict_tb_status.result, expected_result);
    if (expected_moves >= 0)
      expect_equal({what, " hand moves"}, dict_tb_status.moves, expected_moves);
    compare_tables(what);
    if (model.moves > longest && model.result == 0) longest = model.moves;

    @(negedge clk);
    checks++;
    if (dict_tb_status.done) fail({what, ": done longer than one cycle"});
  endtask

  task automatic insert(int t, bit [63:0] pattern, int id, int expected_result = -1,
                        int expected_moves = -1);
    run_command(DICT_OP_INSERT, t, pattern, 11'(id), expected_result, expected_moves);
  endtask

  task automatic remove(int t, bit [63:0] pattern, int expected_result = -1);
    run_command(DICT_OP_DELETE, t, pattern, '0, expected_result, 0);
  endtask

  task automatic clear_tables();
    run_command(DICT_OP_CLEAR, 0, '0, '0, 0, 0);
  endtask

  function automatic void expect_write(string what, int t, int h, int index);
    checks++;
    if (!last_write.enable[t][h] || $countones(
            last_write.enable
        ) != 1 || last_write.index != index) begin
      fail($sformatf(
           "%s: last write to %b index %0d, expected table %0d half %0d index %0d",
           what,
           last_write.enable,
           last_write.index,
           t,
           h,
           index
           ));
    end
  endfunction

  // a fresh pattern with chosen candidate slots (slot1 below 0 for any): the top chunk sets h0, and
  // h1 is searched
  function automatic bit [63:0] make_pattern(int t, int slot0, int slot1);
    int length = pho_ref_dict_insert::length(t);
    if (slot1 >= 0 && ((slot0 ^ slot1) & 1) != 0) begin
      $fatal(1, "h0 and h1 share bit 0, %0d and %0d cannot", slot0, slot1);
    end
    for (int attempt = 0; attempt < SEARCH_LIMIT; attempt++) begin
      bit [63:0] pattern = pho_ref_dict_insert::cut(t, random_word());
      bit [ 7:0] fix = 8'(pho_ref_dict_insert::h0(t, pattern) ^ slot0);
      pattern[length-8+:8] ^= fix;
      if (pho_ref_dict_insert::h0(t, pattern) != slot0) $fatal(1, "h0 fix failed");
      if ((slot1 < 0 || pho_ref_dict_insert::h1(
              t, pattern
          ) == slot1) && !used.exists(
              pattern
          )) begin
        used[pattern] = 1'b1;
        return pattern;
      end
    end
    $fatal(1, "no pattern of table %0d with h0 %0d and h1 %0d", t, slot0, slot1);
    return '0;
  endfunction

  function automatic bit [63:0] fresh_pattern(int t);
    bit [63:0] pattern;
    do pattern = pho_ref_dict_insert::cut(t, random_word()); while (used.exists(pattern));
    used[pattern] = 1'b1;
    return pattern;
  endfunction

  // distinct even indexes, shuffled
  function automatic void pick_indexes(int count, ref int indexes[$]);
    int pool[$];
    for (int i = 0; i < DICT_HALF_ENTRIES; i += 2) pool.push_back(i);
    indexes.delete();
    repeat (count) begin
      int pick = random_below(pool.size());
      indexes.push_back(pool[pick]);
      pool.delete(pick);
    end
  endfunction

  // occupants E_0 to E_(count-1) at S_i = (i mod 2, x_i), each moving on to S_(i+1)
  task automatic build_chain(int t, int count, ref int x[$], ref bit [63:0] chain[$]);
    chain.delete();
    for (int i = 0; i < count; i++) begin
      chain.push_back((i % 2 == 0) ? make_pattern(t, x[i], x[i+1]) : make_pattern(t, x[i+1], x[i]));
    end
    for (int i = 0; i < count; i += 2) insert(t, chain[i], 100 + i, 0, 0);
    for (int i = 1; i < count; i += 2) begin
      if (i + 1 < count) begin
        insert(t, chain[i], 100 + i, 0, 0);
      end else begin
        // the last odd occupant needs its half 0 slot taken while it goes in
        bit [63:0] holder = make_pattern(t, x[i+1], x[count+1]);
        insert(t, holder, 7, 0, 0);
        insert(t, chain[i], 100 + i, 0, 0);
        remove(t, holder, 0);
      end
    end
    for (int i = 0; i < count; i++) begin
      checks++;
      if (!model.table_entry[t][i%2][x[i]].valid || model.table_entry[t][i%2][x[i]].pattern != chain[i]) begin
        fail($sformatf("chain occupant %0d not at its slot", i));
      end
    end
  endtask

  // startup: a search copy full of stale entries, cleared by the clear after reset
  task automatic start_up();
    for (int t = 0; t < NUM_DICT_TABLES; t++) begin
      for (int h = 0; h < DICT_HALVES; h++) begin
        for (int i = 0; i < DICT_HALF_ENTRIES; i++) begin
          mirror[t][h][i] = '{valid: 1'b1, id: 11'(i), pattern: random_word()};
        end
      end
    end
    tb_dict_cmd = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    release_reset();
    @(negedge clk);
    wait_reset_clear();
  endtask

  // reset released between edges, with the write count of the clear started afresh
  task automatic release_reset();
    checks++;
    if (!dict_tb_status.busy || insert_tb_write.enable != '0)
      fail("busy low or a write during reset");
    #3 rst_n = 1'b1;
    reset_writes = total_writes;
    reset_dones  = done_pulses;
  endtask

  task automatic wait_reset_clear();
    int unsigned cycles = 0;
    checks++;
    if (!dict_tb_status.busy) fail("not busy after reset");
    while (dict_tb_status.busy) begin
      @(negedge clk);
      if (++cycles > COMMAND_LIMIT) $fatal(1, "clear after reset never ends");
    end
    expect_equal("writes of the clear after reset", total_writes - reset_writes, DICT_HALF_ENTRIES);
    expect_equal("done pulses of the clear after reset", done_pulses - reset_dones, 0);
    model.clear();
    compare_tables("clear after reset");
  endtask

  // a command driven while the engine is busy, which must change nothing
  task automatic poke(int t);
    checks++;
    if (!dict_tb_status.busy) fail("poke while not busy");
    tb_dict_cmd = '{
        valid: 1'b1,
        op: DICT_OP_INSERT,
        table_index: DICT_TABLE_IDX_W'(t),
        pattern: fresh_pattern(t),
        id: 11'h7ff
    };
    @(negedge clk);
    tb_dict_cmd = '0;
    ignored++;
  endtask

  // tests
  task automatic test_results();
    int t = 0;
    bit [63:0] other;
    expect_equal("model h0 of 0x1234", pho_ref_dict_insert::h0(0, 64'h1234), 'h26);
    expect_equal("model h1 of 0x1234", pho_ref_dict_insert::h1(0, 64'h1234), 'h36);
    used[64'h1234] = 1'b1;

    insert(t, 64'h1234, 5, 0, 0);
    expect_write("0x1234 to its free first slot", t, 0, 'h26);
    insert(t, 64'h1234, 9, 1, 0);
    insert(t, 64'hffff_0000_abcd_1234, 11, 1, 0);
    remove(t, 64'h1234, 0);
    expect_write("delete of 0x1234", t, 0, 'h26);
    remove(t, 64'h1234, 3);

    // first slot taken, so the pattern goes to (1, h1)
    other = make_pattern(t, 'h26, -1);
    insert(t, other, 6, 0, 0);
    insert(t, 64'h1234, 5, 0, 0);
    expect_write("0x1234 to its second slot", t, 1, 'h36);
    insert(t, 64'h1234, 5, 1, 0);
    remove(t, 64'h1234, 0);
    expect_write("delete from the second slot", t, 1, 'h36);
    remove(t, other, 0);

    // every table
    for (int table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin
      bit [63:0] patterns[$];
      for (int n = 0; n < 12; n++) begin
        patterns.push_back(fresh_pattern(table_index));
        insert(table_index, patterns[n], n, 0);
      end
      insert(table_index, patterns[3], 1, 1, 0);
      remove(table_index, patterns[4], 0);
      remove(table_index, patterns[4], 3);
    end

    // h1 reaches every index of half 1 once the first slot is taken
    t = CHAIN_TABLE;
    clear_tables();
    insert(t, make_pattern(t, 0, 2), 1, 0, 0);
    insert(t, make_pattern(t, 1, 3), 1, 0, 0);
    for (int index = 0; index < DICT_HALF_ENTRIES; index++) begin
      insert(t, make_pattern(t, index & 1, index), index, 0, 0);
      expect_write($sformatf("h1 index %0d", index), t, 1, index);
    end
    clear_tables();
  endtask

  task automatic test_cycle();
    int t;
    int x[$];
    bit [63:0] a_entry;
    bit [63:0] b_entry;
    bit [63:0] c_entry;
    bit [63:0] d_entry;
    bit [63:0] e_entry[4];
    bit [63:0] f_entry;
    bit [63:0] g_entry[2];
    bit [63:0] holder;
    bit [63:0] pattern;

    // the first path returns to S_0 at step 2, the second places with 1 move
    t = 1;
    pick_indexes(6, x);
    a_entry = make_pattern(t, x[0], x[1]);
    b_entry = make_pattern(t, x[0], x[1]);
    d_entry = make_pattern(t, x[3], x[4]);
    c_entry = make_pattern(t, x[3], x[2]);
    insert(t, a_entry, 1, 0, 0);
    insert(t, b_entry, 2, 0, 0);
    insert(t, d_entry, 3, 0, 0);
    insert(t, c_entry, 4, 0, 0);
    remove(t, d_entry, 0);
    pattern = make_pattern(t, x[0], x[2]);
    insert(t, pattern, 5, 0, 3);
    expect_write("new entry of the second path", t, 1, x[2]);
    clear_tables();

    // the first path returns to S_2 at step 4, and the second to its S_3 at step 5
    t = 2;
    pick_indexes(8, x);
    e_entry[0] = make_pattern(t, x[0], x[1]);
    e_entry[1] = make_pattern(t, x[2], x[1]);
    e_entry[2] = make_pattern(t, x[2], x[3]);
    e_entry[3] = make_pattern(t, x[2], x[3]);
    f_entry = make_pattern(t, x[0], x[4]);
    insert(t, e_entry[0], 10, 0, 0);
    insert(t, e_entry[2], 12, 0, 0);
    insert(t, e_entry[1], 11, 0, 0);
    insert(t, e_entry[3], 13, 0, 0);
    insert(t, f_entry, 14, 0, 0);
    pattern = make_pattern(t, x[0], x[4]);
    insert(t, pattern, 15, 2, 9);

    // the same first path, then a second path that is free at step 3
    remove(t, f_entry, 0);
    g_entry[0] = make_pattern(t, x[5], x[6]);
    g_entry[1] = make_pattern(t, x[7], x[6]);
    f_entry = make_pattern(t, x[5], x[4]);
    holder = make_pattern(t, x[7], x[1]);
    insert(t, g_entry[0], 20, 0, 0);
    insert(t, f_entry, 21, 0, 0);
    insert(t, holder, 22, 0, 0);
    insert(t, g_entry[1], 23, 0, 0);
    remove(t, holder, 0);
    insert(t, pattern, 15, 0, 7);
    expect_write("new entry after a 7-step search", t, 1, x[4]);
    clear_tables();
  endtask

  task automatic test_moves32();
    int t = CHAIN_TABLE;
    int x[$];
    bit [63:0] chain[$];
    bit [63:0] pattern;
    pick_indexes(34, x);
    build_chain(t, DICT_MAX_MOVES, x, chain);
    pattern = make_pattern(t, x[0], x[1]);
    insert(t, pattern, 77, 0, DICT_MAX_MOVES);
    expect_write("new entry after 32 moves", t, 0, x[0]);
    for (int i = 0; i < DICT_MAX_MOVES; i++) begin
      checks++;
      if (model.table_entry[t][(i+1)%2][x[i+1]].pattern != chain[i]) begin
        fail($sformatf("model: occupant %0d did not move on", i));
      end
    end
    clear_tables();

    // 32 moves from the second candidate, whose occupant leads into a 31-entry chain, after a
    // first path that returns to its start at step 2
    t = 1;
    pick_indexes(37, x);
    build_chain(t, DICT_MAX_MOVES - 1, x, chain);
    insert(t, make_pattern(t, x[0], x[34]), 1, 0, 0);
    insert(t, make_pattern(t, x[35], x[36]), 2, 0, 0);
    insert(t, make_pattern(t, x[35], x[36]), 3, 0, 0);
    pattern = make_pattern(t, x[35], x[34]);
    insert(t, pattern, 4, 0, 2 + DICT_MAX_MOVES);
    expect_write("new entry after 34 steps", t, 1, x[34]);
    clear_tables();
  endtask

  task automatic test_moves33();
    int t = CHAIN_TABLE;
    int x[$];
    bit [63:0] chain[$];
    bit [63:0] pattern;
    bit [63:0] second;
    pho_ref_dict_entry_t unchanged[NUM_DICT_TABLES][DICT_HALVES][DICT_HALF_ENTRIES];
    pick_indexes(36, x);
    build_chain(t, DICT_MAX_MOVES + 1, x, chain);
    second = make_pattern(t, x[0], x[35]);
    insert(t, second, 55, 0, 0);
    expect_write("second candidate occupant", t, 1, x[35]);
    unchanged = model.table_entry;
    pattern   = make_pattern(t, x[0], x[35]);
    insert(t, pattern, 66, 2, 2 * DICT_MAX_MOVES);
    for (int h = 0; h < DICT_HALVES; h++) begin
      for (int i = 0; i < DICT_HALF_ENTRIES; i++) begin
        checks++;
        if (mirror[t][h][i].valid != unchanged[t][h][i].valid ||
            (unchanged[t][h][i].valid && mirror[t][h][i].pattern != unchanged[t][h][i].pattern)) begin
          fail($sformatf("failed insert changed half %0d index %0d", h, i));
        end
      end
    end

    // one more free step would have placed it, from the first candidate
    remove(t, chain[DICT_MAX_MOVES], 0);
    insert(t, pattern, 66, 0, DICT_MAX_MOVES);
    clear_tables();
  endtask

  task automatic test_delete_clear();
    bit [63:0] patterns[$];
    bit [63:0] outsider;
    int t = 2;
    int x[$];
    pick_indexes(4, x);
    patterns.push_back(make_pattern(t, x[0], x[1]));
    patterns.push_back(make_pattern(t, x[0], x[2]));
    insert(t, patterns[0], 1, 0, 0);
    insert(t, patterns[1], 2, 0, 0);
    expect_write("second entry in half 1", t, 1, x[2]);

    // same slots, another pattern
    outsider = make_pattern(t, x[0], x[2]);
    remove(t, outsider, 3);
    remove(t, patterns[1] | 64'hffff_0000_0000_0000, 0);
    expect_write("delete from half 1", t, 1, x[2]);
    remove(t, patterns[0], 0);
    expect_write("delete from half 0", t, 0, x[0]);
    remove(t, patterns[0], 3);

    // full tables, cleared in one command
    for (int table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin
      repeat (40) insert(table_index, fresh_pattern(table_index), random_below(2048));
    end
    clear_tables();
    for (int table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin
      checks++;
      if (model.occupancy(table_index) != 0) fail("model not empty after clear");
    end
    insert(t, patterns[0], 4, 0, 0);
    expect_write("insert after clear", t, 0, x[0]);
    remove(t, patterns[0], 0);
    clear_tables();
    clear_tables();
  endtask

  task automatic test_busy();
    int t = CHAIN_TABLE;
    int x[$];
    bit [63:0] chain[$];
    bit [63:0] pattern;

    // during the clear after reset, from its first cycle
    rst_n = 1'b0;
    @(negedge clk);
    release_reset();
    resets++;
    poke(0);
    repeat (100) @(negedge clk);
    poke(1);
    wait_reset_clear();

    // during a long walk and its moves
    pick_indexes(34, x);
    build_chain(t, DICT_MAX_MOVES, x, chain);
    pattern = make_pattern(t, x[0], x[1]);
    fork
      insert(t, pattern, 77, 0, DICT_MAX_MOVES);
      begin
        repeat (3) @(negedge clk);
        poke(t);
        repeat (10) @(negedge clk);
        poke(t);
        repeat (30) @(negedge clk);
        poke(2);
      end
    join

    // during a clear command
    fork
      clear_tables();
      begin
        repeat (3) @(negedge clk);
        poke(1);
        repeat (200) @(negedge clk);
        poke(0);
      end
    join
    insert(0, fresh_pattern(0), 1, 0, 0);
  endtask

  task automatic test_reset();
    int t = CHAIN_TABLE;
    int x[$];
    bit [63:0] chain[$];
    bit [63:0] pattern;
    int stops[3] = '{6, 20, 55};

    foreach (stops[s]) begin
      int unsigned dones_before;
      pick_indexes(34, x);
      build_chain(t, DICT_MAX_MOVES, x, chain);
      pattern = make_pattern(t, x[0], x[1]);
      @(negedge clk);
      tb_dict_cmd = '{
          valid: 1'b1,
          op: DICT_OP_INSERT,
          table_index: DICT_TABLE_IDX_W'(t),
          pattern: pattern,
          id: 11'd9
      };
      @(negedge clk);
      tb_dict_cmd  = '0;
      dones_before = done_pulses;
      repeat (stops[s] - 1) @(negedge clk);
      checks++;
      if (!dict_tb_status.busy)
        fail($sformatf("insert ended before the reset at cycle %0d", stops[s]));

      // reset in the middle of the insert, released between edges
      #2 rst_n = 1'b0;
      resets++;
      repeat (2) @(negedge clk);
      release_reset();
      expect_equal("done pulses of the interrupted insert", done_pulses - dones_before, 0);

      // a command in the first cycle after reset is not taken
      poke(t);
      wait_reset_clear();

      // the first cycle after the clear takes a command
      checks++;
      if (dict_tb_status.busy) fail("busy in the first cycle after the clear");
      insert(t, pattern, 10, 0, 0);
      expect_write("first command after the clear", t, 0, x[0]);
      clear_tables();
    end
  endtask

  task automatic test_random();
    int unsigned attempts = 0;
    int unsigned failures = 0;
    int unsigned total_attempts = 0;
    int unsigned total_failures = 0;
    for (int t = 0; t < NUM_DICT_TABLES; t++) begin
      bit [63:0] live[$];
      attempts = 0;
      failures = 0;
      while (model.occupancy(
          t
      ) < FILL_ENTRIES) begin
        int unsigned choice = random_below(100);
        if (choice < 8 && live.size() != 0) begin
          insert(t, live[random_below(live.size())], random_below(2048), 1, 0);
        end else if (choice < 12 && live.size() != 0) begin
          int pick = random_below(live.size());
          remove(t, live[pick], 0);
          live.delete(pick);
        end else if (choice < 14) begin
          remove(t, fresh_pattern(t), 3);
        end else begin
          bit [63:0] pattern = fresh_pattern(t);
          insert(t, pattern, random_below(2048));
          attempts++;
          if (model.result == 0) live.push_back(pattern);
          else failures++;
        end
        if (attempts > 4 * FILL_ENTRIES) $fatal(1, "table %0d does not fill", t);
      end
      $display("table %0d: %0d of %0d new patterns placed at %0d entries", t, attempts - failures,
               attempts, model.occupancy(t));
      total_attempts += attempts;
      total_failures += failures;
      checks++;
      if (failures * 100 > attempts)
        fail($sformatf("table %0d: %0d of %0d inserts failed", t, failures, attempts));
    end
    placed  = total_attempts - total_failures;
    refused = total_failures;
    clear_tables();
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    commands = 0;
    done_pulses = 0;
    total_writes = 0;
    kept_checks = 0;
    ignored = 0;
    resets = 0;
    placed = 0;
    refused = 0;
    longest = 0;
    watch_kept = 1'b0;
    last_write = '0;
    model = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "dict_insert_results";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'hbf58_476d_1ce4_e5b9);
    if (random_state == 0) random_state = 1;
    repeat (4) void'(random_word());

    start_up();
    case (test_name)
      "dict_insert_results": test_results();
      "dict_insert_cycle": test_cycle();
      "dict_insert_moves32": test_moves32();
      "dict_insert_moves33": test_moves33();
      "dict_insert_delete_clear": test_delete_clear();
      "dict_insert_busy": test_busy();
      "dict_insert_reset": test_reset();
      "dict_insert_random": test_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) @(negedge clk);
    expect_equal("done pulses over the test", done_pulses, commands);

    $display(
        "%s: %0d commands, %0d checks, %0d lookup checks during commands, %0d ignored while busy",
        test_name, commands, checks, kept_checks, ignored);
    $display("  %0d resets, longest placing search %0d steps, %0d placed and %0d refused at random",
             resets, longest, placed, refused);
    if (errors == 0 && checks != 0 && commands != 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
