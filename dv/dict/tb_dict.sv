module tb_dict;
  import pho_pkg::*;

  localparam int unsigned HIT_DEPTH = STAGE_DICT_HIT - STAGE_GROUP_STREAM;
  localparam int unsigned COMMIT_DEPTH = STAGE_GROUP_STREAM;
  localparam int unsigned COMMIT_HOLD_CYCLES = 24;
  localparam int unsigned LIBRARY_MAX = 512;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  // a command must show in lookups of reference cycles that begin after busy falls
  localparam int unsigned SETTLE_AFTER_DONE = STAGE_GROUP_STREAM;
  localparam int unsigned LOOKUP_BYTES = PATTERN_W / BYTE_W;

  typedef logic [NUM_DICT_PORTS-1:0][DICT_POSITION_W-1:0] positions_t;

  typedef struct {
    logic              valid;
    logic [BYTE_W-1:0] data;
  } stream_byte_t;

  // every outcome that the lookup rules allow for one port
  typedef struct {
    bit                   can_miss;
    bit                   hit_allowed[NUM_DICT_TABLES];
    logic [DICT_ID_W-1:0] id[NUM_DICT_TABLES];
    logic [OFFSET_W-1:0]  offset;
    int unsigned          turn;
    int unsigned          start_column;
    bit                   after_relock;
  } port_expect_t;

  typedef struct {
    longint unsigned        due;
    port_expect_t           port[NUM_DICT_PORTS];
    logic [GROUP_IDX_W-1:0] group;
  } cycle_expect_t;

  typedef struct {
    longint unsigned at;
    positions_t      positions;
  } commit_t;

  // a command whose table and pattern may show either way until shortly after done
  typedef struct {
    bit                   active;
    bit                   clear;
    int unsigned          table_index;
    logic [PATTERN_W-1:0] pattern;
    logic [DICT_ID_W-1:0] id;
    pho_dict_op_e         op;
    longint unsigned      settled;
  } command_t;

  logic                                   clk;
  logic                                   rst_n;
  pho_dict_cfg_t                          dict_cfg;
  logic                                   dict_commit;
  pho_dict_cmd_t                          dict_cmd;
  pho_group_stream_t                      stream;
  pho_dict_hit_t     [NUM_DICT_PORTS-1:0] dict_hit;
  logic              [   GROUP_IDX_W-1:0] dict_group;
  pho_dict_status_t                       dict_status;
  logic              [  DICT_INDEX_W-1:0] example_index0;
  logic              [  DICT_INDEX_W-1:0] example_index1;

  pho_dict_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_dict_cfg       (dict_cfg),
      .regs_dict_commit_s0 (dict_commit),
      .regs_dict_cmd       (dict_cmd),
      .group_dict_stream_s4(stream),
      .dict_merge_hit_s7   (dict_hit),
      .dict_merge_group_s7 (dict_group),
      .dict_regs_status    (dict_status)
  );

  // worked example of the hash section
  pho_dict_hash #(
      .LENGTH(16)
  ) u_example_hash (
      .window     (16'h1234),
      .half0_index(example_index0),
      .half1_index(example_index1)
  );

  // model state
  logic            [  PATTERN_W-1:0] library_pattern      [     NUM_DICT_TABLES] [LIBRARY_MAX];
  logic            [  DICT_ID_W-1:0] library_id           [     NUM_DICT_TABLES] [LIBRARY_MAX];
  logic            [  DICT_ID_W-1:0] present              [     NUM_DICT_TABLES] [longint unsigned];
  logic            [  DICT_ID_W-1:0] stale                [     NUM_DICT_TABLES] [longint unsigned];
  stream_byte_t                      upcoming             [                   $];
  cycle_expect_t                     expected             [                   $];
  commit_t                           commits              [                   $];

  longint unsigned                   cycle;
  int unsigned                       errors;
  int unsigned                       lane_count;
  int unsigned                       byte_phase;
  logic            [GROUP_IDX_W-1:0] group;
  int unsigned                       frontier;
  stream_byte_t                      window_bytes         [                   $];

  // the window of the next cycle, planned a cycle ahead for the announced lane count and turn
  int unsigned                       planned_advance;
  bit                                relock_pending;
  bit                                relock_apply;
  int unsigned                       pending_lane_count;
  int unsigned                       pending_byte_phase;
  logic            [GROUP_IDX_W-1:0] pending_group;
  int unsigned                       pending_frontier;
  bit                                pending_keep;
  bit                                switch_at;
  int unsigned                       gap_percent;
  int unsigned                       invalid_percent;
  int unsigned                       fixed_lanes;
  int unsigned                       library_size;
  int unsigned                       command_gap;
  int unsigned                       insert_percent;
  int unsigned                       clear_percent;

  command_t                          commands             [                   $];
  bit                                command_active;
  // no clear shortly before the reset, so that the tables hold entries that go stale
  bit                                clears_held;

  // stream of one repeated pattern, for the reset clear test
  bit                                fill_active;
  logic            [  PATTERN_W-1:0] fill_pattern;
  int unsigned                       fill_index;

  // coverage
  int unsigned                       hits_by_table        [     NUM_DICT_TABLES];
  int unsigned                       longest_over_shorter;
  int unsigned                       hits_past_lane_byte0;
  int unsigned                       hits_by_turn         [             COLUMNS];
  int unsigned                       hits_by_start_column [             COLUMNS];
  int unsigned                       hits_after_relock;
  int unsigned                       old_blocked;
  bit                                relocked;
  int unsigned                       invalid_blocked;
  int unsigned                       range_blocked;
  int unsigned                       stale_blocked;
  int unsigned                       uncertain_windows;
  int unsigned                       results_seen         [                   4];
  longint unsigned                   checked_ports;
  int unsigned                       commits_done;
  int unsigned                       resets_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "watchdog");
  end

  always @(posedge clk) begin
    if (rst_n) cycle++;
  end

  function automatic int unsigned table_bytes(int unsigned table_index);
    return 2 * (table_index + 1);
  endfunction

  function automatic logic [PATTERN_W-1:0] random_pattern(int unsigned table_index);
    logic [PATTERN_W-1:0] value;
    value = {$urandom, $urandom};
    if (table_index < NUM_DICT_TABLES - 1) value &= (64'd1 << (16 * (table_index + 1))) - 1;
    return value;
  endfunction

  // library: some long patterns carry their own last 2, 4 and 6 bytes as shorter patterns
  function automatic void build_library();
    int unsigned next_id;
    next_id = 1;
    for (int unsigned entry = 0; entry < library_size; entry++) begin
      logic [PATTERN_W-1:0] long_pattern;
      long_pattern = random_pattern(3);
      for (int unsigned table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin
        if (entry % 2 == 0) begin
          library_pattern[table_index][entry] = long_pattern >>
              (PATTERN_W - table_bytes(table_index) * BYTE_W);
        end else begin
          library_pattern[table_index][entry] = random_pattern(table_index);
        end
        library_id[table_index][entry] = DICT_ID_W'(next_id);
        next_id++;
      end
    end
  endfunction

  function automatic bit is_uncertain(int unsigned table_index, logic [PATTERN_W-1:0] pattern,
                                      output logic [DICT_ID_W-1:0] id);
    foreach (commands[i]) begin
      if (!commands[i].active && cycle > commands[i].settled) continue;
      if (commands[i].clear) begin
        if (present[table_index].exists(pattern)) begin
          id = present[table_index][pattern];
          return 1'b1;
        end
      end else if (table_index == commands[i].table_index && pattern == commands[i].pattern) begin
        id = present[table_index].exists(pattern) ? present[table_index][pattern] : commands[i].id;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic positions_t positions_for(longint unsigned reference);
    positions_t value;
    for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
      value[port] = DICT_POSITION_W'(port);
    end
    foreach (commits[i]) begin
      if (commits[i].at <= reference) value = commits[i].positions;
    end
    return value;
  endfunction

  // lookup rules applied to the stream window driven in this cycle: aligned byte column c of a
  // position lies in window column c - column_turn, and only columns from start_column up are new
  function automatic cycle_expect_t expect_word(const ref pho_group_stream_t word);
    cycle_expect_t result;
    positions_t    positions;
    positions = positions_for(cycle - COMMIT_DEPTH);
    result.due = cycle + HIT_DEPTH;
    result.group = word.group;
    for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
      int unsigned  position;
      int unsigned  column;
      int unsigned  element;
      bit           decided;
      port_expect_t outcome;
      position = positions[port];
      column = (position / word.lane_count + COLUMNS - word.column_turn) % COLUMNS;
      element = column * word.lane_count + position % word.lane_count;
      outcome.can_miss = 1'b1;
      for (int t = 0; t < NUM_DICT_TABLES; t++) begin
        outcome.hit_allowed[t] = 1'b0;
        outcome.id[t] = '0;
      end
      outcome.offset = OFFSET_W'(BYTE_W * column + word.first_end);
      outcome.turn = word.column_turn;
      outcome.start_column = word.start_column;
      decided = 1'b0;
      for (int t = NUM_DICT_TABLES - 1; t >= 0; t--) begin
        logic        [PATTERN_W-1:0] window;
        bit                          all_valid;
        bit                          uncertain;
        logic        [DICT_ID_W-1:0] uncertain_id;
        int unsigned                 bytes;
        bytes = table_bytes(t);
        window = '0;
        all_valid = 1'b1;
        for (int unsigned b = 0; b < bytes; b++) begin
          int unsigned index;
          index = element + STREAM_HISTORY_BYTES - (bytes - 1) + b;
          window |= PATTERN_W'(word.data[index]) << (8 * b);
          all_valid &= word.byte_valid[index];
        end
        if (stale[t].exists(window) && !present[t].exists(window)) stale_blocked++;
        uncertain = is_uncertain(t, window, uncertain_id);
        if (!present[t].exists(window) && !uncertain) continue;
        if (!word.valid) continue;
        if (position >= 4 * word.lane_count) begin
          range_blocked++;
          continue;
        end
        if (!all_valid) begin
          invalid_blocked++;
          continue;
        end
        if (column < word.start_column) begin
          old_blocked++;
          continue;
        end
        if (decided) begin
          longest_over_shorter++;
          continue;
        end
        outcome.hit_allowed[t] = 1'b1;
        outcome.id[t] = uncertain ? uncertain_id : present[t][window];
        if (uncertain) begin
          uncertain_windows++;
        end else begin
          decided = 1'b1;
          outcome.can_miss = 1'b0;
        end
      end
      outcome.after_relock = relocked;
      result.port[port] = outcome;
    end
    return result;
  endfunction

  function automatic void check_outputs();
    while (expected.size() != 0 && expected[0].due < cycle) void'(expected.pop_front());
    if (expected.size() == 0 || expected[0].due != cycle) begin
      for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
        if (dict_hit[port].hit) begin
          $error("cycle %0d port %0d: hit without a word", cycle, port);
          errors++;
        end
      end
      return;
    end
    if (dict_group !== expected[0].group) begin
      $error("cycle %0d: group %0d, expected %0d", cycle, dict_group, expected[0].group);
      errors++;
    end
    for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
      port_expect_t outcome;
      bit           accepted;
      outcome = expected[0].port[port];
      checked_ports++;
      accepted = 1'b0;
      if (!dict_hit[port].hit) begin
        accepted = outcome.can_miss;
      end else begin
        for (int t = 0; t < NUM_DICT_TABLES; t++) begin
          if (outcome.hit_allowed[t] && dict_hit[port].id == outcome.id[t] &&
              dict_hit[port].position == outcome.offset) begin
            accepted = 1'b1;
            hits_by_table[t]++;
            hits_by_turn[outcome.turn]++;
            hits_by_start_column[outcome.start_column]++;
            if (outcome.offset >= 8) hits_past_lane_byte0++;
            if (outcome.after_relock) hits_after_relock++;
          end
        end
      end
      if (!accepted) begin
        string allowed;
        allowed = $sformatf("miss %0b", outcome.can_miss);
        for (int t = 0; t < NUM_DICT_TABLES; t++) begin
          if (outcome.hit_allowed[t]) allowed = {allowed, $sformatf(", id %0d", outcome.id[t])};
        end
        $error("cycle %0d port %0d: hit %0b id %0d position %0d, allowed %s at position %0d",
               cycle, port, dict_hit[port].hit, dict_hit[port].id, dict_hit[port].position, allowed,
               outcome.offset);
        errors++;
      end
    end
    void'(expected.pop_front());
  endfunction

  // stream bytes: library patterns back to back with short random runs between them
  function automatic void refill();
    while (upcoming.size() < 2 * STREAM_BYTES) begin
      stream_byte_t one;
      if (fill_active) begin
        one.valid = 1'b1;
        one.data  = fill_pattern[8*fill_index+:8];
        fill_index = (fill_index + 1) % LOOKUP_BYTES;
        upcoming.push_back(one);
      end else if ($urandom_range(99) < 70) begin
        int unsigned                 t;
        int unsigned                 entry;
        logic        [PATTERN_W-1:0] pattern;
        t = $urandom_range(NUM_DICT_TABLES - 1);
        entry = $urandom_range(library_size - 1);
        pattern = library_pattern[t][entry];
        for (int unsigned b = 0; b < table_bytes(t); b++) begin
          one.valid = $urandom_range(99) >= invalid_percent;
          one.data  = pattern[8*b+:8];
          upcoming.push_back(one);
        end
      end else begin
        repeat (1 + $urandom_range(
            2
        )) begin
          one.valid = $urandom_range(99) >= invalid_percent;
          one.data  = BYTE_W'($urandom);
          upcoming.push_back(one);
        end
      end
    end
  endfunction

  // a lock of the searched group with a new lane count, marker phase and frontier, which takes
  // effect with the window after the next one, because the next one announces it; a move to
  // another group that is already running keeps a valid history
  function automatic void relock(input bit keep_history = 1'b0);
    int unsigned choices[7] = '{1, 2, 3, 4, 5, 8, 16};
    pending_lane_count = fixed_lanes != 0 ? fixed_lanes : choices[$urandom_range(6)];
    pending_byte_phase = $urandom_range(WORD_W - 1);
    pending_group      = GROUP_IDX_W'($urandom);
    pending_frontier   = $urandom;
    pending_keep       = keep_history;
    relock_pending     = 1'b1;
  endfunction

  function automatic int unsigned next_advance();
    if ($urandom_range(99) < gap_percent) return 0;
    case ($urandom_range(9))
      0, 1, 2, 3, 4: return WORD_W;
      5, 6, 7: return $urandom_range(WORD_W, 1);
      default: return $urandom_range(BYTE_W, 1);
    endcase
  endfunction

  function automatic int unsigned first_end_at(int unsigned phase, int unsigned at);
    return (phase + BYTE_W - 1 + WORD_W - at % WORD_W) % BYTE_W;
  endfunction

  function automatic int unsigned turn_at(int unsigned phase, int unsigned at);
    return ((at + first_end_at(phase, at)) % WORD_W) / BYTE_W;
  endfunction

  task automatic drive_word();
    pho_group_stream_t word;
    int unsigned       advance;
    int unsigned       start;
    int unsigned       first_end;
    int unsigned       start_column;
    int unsigned       next_frontier;

    // the lock announced by the previous window
    relocked = relock_apply;
    if (relock_apply) begin
      lane_count   = pending_lane_count;
      byte_phase   = pending_byte_phase;
      group        = pending_group;
      frontier     = pending_frontier;
      relock_apply = 1'b0;
      if (!pending_keep) window_bytes.delete();
    end
    advance = planned_advance;
    frontier += advance;
    start = WORD_W - advance;
    first_end = first_end_at(byte_phase, frontier);
    start_column = 0;
    while (start_column < COLUMNS && BYTE_W * start_column + first_end < start) start_column++;

    word.valid        = start_column != COLUMNS;
    word.group        = group;
    word.lane_count   = LANE_COUNT_W'(lane_count);
    word.first_end    = BYTE_END_W'(first_end);
    word.column_turn  = COLUMN_IDX_W'(turn_at(byte_phase, frontier));
    word.start_column = START_COLUMN_W'(start_column);
    for (int unsigned element = 0; element < STREAM_WINDOW_BYTES; element++) begin
      word.byte_valid[element] = 1'b1;
      word.data[element] = BYTE_W'($urandom);
    end
    if (word.valid) begin
      int first_index;
      refill();
      for (int unsigned b = 0; b < (COLUMNS - start_column) * lane_count; b++) begin
        window_bytes.push_back(upcoming.pop_front());
      end
      while (window_bytes.size() > STREAM_HISTORY_BYTES + STREAM_BYTES) begin
        void'(window_bytes.pop_front());
      end
      // the last four columns with the seven bytes before them; bytes before the lock are invalid
      first_index = int'(window_bytes.size()) - int'(STREAM_HISTORY_BYTES + 4 * lane_count);
      for (int unsigned k = 0; k < STREAM_HISTORY_BYTES + 4 * lane_count; k++) begin
        if (first_index + int'(k) >= 0) begin
          word.byte_valid[k] = window_bytes[first_index+k].valid;
          word.data[k] = window_bytes[first_index+k].data;
        end else begin
          word.byte_valid[k] = 1'b0;
        end
      end
      // past the group's bytes: more patterns, valid, which no port may report
      for (int unsigned b = 4 * lane_count; b < STREAM_BYTES; b++) begin
        word.byte_valid[STREAM_HISTORY_BYTES+b] = 1'b1;
        word.data[STREAM_HISTORY_BYTES+b] = upcoming[b-4*lane_count].data;
      end
    end else begin
      for (int unsigned element = 0; element < STREAM_WINDOW_BYTES; element++) begin
        word.byte_valid[element] = 1'($urandom);
      end
    end

    // the next window, announced now
    if (relock_pending) begin
      relock_apply   = 1'b1;
      relock_pending = 1'b0;
    end
    planned_advance = next_advance();
    next_frontier = (relock_apply ? pending_frontier : frontier) + planned_advance;
    word.next_lane_count = LANE_COUNT_W'(relock_apply ? pending_lane_count : lane_count);
    word.next_column_turn =
        COLUMN_IDX_W'(turn_at(relock_apply ? pending_byte_phase : byte_phase, next_frontier));

    stream = word;
    expected.push_back(expect_word(word));
  endtask

  task automatic issue_command();
    pho_dict_cmd_t command;
    command_t      record;
    int unsigned   choice;
    int unsigned   entry;
    choice = $urandom_range(99);
    command = '0;
    command.valid = 1'b1;
    command.table_index = DICT_TABLE_IDX_W'($urandom_range(NUM_DICT_TABLES - 1));
    entry = $urandom_range(library_size - 1);
    command.pattern = library_pattern[command.table_index][entry];
    command.id = library_id[command.table_index][entry];
    if (choice < insert_percent) begin
      command.op = DICT_OP_INSERT;
    end else if (choice < 100 - clear_percent || clears_held) begin
      command.op = DICT_OP_DELETE;
    end else begin
      command.op = DICT_OP_CLEAR;
    end
    record.active      = 1'b1;
    record.clear       = command.op == DICT_OP_CLEAR;
    record.table_index = command.table_index;
    record.pattern     = command.pattern;
    record.id          = command.id;
    record.op          = command.op;
    record.settled     = 0;
    commands.push_back(record);
    command_active = 1'b1;
    dict_cmd       = command;
  endtask

  // results update the model once the command is done
  task automatic finish_command();
    command_t record;
    while (commands.size() != 0 && !commands[0].active && commands[0].settled < cycle) begin
      void'(commands.pop_front());
    end
    if (!dict_status.done || !command_active) return;
    results_seen[dict_status.result]++;
    record = commands[$];
    if (record.clear) begin
      for (int unsigned t = 0; t < NUM_DICT_TABLES; t++) present[t].delete();
    end else if (record.op == DICT_OP_INSERT && dict_status.result == DICT_RESULT_DONE) begin
      present[record.table_index][record.pattern] = record.id;
    end else if (record.op == DICT_OP_DELETE && dict_status.result == DICT_RESULT_DONE) begin
      present[record.table_index].delete(record.pattern);
    end
    commands[$].active = 1'b0;
    commands[$].settled = cycle + SETTLE_AFTER_DONE;
    command_active = 1'b0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    resets_done++;
    for (int unsigned t = 0; t < NUM_DICT_TABLES; t++) begin
      stale[t] = present[t];
      present[t].delete();
    end
    expected.delete();
    commits.delete();
    command_active = 1'b0;
    commands.delete();
    dict_cmd = '0;
    dict_commit = 1'b0;
    for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
      dict_cfg.position[port] = DICT_POSITION_W'(port);
    end
    repeat (2 + $urandom_range(3)) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
  endtask

  // one reference cycle of the directed test: outputs, command results, then the next word
  task automatic directed_cycle(input bit commit, input positions_t positions);
    @(negedge clk);
    check_outputs();
    dict_cmd = '0;
    dict_commit = 1'b0;
    finish_command();
    if (commit) begin
      commit_t record;
      record.at = cycle;
      record.positions = positions;
      commits.push_back(record);
      dict_cfg.position = positions;
      dict_commit = 1'b1;
      commits_done++;
    end
    drive_word();
  endtask

  task automatic directed_insert(input int unsigned table_index, input logic [PATTERN_W-1:0] pattern,
                                 input logic [DICT_ID_W-1:0] id, input positions_t positions);
    command_t record;
    while (dict_status.busy || command_active) directed_cycle(1'b0, positions);
    @(negedge clk);
    check_outputs();
    dict_commit = 1'b0;
    finish_command();
    record.active      = 1'b1;
    record.clear       = 1'b0;
    record.table_index = table_index;
    record.pattern     = pattern;
    record.id          = id;
    record.op          = DICT_OP_INSERT;
    record.settled     = 0;
    commands.push_back(record);
    command_active          = 1'b1;
    dict_cmd                = '0;
    dict_cmd.valid          = 1'b1;
    dict_cmd.op             = DICT_OP_INSERT;
    dict_cmd.table_index    = DICT_TABLE_IDX_W'(table_index);
    dict_cmd.pattern        = pattern;
    dict_cmd.id             = id;
    drive_word();
    while (command_active) directed_cycle(1'b0, positions);
    if (dict_status.result !== DICT_RESULT_DONE) begin
      $error("insert of %016h in table %0d: result %0d", pattern, table_index, dict_status.result);
      errors++;
    end
  endtask

  // Entries at index 255 of half 0 in all four tables, which the bench's writer clears last after
  // a reset, looked up at four ports in every word through the clear and past its end. Until busy
  // has fallen no hit may come, and after it the tables are empty, so any hit is a stale entry that
  // a lookup saw before the last clear write.
  task automatic test_clear_edge();
    logic        [PATTERN_W-1:0] pattern;
    positions_t                  positions;
    int unsigned                 hits_before     [NUM_DICT_TABLES];
    longint unsigned             busy_fall;
    longint unsigned             boundary_words;
    bit                          busy_after_reset;

    // byte pairs that cancel, so that every length folds to 0xFF in half 0
    pattern = {$urandom, $urandom};
    pattern[15:8] = ~pattern[7:0];
    pattern[31:24] = pattern[23:16];
    pattern[47:40] = pattern[39:32];
    pattern[63:56] = pattern[55:48];
    for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
      positions[port] = DICT_POSITION_W'(2 * port + 1);
    end
    fixed_lanes = 2;
    gap_percent = 0;
    invalid_percent = 0;
    relock();
    fill_pattern = pattern;
    fill_active = 1'b1;
    fill_index = 0;
    upcoming.delete();

    directed_cycle(1'b1, positions);
    for (int unsigned t = 0; t < NUM_DICT_TABLES; t++) begin
      directed_insert(t, pattern & ((t == NUM_DICT_TABLES - 1) ? '1 :
                                    (64'd1 << (16 * (t + 1))) - 1), DICT_ID_W'(11'h7F0 + t),
                      positions);
    end
    foreach (hits_before[t]) hits_before[t] = hits_by_table[t];
    repeat (40) directed_cycle(1'b0, positions);
    foreach (hits_before[t]) begin
      if (hits_by_table[t] == hits_before[t]) begin
        $error("table %0d: the entry at index 255 was never found before the reset", t);
        errors++;
      end
    end

    apply_reset();
    check_outputs();
    busy_after_reset = dict_status.busy;
    busy_fall = 0;
    boundary_words = 0;
    directed_cycle(1'b1, positions);
    while (busy_fall == 0 || cycle < busy_fall + HIT_DEPTH + STAGE_GROUP_STREAM + 16) begin
      directed_cycle(1'b0, positions);
      if (busy_fall == 0 && !dict_status.busy) busy_fall = cycle;
      if (busy_fall != 0 && cycle <= busy_fall + STAGE_GROUP_STREAM + 4) boundary_words++;
      if (cycle > 4000) begin
        $error("the clear after reset still busy at cycle %0d", cycle);
        errors++;
        break;
      end
    end
    repeat (HIT_DEPTH + 1) directed_cycle(1'b0, positions);
    if (!busy_after_reset || busy_fall == 0 || boundary_words < 8) begin
      $error("clear after reset: busy %0b after reset, fell at cycle %0d, %0d words at its end",
             busy_after_reset, busy_fall, boundary_words);
      errors++;
    end
    $display("clear after reset: busy fell at cycle %0d, %0d stale windows looked up", busy_fall,
             stale_blocked);
    fill_active = 1'b0;
  endtask

  initial begin
    longint unsigned cycles;
    longint unsigned next_commit;
    longint unsigned next_command;
    longint unsigned next_relock;
    longint unsigned reset_at;
    int unsigned     seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    if (!$value$plusargs("lanes=%d", fixed_lanes)) fixed_lanes = 0;
    if (!$value$plusargs("gap_percent=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("invalid_percent=%d", invalid_percent)) invalid_percent = 2;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = cycles / 2;
    if (!$value$plusargs("library=%d", library_size)) library_size = 48;
    if (!$value$plusargs("command_gap=%d", command_gap)) command_gap = 30;
    if (!$value$plusargs("insert_percent=%d", insert_percent)) insert_percent = 75;
    if (!$value$plusargs("clear_percent=%d", clear_percent)) clear_percent = 2;
    if (library_size > LIBRARY_MAX) library_size = LIBRARY_MAX;

    errors = 0;
    cycle = 0;
    checked_ports = 0;
    commits_done = 0;
    resets_done = 0;
    longest_over_shorter = 0;
    hits_past_lane_byte0 = 0;
    invalid_blocked = 0;
    range_blocked = 0;
    stale_blocked = 0;
    uncertain_windows = 0;
    foreach (hits_by_table[t]) hits_by_table[t] = 0;
    foreach (hits_by_turn[w]) hits_by_turn[w] = 0;
    foreach (hits_by_start_column[w]) hits_by_start_column[w] = 0;
    hits_after_relock = 0;
    old_blocked = 0;
    relocked = 1'b0;
    foreach (results_seen[r]) results_seen[r] = 0;
    command_active = 1'b0;
    clears_held = 1'b0;
    dict_cmd = '0;
    dict_commit = 1'b0;
    stream = '0;
    dict_cfg = '0;
    for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
      dict_cfg.position[port] = DICT_POSITION_W'(port);
    end
    build_library();
    relock();
    relock_pending  = 1'b0;
    relock_apply    = 1'b1;
    switch_at       = 1'b0;
    planned_advance = WORD_W;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    #1;
    if (example_index0 !== 8'h26 || example_index1 !== 8'h36) begin
      $error("hash of 0x1234: h0 %h h1 %h, expected 26 and 36", example_index0, example_index1);
      errors++;
    end

    fill_active = 1'b0;
    fill_index = 0;
    if ($test$plusargs("clear_edge")) begin
      test_clear_edge();
      cycles = 0;
    end

    next_commit  = 40;
    next_command = 10;
    next_relock  = 300;
    for (longint unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      check_outputs();
      dict_cmd = '0;
      dict_commit = 1'b0;
      finish_command();

      clears_held = step < reset_at && step + 1000 >= reset_at;
      if (step == reset_at) begin
        apply_reset();
        next_commit  = cycle + 40;
        next_command = cycle + 10;
        check_outputs();
      end

      if (cycle >= next_relock) begin
        relock(switch_at || $urandom_range(1) == 0);
        switch_at   = 1'b0;
        next_relock = cycle + 30 + $urandom_range(150);
      end

      if (cycle >= next_commit) begin
        commit_t commit;
        commit.at = cycle;
        for (int unsigned port = 0; port < NUM_DICT_PORTS; port++) begin
          int unsigned choice;
          choice = $urandom_range(99);
          if (choice < 80) begin
            commit.positions[port] = DICT_POSITION_W'($urandom_range(4 * lane_count - 1));
          end else if (choice < 90) begin
            commit.positions[port] = DICT_POSITION_W'(4 * lane_count + $urandom_range(3));
          end else begin
            commit.positions[port] = DICT_POSITION_W'($urandom_range(63));
          end
        end
        if ($urandom_range(3) == 0) commit.positions[1] = commit.positions[0];
        commits.push_back(commit);
        dict_cfg.position = commit.positions;
        dict_cfg.group = GROUP_IDX_W'($urandom);
        dict_commit = 1'b1;
        commits_done++;
        next_commit = cycle + COMMIT_HOLD_CYCLES + $urandom_range(150);
        // a commit to another group, whose first window takes the new positions
        if ($urandom_range(2) == 0) begin
          next_relock = cycle + COMMIT_DEPTH - 1;
          switch_at   = 1'b1;
        end
      end

      if (cycle >= next_command && !dict_status.busy && !command_active) begin
        issue_command();
        next_command = cycle + 1 + $urandom_range(command_gap);
      end

      drive_word();
    end

    repeat (HIT_DEPTH + 1) begin
      @(negedge clk);
      check_outputs();
      dict_cmd = '0;
      stream = '0;
      finish_command();
    end

    $display("checked %0d port results, %0d commits, %0d resets", checked_ports, commits_done,
             resets_done);
    $display("hits by table %0d %0d %0d %0d, past lane byte 0 %0d", hits_by_table[0],
             hits_by_table[1], hits_by_table[2], hits_by_table[3], hits_past_lane_byte0);
    $display(
        "longest over shorter %0d, invalid byte %0d, out of range %0d, stale %0d, uncertain %0d",
        longest_over_shorter, invalid_blocked, range_blocked, stale_blocked, uncertain_windows);
    $display("results done %0d present %0d failed %0d not found %0d", results_seen[0],
             results_seen[1], results_seen[2], results_seen[3]);
    $display("hits by column turn %0d %0d %0d %0d, by start column %0d %0d %0d %0d",
             hits_by_turn[0], hits_by_turn[1], hits_by_turn[2], hits_by_turn[3],
             hits_by_start_column[0], hits_by_start_column[1], hits_by_start_column[2],
             hits_by_start_column[3]);
    $display("hits in the first window of a lock %0d, old columns blocked %0d", hits_after_relock,
             old_blocked);

    // a run that never reached a case has not tested it
    if ($test$plusargs("clear_edge")) begin
      if (stale_blocked == 0) begin
        $error("no stale entry was streamed after the reset");
        errors++;
      end
    end else begin
    for (int unsigned t = 0; t < NUM_DICT_TABLES; t++) begin
      if (hits_by_table[t] == 0) begin
        $error("no hit in table %0d", t);
        errors++;
      end
    end
    if (old_blocked == 0) begin
      $error("no lookup was blocked by an old column");
      errors++;
    end
    if ($test$plusargs("window_cover")) begin
      for (int unsigned w = 0; w < COLUMNS; w++) begin
        if (hits_by_turn[w] == 0 || hits_by_start_column[w] == 0) begin
          $error("no hit with column turn or start column %0d", w);
          errors++;
        end
      end
      if (hits_after_relock == 0) begin
        $error("no hit in the first window of a lock");
        errors++;
      end
    end
    if (longest_over_shorter == 0 || invalid_blocked == 0 || hits_past_lane_byte0 == 0 ||
        commits_done == 0 || (fixed_lanes != MAX_LANES && range_blocked == 0)) begin
      $error("a lookup case was not reached");
      errors++;
    end
    if (resets_done != 0 && stale_blocked == 0) begin
      $error("no stale entry was streamed after the reset");
      errors++;
    end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
