module tb_prbs #(
    parameter int unsigned BIT_COUNT_W   = 64,
    parameter int unsigned ERROR_COUNT_W = 48,
    parameter int unsigned LOSS_COUNT_W  = 16,
    parameter int unsigned COUNT_LOW_W   = 32
);
  import pho_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ERROR_LATENCY = 1;
  localparam int unsigned STATUS_LATENCY = 2;
  localparam int unsigned SNAPSHOT_LATENCY = 2;
  localparam int unsigned NUM_SEQUENCES = 6;
  localparam longint unsigned BIT_MASK = (BIT_COUNT_W == 64) ? '1 : (64'd1 << BIT_COUNT_W) - 1;
  localparam longint unsigned ERROR_MAX = (64'd1 << ERROR_COUNT_W) - 1;
  localparam int unsigned LOSS_MAX = (1 << LOSS_COUNT_W) - 1;

  // first 64 bits of each sequence from an all-ones seed
  localparam logic [NUM_SEQUENCES-1:0][1:0][WORD_W-1:0] TEST_VECTORS = {
    {32'h3f000000, 32'h70000000},
    {32'h07c03ff0, 32'h007c0000},
    {32'h0f001400, 32'h30004000},
    {32'h43a06ff1, 32'h983c0600},
    {32'hf3c5b948, 32'h26747de0},
    {32'h70be5734, 32'h4f143040}
  };

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                rst_n;
  pho_prbs_cfg_t                       prbs_cfg;
  pho_prbs_cmd_t                       prbs_cmd;
  pho_word_t                           word_s0;
  logic                                down_s0;
  logic             [      WORD_W-1:0] error_s1;
  pho_prbs_status_t                    status;

  pho_prbs_checker #(
      .BIT_COUNT_W  (BIT_COUNT_W),
      .ERROR_COUNT_W(ERROR_COUNT_W),
      .LOSS_COUNT_W (LOSS_COUNT_W),
      .COUNT_LOW_W  (COUNT_LOW_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_prbs_cfg       (prbs_cfg),
      .regs_prbs_cmd       (prbs_cmd),
      .ingress_prbs_word_s0(word_s0),
      .ingress_prbs_down_s0(down_s0),
      .prbs_deskew_error_s1(error_s1),
      .prbs_regs_status    (status)
  );

  // bit-serial sequences: state bit i is the bit n - i UI before the next one
  function automatic int unsigned sequence_length(int unsigned code);
    case (code)
      0: return 7;
      1: return 9;
      2: return 11;
      3: return 15;
      4: return 23;
      default: return 31;
    endcase
  endfunction

  function automatic int unsigned sequence_tap(int unsigned code);
    case (code)
      0: return 6;
      1: return 5;
      2: return 9;
      3: return 14;
      4: return 18;
      default: return 28;
    endcase
  endfunction

  function automatic logic step_bit(ref logic [30:0] state, input int unsigned code);
    int unsigned length;
    logic        next;
    length = sequence_length(code);
    next   = state[0] ^ state[length-sequence_tap(code)];
    state  = (state >> 1) | (31'(next) << (length - 1));
    return next;
  endfunction

  function automatic logic [WORD_W-1:0] step_word(ref logic [30:0] state, input int unsigned code);
    logic [WORD_W-1:0] word;
    for (int k = 0; k < WORD_W; k++) word[k] = step_bit(state, code);
    return word;
  endfunction

  function automatic logic [30:0] seed_ones(int unsigned code);
    return 31'((64'd1 << sequence_length(code)) - 1);
  endfunction

  // transmitter
  logic [30:0] tx_state;
  int unsigned tx_code;
  logic        tx_invert;

  function automatic void tx_start(int unsigned code, logic invert, logic [30:0] seed);
    tx_code   = code;
    tx_invert = invert;
    tx_state  = seed;
  endfunction

  function automatic logic [WORD_W-1:0] tx_word();
    return step_word(tx_state, tx_code) ^ {WORD_W{tx_invert}};
  endfunction

  // reference model of the checker, word by word in the order of the specification
  pho_prbs_cfg_t          m_cfg;
  pho_prbs_state_e        m_mode;
  logic                   m_loaded;
  int unsigned            m_good;
  logic            [30:0] m_gen;
  longint unsigned        m_bits;
  longint unsigned        m_errors;
  int unsigned            m_loss;
  logic                   m_down;
  longint unsigned        m_locked_words;
  longint unsigned        m_losses;

  function automatic void model_reset();
    m_cfg    = '0;
    m_mode   = PRBS_OFF;
    m_loaded = 1'b0;
    m_good   = 0;
    m_gen    = '0;
    m_bits   = 0;
    m_errors = 0;
    m_loss   = 0;
    m_down   = 1'b0;
  endfunction

  function automatic void model_unload();
    m_loaded = 1'b0;
    m_good   = 0;
  endfunction

  // expectations by the cycle in which they must show
  logic            [WORD_W-1:0] exp_error         [int];
  pho_prbs_state_e              exp_state         [int];
  logic                         exp_loss_event    [int];
  int unsigned                  exp_loss_count    [int];
  longint unsigned              exp_bit_snapshot  [int];
  longint unsigned              exp_error_snapshot[int];
  longint unsigned              held_bit_snapshot;
  longint unsigned              held_error_snapshot;
  int                           cycle;
  int                           errors;
  int                           checks;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_cycle(logic valid, logic [WORD_W-1:0] data, logic down,
                                      pho_prbs_cmd_t cmd, pho_prbs_cfg_t cfg_new);
    logic [WORD_W-1:0] error_vector;
    logic              loss;
    logic              rise;
    error_vector = '0;
    loss         = 1'b0;

    if (valid && m_mode != PRBS_OFF) begin
      logic [WORD_W-1:0] received;
      logic [WORD_W-1:0] predicted;
      int unsigned       length;
      int unsigned       target;
      received = data ^ {WORD_W{m_cfg.invert}};
      length   = sequence_length(m_cfg.polynomial);
      if (m_mode == PRBS_SYNC) begin
        if (m_loaded) begin
          logic live;
          live      = m_gen != '0;
          predicted = step_word(m_gen, m_cfg.polynomial);
          target    = (m_cfg.lock_count == 0) ? 1 : m_cfg.lock_count;
          if (predicted == received && live) begin
            m_good++;
            if (m_good >= target) begin
              m_mode = PRBS_LOCKED;
              m_good = 0;
            end
          end else begin
            m_good = 0;
          end
        end
        m_gen    = 31'(received >> (WORD_W - length));
        m_loaded = 1'b1;
      end else begin
        predicted    = step_word(m_gen, m_cfg.polynomial);
        error_vector = received ^ predicted;
        m_bits       = (m_bits + WORD_W) & BIT_MASK;
        m_errors     = m_errors + $countones(error_vector);
        if (m_errors > ERROR_MAX) m_errors = ERROR_MAX;
        m_locked_words++;
        if ($countones(error_vector) > m_cfg.loss_threshold) begin
          m_mode = PRBS_SYNC;
          model_unload();
          loss = 1'b1;
        end
      end
    end

    rise   = down && !m_down;
    m_down = down;
    if (rise || cmd.lane_changed) begin
      if (m_mode == PRBS_LOCKED) loss = 1'b1;
      if (m_mode != PRBS_OFF) begin
        m_mode = PRBS_SYNC;
        model_unload();
      end
    end
    if (loss) begin
      m_losses++;
      if (m_loss < LOSS_MAX) m_loss++;
    end

    if (cmd.snapshot) begin
      exp_bit_snapshot[cycle+SNAPSHOT_LATENCY]   = m_bits;
      exp_error_snapshot[cycle+SNAPSHOT_LATENCY] = m_errors;
    end
    if (cmd.clear) begin
      m_bits   = 0;
      m_errors = 0;
      m_loss   = 0;
    end
    if (cmd.restart) begin
      m_cfg  = cfg_new;
      m_mode = cfg_new.enable ? PRBS_SYNC : PRBS_OFF;
      model_unload();
    end

    exp_error[cycle+ERROR_LATENCY]       = error_vector;
    exp_state[cycle+STATUS_LATENCY]      = m_mode;
    exp_loss_event[cycle+STATUS_LATENCY] = loss;
    exp_loss_count[cycle+STATUS_LATENCY] = m_loss;
  endfunction

  function automatic void check_outputs();
    if (exp_error.exists(cycle)) begin
      checks++;
      if (error_s1 !== exp_error[cycle]) begin
        fail($sformatf("error vector %h, expected %h", error_s1, exp_error[cycle]));
      end
      exp_error.delete(cycle);
    end
    if (exp_state.exists(cycle)) begin
      checks++;
      if (status.state !== exp_state[cycle]) begin
        fail($sformatf("state %0d, expected %0d", status.state, exp_state[cycle]));
      end
      if (status.loss_event !== exp_loss_event[cycle]) begin
        fail($sformatf("loss event %b, expected %b", status.loss_event, exp_loss_event[cycle]));
      end
      if (status.loss_count !== PRBS_LOSS_COUNT_W'(exp_loss_count[cycle])) begin
        fail($sformatf("loss count %0d, expected %0d", status.loss_count, exp_loss_count[cycle]));
      end
      exp_state.delete(cycle);
      exp_loss_event.delete(cycle);
      exp_loss_count.delete(cycle);
    end
    if (exp_bit_snapshot.exists(cycle)) begin
      held_bit_snapshot   = exp_bit_snapshot[cycle];
      held_error_snapshot = exp_error_snapshot[cycle];
      exp_bit_snapshot.delete(cycle);
      exp_error_snapshot.delete(cycle);
    end
    checks++;
    if (status.bit_snapshot !== PRBS_BIT_COUNT_W'(held_bit_snapshot) ||
        status.error_snapshot !== PRBS_ERROR_COUNT_W'(held_error_snapshot)) begin
      fail($sformatf("snapshot bits %0d errors %0d, expected %0d and %0d", status.bit_snapshot,
                     status.error_snapshot, held_bit_snapshot, held_error_snapshot));
    end
  endfunction

  // one cycle of stimulus, checked against the model
  task automatic drive(logic valid, logic [WORD_W-1:0] data, logic down = 1'b0,
                       pho_prbs_cmd_t cmd = '0, pho_prbs_cfg_t cfg_new = prbs_cfg);
    word_s0.valid = valid;
    word_s0.data  = valid ? data : WORD_W'($urandom());
    down_s0       = down;
    prbs_cmd      = cmd;
    prbs_cfg      = cfg_new;
    model_cycle(valid, data, down, cmd, cfg_new);
    @(posedge clk);
    cycle++;
    @(negedge clk);
    check_outputs();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) drive(1'b0, '0);
  endtask

  task automatic command(logic snapshot, logic clear);
    pho_prbs_cmd_t cmd;
    cmd          = '0;
    cmd.snapshot = snapshot;
    cmd.clear    = clear;
    drive(1'b0, '0, 1'b0, cmd);
  endtask

  task automatic configure(logic enable, logic invert, int unsigned code, int unsigned lock_count,
                           int unsigned threshold);
    pho_prbs_cfg_t cfg;
    pho_prbs_cmd_t cmd;
    cfg                = '0;
    cfg.enable         = enable;
    cfg.invert         = invert;
    cfg.polynomial     = pho_prbs_sequence_e'(code);
    cfg.lock_count     = PRBS_LOCK_COUNT_W'(lock_count);
    cfg.loss_threshold = PRBS_THRESHOLD_W'(threshold);
    cmd                = '0;
    cmd.restart        = 1'b1;
    drive(1'b0, '0, 1'b0, cmd, cfg);
  endtask

  // words of the transmitter with the given number of flipped bits each
  task automatic send(int unsigned words, int unsigned flips = 0, int unsigned gap_percent = 0);
    for (int w = 0; w < words; w++) begin
      logic [WORD_W-1:0] data;
      while ($urandom_range(99) < gap_percent) drive(1'b0, '0);
      data = tx_word();
      for (int f = 0; f < flips; f++) data[$urandom_range(WORD_W-1)] ^= 1'b1;
      drive(1'b1, data);
    end
  endtask

  task automatic flip_exactly(int unsigned count);
    logic [WORD_W-1:0] data;
    logic [WORD_W-1:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(WORD_W-1)] = 1'b1;
    data = tx_word() ^ mask;
    drive(1'b1, data);
  endtask

  task automatic expect_state(pho_prbs_state_e state, string where);
    idle(STATUS_LATENCY);
    checks++;
    if (status.state !== state) fail($sformatf("%s: state %0d, expected %0d", where, status.state,
                                               state));
  endtask

  task automatic reset_all();
    rst_n    = 1'b0;
    word_s0  = '0;
    down_s0  = 1'b0;
    prbs_cmd = '0;
    prbs_cfg = '0;
    model_reset();
    exp_error.delete();
    exp_state.delete();
    exp_loss_event.delete();
    exp_loss_count.delete();
    exp_bit_snapshot.delete();
    exp_error_snapshot.delete();
    held_bit_snapshot   = 0;
    held_error_snapshot = 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // test vectors, both polarities, every sequence
  task automatic run_vectors();
    for (int code = 0; code < NUM_SEQUENCES; code++) begin
      logic [30:0] state;
      state = seed_ones(code);
      for (int w = 0; w < 2; w++) begin
        checks++;
        if (step_word(state, code) !== TEST_VECTORS[code][w]) begin
          fail($sformatf("model of sequence %0d misses test vector word %0d", code, w));
        end
      end
      for (int invert = 0; invert < 2; invert++) begin
        longint unsigned errors_before;
        configure(1'b1, invert[0], code, 3, 8);
        tx_start(code, invert[0], seed_ones(code));
        drive(1'b1, TEST_VECTORS[code][0] ^ {WORD_W{invert[0]}});
        drive(1'b1, TEST_VECTORS[code][1] ^ {WORD_W{invert[0]}});
        void'(tx_word());
        void'(tx_word());
        send(3);
        expect_state(PRBS_LOCKED, "test vectors");
        command(1'b0, 1'b1);
        send(20, 1, 20);
        command(1'b1, 1'b0);
        idle(SNAPSHOT_LATENCY);
        checks++;
        errors_before = status.error_snapshot;
        if (errors_before != 20 || status.bit_snapshot != 20 * WORD_W) begin
          fail($sformatf("single errors: %0d errors in %0d bits", errors_before,
                         status.bit_snapshot));
        end
      end
    end
  endtask

  // lock count, a bad word in SYNC, the first word only loading
  task automatic run_lock();
    for (int unsigned lock_count = 0; lock_count < 6; lock_count++) begin
      int unsigned needed;
      needed = (lock_count == 0) ? 1 : lock_count;
      configure(1'b1, 1'b0, lock_count % NUM_SEQUENCES, lock_count, 4);
      tx_start(lock_count % NUM_SEQUENCES, 1'b0, seed_ones(lock_count % NUM_SEQUENCES));
      send(needed);
      expect_state(PRBS_SYNC, "one word short of the lock count");
      send(1);
      expect_state(PRBS_LOCKED, "at the lock count");
      send(2, 1);
    end
    configure(1'b1, 1'b0, 4, 4, 4);
    tx_start(4, 1'b0, seed_ones(4));
    send(3);
    drive(1'b1, tx_word() ^ WORD_W'(1));
    send(3);
    expect_state(PRBS_SYNC, "a bad word restarts the good count");
    send(1);
    expect_state(PRBS_LOCKED, "four good words after the bad one");
  endtask

  // a loss at exactly the threshold and one over
  task automatic run_loss();
    int unsigned thresholds[5] = '{0, 1, 5, 32, 40};
    foreach (thresholds[t]) begin
      int unsigned losses;
      configure(1'b1, 1'b1, 5, 1, thresholds[t]);
      tx_start(5, 1'b1, 31'h1234567);
      send(3);
      losses = status.loss_count;
      flip_exactly(thresholds[t] > 32 ? 32 : thresholds[t]);
      expect_state(PRBS_LOCKED, "errors at the threshold");
      checks++;
      if (status.loss_count != losses) fail("a loss at the threshold");
      if (thresholds[t] < 32) begin
        flip_exactly(thresholds[t] + 1);
        send(1);
        expect_state(PRBS_SYNC, "one error over the threshold");
        checks++;
        if (status.loss_count != losses + 1) fail("no single loss one error over the threshold");
      end
    end
  endtask

  // idle and squelched lanes never lock
  task automatic run_constant();
    for (int code = 0; code < NUM_SEQUENCES; code++) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        configure(1'b1, pattern[1], code, 1, 4);
        for (int w = 0; w < 40; w++) begin
          drive(1'b1, {WORD_W{pattern[0]}});
          checks++;
          if (status.state == PRBS_LOCKED) fail("constant data locked");
        end
        expect_state(PRBS_SYNC, "constant data");
      end
    end
  endtask

  // The low halves are loaded a few words short of their carry, and a snapshot is taken in every
  // cycle around it. Clears and snapshots then meet the carry into the high half.
  // The bound checker keeps its own counts in step with the counters, so both are loaded together,
  // from the model's counts.
  task automatic load_low();
    u_dut.u_prbs_checker_checker.bits_expected_q   = BIT_COUNT_W'(m_bits);
    u_dut.u_prbs_checker_checker.errors_expected_q = (ERROR_COUNT_W + 1)'(m_errors);
    // the increment held ready beside the error bits above the add
    u_dut.u_counters.bit_low_q                     = COUNT_LOW_W'(m_bits);
    u_dut.u_counters.error_low_q                   = COUNT_LOW_W'(m_errors);
    u_dut.u_counters.error_tail_inc_q              = (COUNT_LOW_W - 6)'((m_errors >> 6) + 1);
  endtask

  task automatic preload(longint unsigned bits, longint unsigned error_count);
    command(1'b0, 1'b1);
    idle(6);
    m_bits   = bits;
    m_errors = error_count;
    load_low();
    // each high half with the increment held ready beside it
    u_dut.u_counters.bit_high_q       = (BIT_COUNT_W - COUNT_LOW_W)'(bits >> COUNT_LOW_W);
    u_dut.u_counters.bit_high_inc_q   = (BIT_COUNT_W - COUNT_LOW_W)'((bits >> COUNT_LOW_W) + 1);
    u_dut.u_counters.error_high_q     = (ERROR_COUNT_W - COUNT_LOW_W)'(error_count >> COUNT_LOW_W);
    u_dut.u_counters.error_high_inc_q = (ERROR_COUNT_W - COUNT_LOW_W)'((error_count >> COUNT_LOW_W) + 1);
  endtask

  // The low halves alone are moved up to a few words short of their next carry, so that the high
  // halves take it from the increments that the counters stepped themselves after the last one.
  task automatic preload_low(longint unsigned bits_low, longint unsigned errors_low);
    longint unsigned low_mask;
    low_mask = (64'd1 << COUNT_LOW_W) - 1;
    idle(2);
    if ((m_bits & low_mask) <= bits_low) m_bits = (m_bits & ~low_mask) | bits_low;
    if ((m_errors & low_mask) <= errors_low) m_errors = (m_errors & ~low_mask) | errors_low;
    load_low();
  endtask

  task automatic run_carry();
    longint unsigned low_span;
    pho_prbs_cmd_t   cmd;
    low_span = 64'd1 << COUNT_LOW_W;
    for (int round = 0; round < 6; round++) begin
      configure(1'b1, 1'b0, 3, 1, 32);
      tx_start(3, 1'b0, 31'h5a5a);
      send(3);
      preload(low_span * (round + 1) - 4 * WORD_W, low_span - 40 - round);
      for (int w = 0; w < 12; w++) begin
        logic [WORD_W-1:0] data;
        data = tx_word() ^ WORD_W'($urandom()) & WORD_W'($urandom());
        cmd  = '0;
        cmd.snapshot = 1'b1;
        cmd.clear    = (round == 1 && w == 4) || (round == 2 && w == 5) ||
            (round == 3 && w == 3) || (round == 4 && w == 4 + $urandom_range(2));
        cmd.snapshot = round != 3 || w != 3;
        drive(round == 5 ? 1'($urandom_range(1)) : 1'b1, data, 1'b0, cmd);
      end
      command(1'b1, 1'b0);
      idle(SNAPSHOT_LATENCY);

      // a second carry into each high half, with a snapshot in every cycle around it
      preload_low(low_span - 4 * WORD_W, low_span - 40 - round);
      for (int w = 0; w < 12; w++) begin
        logic [WORD_W-1:0] data;
        data = tx_word() ^ WORD_W'($urandom()) & WORD_W'($urandom());
        cmd  = '0;
        cmd.snapshot = 1'b1;
        drive(1'b1, data, 1'b0, cmd);
      end
      command(1'b1, 1'b0);
      idle(SNAPSHOT_LATENCY);
    end
  endtask

  // saturation of the error and loss counts
  task automatic run_saturate();
    configure(1'b1, 1'b0, 2, 1, 32);
    tx_start(2, 1'b0, seed_ones(2));
    send(3);
    for (int w = 0; w < int'(ERROR_MAX / WORD_W) + 4; w++) begin
      drive(1'b1, ~tx_word());
      if (w % 97 == 0) command(1'b1, 1'b0);
    end
    command(1'b1, 1'b0);
    idle(SNAPSHOT_LATENCY);
    checks++;
    if (longint'(status.error_snapshot) != ERROR_MAX) fail("error count did not saturate");
    for (int loss = 0; loss < LOSS_MAX + 3; loss++) begin
      configure(1'b1, 1'b0, 2, 1, 0);
      send(3);
      send(1, 1);
    end
    idle(STATUS_LATENCY);
    checks++;
    if (status.loss_count != LOSS_MAX) fail("loss count did not saturate");
    command(1'b0, 1'b1);
    idle(STATUS_LATENCY);
  endtask

  // lane down, lane change and restart, in LOCKED and in SYNC
  task automatic run_lane();
    pho_prbs_cmd_t cmd;
    int unsigned   losses;
    configure(1'b1, 1'b0, 1, 2, 4);
    tx_start(1, 1'b0, 31'h1ff);
    send(4);
    losses = status.loss_count;
    repeat (5) drive(1'b0, '0, 1'b1);
    expect_state(PRBS_SYNC, "lane down while locked");
    send(4);
    expect_state(PRBS_LOCKED, "relock after lane down");
    cmd              = '0;
    cmd.lane_changed = 1'b1;
    drive(1'b1, tx_word(), 1'b0, cmd);
    expect_state(PRBS_SYNC, "lane change while locked");
    checks++;
    if (status.loss_count != losses + 2) fail("lane down and lane change not counted once each");
    drive(1'b0, '0, 1'b0, cmd);
    repeat (3) drive(1'b0, '0, 1'b1);
    send(4);
    expect_state(PRBS_LOCKED, "relock after events in SYNC");
    checks++;
    if (status.loss_count != losses + 2) fail("lane events in SYNC counted");
    configure(1'b1, 1'b0, 1, 2, 4);
    expect_state(PRBS_SYNC, "restart while locked");
    send(3);
    configure(1'b0, 1'b0, 1, 2, 4);
    send(5);
    expect_state(PRBS_OFF, "disabled");
    checks++;
    if (status.loss_count != losses + 2) fail("restart counted as a loss");
  endtask

  // random traffic, commands and settings
  task automatic run_random(int unsigned cycles);
    int unsigned code;
    code = $urandom_range(NUM_SEQUENCES - 1);
    tx_start(code, 1'($urandom_range(1)), 31'($urandom()) | 31'd1);
    configure(1'b1, tx_invert, code, $urandom_range(4), $urandom_range(12));
    for (int c = 0; c < int'(cycles); c++) begin
      pho_prbs_cmd_t     cmd;
      pho_prbs_cfg_t     cfg;
      logic              valid;
      logic              down;
      logic [WORD_W-1:0] data;
      cmd          = '0;
      cfg          = prbs_cfg;
      valid        = $urandom_range(99) < 80;
      down         = 1'b0;
      cmd.snapshot = $urandom_range(15) == 0;
      cmd.clear    = $urandom_range(99) == 0;
      if ($urandom_range(299) == 0) cmd.lane_changed = 1'b1;
      if ($urandom_range(499) == 0) begin
        cmd.restart = 1'b1;
        cfg.enable = $urandom_range(5) != 0;
        cfg.invert = 1'($urandom_range(1));
        cfg.polynomial = pho_prbs_sequence_e'($urandom_range(NUM_SEQUENCES - 1));
        cfg.lock_count = PRBS_LOCK_COUNT_W'($urandom_range(4));
        cfg.loss_threshold = PRBS_THRESHOLD_W'($urandom_range(40));
        if ($urandom_range(3) != 0) begin
          tx_start(cfg.polynomial, cfg.invert, 31'($urandom()) | 31'd1);
        end
      end
      if ($urandom_range(999) == 0) begin
        int unsigned stop;
        stop = $urandom_range(8, 2);
        repeat (stop) drive(1'b0, '0, 1'b1);
      end
      data = valid ? tx_word() : '0;
      if ($urandom_range(499) == 0) void'(tx_word());
      if ($urandom_range(9) == 0) data ^= WORD_W'(1) << $urandom_range(WORD_W - 1);
      if ($urandom_range(199) == 0) data ^= WORD_W'($urandom());
      if ($urandom_range(399) == 0) data = '0;
      drive(valid, data, down, cmd, cfg);
    end
  endtask

  task automatic run_reset();
    configure(1'b1, 1'b0, 5, 2, 6);
    tx_start(5, 1'b0, 31'h7abcdef1);
    send(30, 1, 10);
    @(negedge clk);
    reset_all();
    send(5);
    expect_state(PRBS_OFF, "after reset");
    configure(1'b1, 1'b0, 5, 2, 6);
    send(10, 0, 30);
    expect_state(PRBS_LOCKED, "lock after reset");
    command(1'b1, 1'b0);
    idle(SNAPSHOT_LATENCY);
  endtask

  initial begin
    int    seed;
    int    cycles;
    string scenario;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    void'($urandom(seed));

    errors         = 0;
    checks         = 0;
    cycle          = 0;
    m_locked_words = 0;
    m_losses       = 0;
    reset_all();

    if (scenario == "all" || scenario == "vectors") run_vectors();
    if (scenario == "all" || scenario == "lock") run_lock();
    if (scenario == "all" || scenario == "loss") run_loss();
    if (scenario == "all" || scenario == "constant") run_constant();
    if (scenario == "all" || scenario == "lane") run_lane();
    if (scenario == "all" || scenario == "carry") run_carry();
    if (scenario == "saturate") run_saturate();
    if (scenario == "all" || scenario == "reset") run_reset();
    if (scenario == "all" || scenario == "random") run_random(cycles);
    command(1'b1, 1'b0);
    idle(SNAPSHOT_LATENCY + 2);

    $display("scenario %s: checks %0d, locked words %0d, losses %0d", scenario, checks,
             m_locked_words, m_losses);
    if (scenario == "constant") begin
      if (m_locked_words != 0) fail("constant data was checked in LOCKED");
    end else if (m_locked_words == 0) begin
      fail("no word was checked in LOCKED");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
