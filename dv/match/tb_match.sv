module tb_match #(
    parameter int unsigned NUM_LANES = 16
);
  import pho_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned DIRECTED_CYCLES = 400;
  localparam int unsigned HIT_DEPTH = STAGE_LANE_HIT - STAGE_ALIGNED;
  localparam int unsigned SHADOW_HOLD_CYCLES = 24;
  localparam int unsigned RING = 8;
  localparam int unsigned RECENT_W = 128;

  typedef logic [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] hits_t;
  typedef pho_match_cfg_t [NUM_LANE_MATCHERS-1:0] cfg_set_t;
  typedef pho_aligned_word_t [NUM_LANES-1:0] words_t;

  // bit-serial reference model and lane stimulus; methods keep the simulator builds small
  class match_bench;
    cfg_set_t                       cfg;
    logic            [RECENT_W-1:0] recent             [NUM_LANES];
    int unsigned                    bits_since_first   [NUM_LANES];
    int unsigned                    data_mode          [NUM_LANES];
    int unsigned                    valid_percent      [NUM_LANES];
    int unsigned                    period             [NUM_LANES];
    logic            [        63:0] period_bits        [NUM_LANES];
    int unsigned                    period_phase       [NUM_LANES];
    bit                             need_first         [NUM_LANES];
    longint unsigned                expected_hits;
    longint unsigned                expected_misses;
    longint unsigned                three_word_hits;
    longint unsigned                history_blocked;
    longint unsigned                not_equal_hits;
    longint unsigned                empty_mask_windows;
    int unsigned                    errors;

    function new();
      cfg = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        recent[lane]           = '0;
        bits_since_first[lane] = 0;
        need_first[lane]       = 1'b1;
        data_mode[lane]        = 3;
        valid_percent[lane]    = 100;
        period[lane]           = 1;
        period_bits[lane]      = '0;
        period_phase[lane]     = 0;
      end
      expected_hits      = 0;
      expected_misses    = 0;
      three_word_hits    = 0;
      history_blocked    = 0;
      not_equal_hits     = 0;
      empty_mask_windows = 0;
      errors             = 0;
    endfunction

    static function int unsigned clamp_length(logic [PATTERN_LEN_W-1:0] length);
      int unsigned value;
      value = int'(length);
      if (value < PATTERN_MIN_LEN) return PATTERN_MIN_LEN;
      if (value > PATTERN_W) return PATTERN_W;
      return value;
    endfunction

    // one aligned word, one bit at a time
    function void model_word(int lane, logic first, logic [WORD_W-1:0] data, ref hits_t hits);
      if (first) bits_since_first[lane] = 0;
      for (int o = 0; o < WORD_W; o++) begin
        recent[lane] = {recent[lane][RECENT_W-2:0], data[o]};
        if (bits_since_first[lane] < RECENT_W) bits_since_first[lane]++;
        for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
          int unsigned    m;
          int unsigned    length;
          bit             differ;
          bit             compared;
          pho_match_cfg_t setup;
          bit             hit;
          m        = lane * MATCHERS_PER_LANE + k;
          setup    = cfg[m];
          length   = clamp_length(setup.length);
          differ   = 1'b0;
          compared = 1'b0;
          // window bit j is the j-th of the length bits, earliest first
          for (int j = 0; j < length; j++) begin
            if (setup.mask[j]) compared = 1'b1;
            if (setup.mask[j] && recent[lane][length-1-j] != setup.pattern[j]) begin
              differ = 1'b1;
              break;
            end
          end
          hit = setup.not_equal ? differ : !differ;
          // a matcher without a compared bit never hits, in either mode
          if (!compared) begin
            if (bits_since_first[lane] >= length) empty_mask_windows++;
            hit = 1'b0;
          end
          if (bits_since_first[lane] < length) begin
            if (hit) history_blocked++;
            hit = 1'b0;
          end
          hits[m][o] = hit;
          if (hit) begin
            expected_hits++;
            if (length > o + 1 + WORD_W) three_word_hits++;
            if (setup.not_equal) not_equal_hits++;
          end else begin
            expected_misses++;
          end
        end
      end
    endfunction

    function logic [WORD_W-1:0] next_data(int lane);
      logic [WORD_W-1:0] data;
      case (data_mode[lane])
        0: data = $urandom();
        1: begin
          for (int o = 0; o < WORD_W; o++) begin
            data[o] = period_bits[lane][period_phase[lane]];
            period_phase[lane]++;
            if (period_phase[lane] == period[lane]) period_phase[lane] = 0;
          end
        end
        2: begin
          data = '0;
          for (int o = 0; o < WORD_W; o++) data[o] = $urandom_range(15) == 0;
        end
        default: data = {WORD_W{data_mode[lane][0]}};
      endcase
      return data;
    endfunction

    static function logic [PATTERN_W-1:0] random_mask();
      logic [PATTERN_W-1:0] mask;
      case ($urandom_range(
          9
      ))
        0, 1, 2: mask = '1;
        3, 4, 5: mask = {$urandom(), $urandom()};
        6, 7: begin
          mask = '0;
          for (int j = 0; j < PATTERN_W; j++) mask[j] = $urandom_range(7) == 0;
        end
        8: mask = {$urandom(), $urandom()} & {$urandom(), $urandom()} & {$urandom(), $urandom()};
        default: mask = '0;
      endcase
      return mask;
    endfunction

    static function logic [PATTERN_LEN_W-1:0] random_length();
      case ($urandom_range(
          9
      ))
        0: return PATTERN_LEN_W'($urandom_range(PATTERN_MIN_LEN - 1));
        1: return PATTERN_LEN_W'($urandom_range((1 << PATTERN_LEN_W) - 1, PATTERN_W + 1));
        2: return PATTERN_LEN_W'(PATTERN_W);
        3: return PATTERN_LEN_W'(PATTERN_MIN_LEN);
        default: return PATTERN_LEN_W'($urandom_range(PATTERN_W, PATTERN_MIN_LEN));
      endcase
    endfunction

    // patterns are often taken from the stream itself, so periodic lanes hit again
    function pho_match_cfg_t random_cfg(int lane);
      pho_match_cfg_t setup;
      int unsigned    length;
      setup.length    = random_length();
      setup.mask      = random_mask();
      setup.not_equal = $urandom_range(3) == 0;
      setup.pattern   = {$urandom(), $urandom()};
      length          = clamp_length(setup.length);
      if (lane < NUM_LANES && $urandom_range(2) != 0) begin
        for (int j = 0; j < length; j++) setup.pattern[j] = recent[lane][length-1-j];
      end
      return setup;
    endfunction

    // the two setups of the directed phase on all-ones lanes: every window hits, or the mask is
    // empty and none does
    static function cfg_set_t directed_cfg(bit all_hit);
      cfg_set_t setups;
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
        setups[m].not_equal = 1'($urandom_range(1));
        setups[m].pattern   = setups[m].not_equal ? '0 : '1;
        setups[m].mask      = all_hit ? {$urandom(), $urandom()} | PATTERN_W'(1) : '0;
        setups[m].length    = PATTERN_LEN_W'($urandom_range(PATTERN_W, PATTERN_MIN_LEN));
      end
      return setups;
    endfunction

    function void new_segment();
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data_mode[lane] = $urandom_range(4);
        case ($urandom_range(
            4
        ))
          0: valid_percent[lane] = 30;
          1: valid_percent[lane] = 60;
          2: valid_percent[lane] = 90;
          default: valid_percent[lane] = 100;
        endcase
        period[lane]       = $urandom_range(40, 1);
        period_bits[lane]  = {$urandom(), $urandom()};
        period_phase[lane] = 0;
        if ($urandom_range(1) == 0) need_first[lane] = 1'b1;
      end
    endfunction

    // the words of one cycle on every lane, with gaps and history resets
    function void drive_words(int cycle, ref words_t words, ref hits_t hits);
      hits = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit valid;
        valid = cycle > STAGE_ALIGNED && $urandom_range(99) < valid_percent[lane];
        if (cycle < DIRECTED_CYCLES) valid = cycle > STAGE_ALIGNED && $urandom_range(9) != 0;
        words[lane].valid = valid;
        words[lane].first = 1'b0;
        words[lane].data  = $urandom();
        if (valid) begin
          if ($urandom_range(149) == 0) need_first[lane] = 1'b1;
          words[lane].first = need_first[lane];
          need_first[lane]  = 1'b0;
          words[lane].data  = next_data(lane);
          model_word(lane, words[lane].first, words[lane].data, hits);
        end else if ($urandom_range(1) == 0) begin
          words[lane].first = 1'b1;
        end
      end
    endfunction

    function void check_hits(int cycle, hits_t seen, hits_t want);
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
        if (seen[m] !== want[m]) begin
          errors++;
          $error("cycle %0d matcher %0d: hits %h, expected %h (cfg %p)", cycle, m, seen[m],
                 want[m], cfg[m]);
        end
      end
    endfunction
  endclass

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic     rst_n;
  cfg_set_t shadow_cfg;
  logic     commit_s0;
  words_t   word_s3;
  hits_t    hit_s7;

  pho_lane_match_array #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_match_cfg      (shadow_cfg),
      .regs_match_commit_s0(commit_s0),
      .deskew_match_word_s3(word_s3),
      .match_merge_hit_s7  (hit_s7)
  );

  match_bench  bench;
  cfg_set_t    pending_cfg   [   $];
  int          pending_cycle [   $];
  hits_t       expected      [RING];
  bit          expected_known[RING];
  int unsigned checks;
  int unsigned errors;
  int unsigned commits;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned next_commit;
    int unsigned last_commit;
    bit          directed_all_hit;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    void'($urandom(seed));

    bench   = new();
    checks  = 0;
    errors  = 0;
    commits = 0;
    for (int r = 0; r < RING; r++) expected_known[r] = 1'b0;

    directed_all_hit = 1'b1;
    shadow_cfg       = match_bench::directed_cfg(directed_all_hit);
    commit_s0        = 1'b0;
    word_s3          = '0;
    rst_n            = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n       = 1'b1;
    next_commit = $urandom_range(30, 10);
    last_commit = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      hits_t  hits;
      words_t words;

      // the output of this cycle
      if (expected_known[cycle%RING]) begin
        checks++;
        bench.check_hits(cycle, hit_s7, expected[cycle%RING]);
      end

      // setup and commit
      commit_s0 = 1'b0;
      if (cycle == next_commit) begin
        commit_s0 = 1'b1;
        pending_cfg.push_back(shadow_cfg);
        pending_cycle.push_back(cycle);
        last_commit = cycle;
        commits++;
        if (cycle < DIRECTED_CYCLES) next_commit = cycle + $urandom_range(12, 4);
        else next_commit = cycle + $urandom_range(60, SHADOW_HOLD_CYCLES);
      end else if (cycle < DIRECTED_CYCLES) begin
        if (cycle == last_commit + STAGE_LANE_HIT) begin
          directed_all_hit = !directed_all_hit;
          shadow_cfg = match_bench::directed_cfg(directed_all_hit);
        end
      end else if (cycle >= last_commit + SHADOW_HOLD_CYCLES && $urandom_range(7) == 0) begin
        int unsigned m;
        m = $urandom_range(NUM_LANE_MATCHERS - 1);
        shadow_cfg[m] = bench.random_cfg(m / MATCHERS_PER_LANE);
      end
      if (cycle == DIRECTED_CYCLES) bench.new_segment();
      if (cycle > DIRECTED_CYCLES && $urandom_range(399) == 0) bench.new_segment();

      // the words of reference cycle cycle-3 use the setup committed at or before that cycle
      while (pending_cycle.size() > 0 && pending_cycle[0] + STAGE_ALIGNED <= cycle) begin
        bench.cfg = pending_cfg.pop_front();
        void'(pending_cycle.pop_front());
      end

      words = word_s3;
      bench.drive_words(cycle, words, hits);
      word_s3                                = words;
      expected[(cycle+HIT_DEPTH)%RING]       = hits;
      expected_known[(cycle+HIT_DEPTH)%RING] = cycle >= 1;

      @(negedge clk);
    end

    errors += bench.errors;
    $display("checks %0d, commits %0d, hits %0d, misses %0d, three-word hits %0d", checks, commits,
             bench.expected_hits, bench.expected_misses, bench.three_word_hits);
    $display("history-blocked windows %0d, not-equal hits %0d, empty-mask windows %0d",
             bench.history_blocked, bench.not_equal_hits, bench.empty_mask_windows);
    if (bench.expected_hits == 0 || bench.expected_misses == 0) begin
      fail("no hits or no misses were expected");
    end
    if (bench.three_word_hits == 0) fail("no hit spanned three words");
    if (bench.history_blocked == 0) fail("no window was blocked by the first-word history reset");
    if (bench.not_equal_hits == 0) fail("no not-equal hit");
    if (bench.empty_mask_windows == 0) fail("no window met a matcher with an empty mask");
    if (commits < 10) fail("too few commits");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
