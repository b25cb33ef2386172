module tb_match #(
    parameter int unsigned NUM_LANES = 16
);
  import pho_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned HIT_DEPTH = STAGE_LANE_HIT - STAGE_ALIGNED;
  localparam int unsigned SHADOW_HOLD_CYCLES = 24;
  localparam int unsigned RING = 8;
  localparam int unsigned RECENT_W = 192;
  localparam int unsigned PAIRS_PER_LANE = MATCHERS_PER_LANE / 2;
  localparam int unsigned HEAD_BACK = 64;
  localparam int unsigned LENGTH_VALUES = 1 << PATTERN_LEN_W;

  typedef logic [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] hits_t;
  typedef pho_match_cfg_t [NUM_LANE_MATCHERS-1:0] cfg_set_t;
  typedef pho_lane_window_t [NUM_LANES-1:0] windows_t;

  // bit-serial reference model and lane stimulus; methods keep the simulator builds small
  class match_bench;
    cfg_set_t                       cfg;
    logic            [RECENT_W-1:0] recent                [    NUM_LANES];
    int unsigned                    bits_since_first      [    NUM_LANES];
    int unsigned                    data_mode             [    NUM_LANES];
    int unsigned                    valid_percent         [    NUM_LANES];
    int unsigned                    advance_mode          [    NUM_LANES];
    int unsigned                    period                [    NUM_LANES];
    logic            [        63:0] period_bits           [    NUM_LANES];
    int unsigned                    period_phase          [    NUM_LANES];
    bit                             need_first            [    NUM_LANES];
    longint unsigned                expected_hits;
    longint unsigned                expected_misses;
    longint unsigned                three_word_hits;
    longint unsigned                history_blocked;
    longint unsigned                not_equal_hits;
    longint unsigned                empty_mask_windows;
    longint unsigned                partial_windows;
    longint unsigned                gap_windows;
    longint unsigned                partial_hits;
    longint unsigned                hits_at_start;
    longint unsigned                first_partial;
    longint unsigned                first_empty;
    longint unsigned                partial_blocked;
    bit                             steady;
    bit                             start_seen            [   WORD_W+1];
    int unsigned                    errors;
    int unsigned                    directed_cycles;
    bit                             chain_enabled;
    int unsigned                    next_head_length;
    logic            [  WORD_W-1:0] pair_hit_offsets;
    bit                             head_length_hit       [LENGTH_VALUES];
    longint unsigned                pair_equal_hits;
    longint unsigned                pair_not_equal_hits;
    longint unsigned                head_only_hits;
    longint unsigned                tail_only_hits;
    longint unsigned                pair_empty_windows;
    longint unsigned                pair_blocked;
    longint unsigned                pair_first_reach_hits;
    longint unsigned                pair_shift_sensitive;
    longint unsigned                reserved_chain_hits;
    int unsigned                    chain_set_commits;
    int unsigned                    chain_clear_commits;

    function new();
      cfg = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        recent[lane]           = '0;
        bits_since_first[lane] = 0;
        need_first[lane]       = 1'b1;
        data_mode[lane]        = 3;
        valid_percent[lane]    = 100;
        advance_mode[lane]     = 0;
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
      partial_windows    = 0;
      gap_windows        = 0;
      partial_hits       = 0;
      hits_at_start      = 0;
      first_partial      = 0;
      first_empty        = 0;
      partial_blocked    = 0;
      steady             = 1'b0;
      for (int s = 0; s <= WORD_W; s++) start_seen[s] = 1'b0;
      errors             = 0;
      chain_enabled      = 1'b0;
      directed_cycles    = 400;
      next_head_length   = 0;
      pair_hit_offsets   = '0;
      for (int v = 0; v < LENGTH_VALUES; v++) head_length_hit[v] = 1'b0;
      pair_equal_hits       = 0;
      pair_not_equal_hits   = 0;
      head_only_hits        = 0;
      tail_only_hits        = 0;
      pair_empty_windows    = 0;
      pair_blocked          = 0;
      pair_first_reach_hits = 0;
      pair_shift_sensitive  = 0;
      reserved_chain_hits   = 0;
      chain_set_commits     = 0;
      chain_clear_commits   = 0;
    endfunction

    // a chained head takes 1 to 64 bits
    static function int unsigned head_length(logic [PATTERN_LEN_W-1:0] length);
      if (length == 0) return 1;
      if (int'(length) > PATTERN_W) return PATTERN_W;
      return int'(length);
    endfunction

    // the newest 64 bits against the tail, then the head's bits that end back bits earlier;
    // compared tells whether any mask bit took part
    function bit pair_differs(int lane, pho_match_cfg_t head, pho_match_cfg_t tail,
                              int unsigned back, output bit compared);
      int unsigned length;
      length   = head_length(head.length);
      compared = 1'b0;
      for (int j = 0; j < PATTERN_W; j++) begin
        if (tail.mask[j]) begin
          compared = 1'b1;
          if (recent[lane][PATTERN_W-1-j] != tail.pattern[j]) return 1'b1;
        end
      end
      for (int j = 0; j < length; j++) begin
        if (head.mask[j]) begin
          compared = 1'b1;
          if (recent[lane][back+length-1-j] != head.pattern[j]) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // the pair's outcome at the newest bit, counted in the chained figures
    function bit pair_hit(int lane, int pair, int o);
      pho_match_cfg_t head;
      pho_match_cfg_t tail;
      int unsigned    span;
      bit             differ;
      bit             compared;
      bit             hit;
      head   = cfg[lane*MATCHERS_PER_LANE+2*pair];
      tail   = cfg[lane*MATCHERS_PER_LANE+2*pair+1];
      span   = PATTERN_W + head_length(head.length);
      differ = pair_differs(lane, head, tail, HEAD_BACK, compared);
      hit    = tail.not_equal ? differ : !differ;
      if (!compared) begin
        if (bits_since_first[lane] >= span) pair_empty_windows++;
        return 1'b0;
      end
      if (bits_since_first[lane] < span) begin
        if (hit) pair_blocked++;
        return 1'b0;
      end

      // windows whose outcome a head misplaced by one UI or by one word would change
      if (bits_since_first[lane] >= span + WORD_W) begin
        bit shifted_compared;
        if (pair_differs(
                lane, head, tail, HEAD_BACK - 1, shifted_compared
            ) != differ || pair_differs(
                lane, head, tail, HEAD_BACK + WORD_W, shifted_compared
            ) != differ) begin
          pair_shift_sensitive++;
        end
      end

      if (hit) begin
        pair_hit_offsets[o]          = 1'b1;
        head_length_hit[head.length] = 1'b1;
        if (tail.not_equal) pair_not_equal_hits++;
        else pair_equal_hits++;
        if (tail.mask == '0) head_only_hits++;
        if ((head.mask & ((PATTERN_W'(1) << head_length(head.length)) - 1)) == '0) begin
          tail_only_hits++;
        end
        if (bits_since_first[lane] == span) pair_first_reach_hits++;
      end
      return hit;
    endfunction

    static function int unsigned clamp_length(logic [PATTERN_LEN_W-1:0] length);
      int unsigned value;
      value = int'(length);
      if (value < PATTERN_MIN_LEN) return PATTERN_MIN_LEN;
      if (value > PATTERN_W) return PATTERN_W;
      return value;
    endfunction

    // the new bits of one window, one bit at a time
    function void model_window(int lane, pho_lane_window_t window, ref hits_t hits);
      if (window.first) bits_since_first[lane] = 0;
      for (int o = int'(window.start); o < WORD_W; o++) begin
        recent[lane] = {recent[lane][RECENT_W-2:0], window.data[o]};
        if (bits_since_first[lane] < RECENT_W) bits_since_first[lane]++;
        for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
          int unsigned    m;
          int unsigned    length;
          bit             differ;
          bit             compared;
          pho_match_cfg_t setup;
          bit             hit;
          m     = lane * MATCHERS_PER_LANE + k;
          setup = cfg[m];
          if (k % 2 == 1 && setup.chain) begin
            hit        = pair_hit(lane, k / 2, o);
            hits[m][o] = hit;
            if (hit) expected_hits++;
            else expected_misses++;
            continue;
          end
          if (k % 2 == 0 && cfg[m+1].chain) begin
            hits[m][o] = 1'b0;
            expected_misses++;
            continue;
          end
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
            if (hit && window.start != 0) partial_blocked++;
            hit = 1'b0;
          end
          hits[m][o] = hit;
          if (hit && k % 2 == 0 && setup.chain) reserved_chain_hits++;
          if (hit) begin
            expected_hits++;
            if (length > o + 1 + WORD_W) three_word_hits++;
            if (setup.not_equal) not_equal_hits++;
          end else begin
            expected_misses++;
          end
        end
        if (window.start != 0) begin
          for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
            if (hits[lane*MATCHERS_PER_LANE+k][o]) begin
              partial_hits++;
              if (o == int'(window.start)) hits_at_start++;
            end
          end
        end
      end
    endfunction

    // the stream's next bits at positions start to 31, and zero below
    function logic [WORD_W-1:0] next_data(int lane, int unsigned start);
      logic [WORD_W-1:0] data;
      case (data_mode[lane])
        0:       data = $urandom();
        1: begin
          data = '0;
          for (int o = start; o < WORD_W; o++) begin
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
      return data & ~((WORD_W'(1) << start) - 1);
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
        0:       return PATTERN_LEN_W'($urandom_range(PATTERN_MIN_LEN - 1));
        1:       return PATTERN_LEN_W'($urandom_range((1 << PATTERN_LEN_W) - 1, PATTERN_W + 1));
        2:       return PATTERN_LEN_W'(PATTERN_W);
        3:       return PATTERN_LEN_W'(PATTERN_MIN_LEN);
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
      setup.chain     = chain_enabled ? 1'($urandom_range(1)) : 1'b0;
      length          = clamp_length(setup.length);
      if (lane < NUM_LANES && $urandom_range(2) != 0) begin
        for (int j = 0; j < length; j++) setup.pattern[j] = recent[lane][length-1-j];
      end
      return setup;
    endfunction

    // the two setups of the directed phase on all-ones lanes: every window hits, or the mask is
    // empty and none does
    // chained heads step through every length field value up to 65, and one above 65
    function cfg_set_t directed_cfg(bit all_hit);
      cfg_set_t setups;
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
        setups[m].not_equal = 1'($urandom_range(1));
        setups[m].pattern   = setups[m].not_equal ? '0 : '1;
        setups[m].mask      = all_hit ? {$urandom(), $urandom()} | PATTERN_W'(1) : '0;
        setups[m].length    = PATTERN_LEN_W'($urandom_range(PATTERN_W, PATTERN_MIN_LEN));
        setups[m].chain     = 1'b0;
      end
      if (!chain_enabled) return setups;

      for (int m = 0; m < NUM_LANE_MATCHERS; m += 2) begin
        setups[m].chain = 1'($urandom_range(1));
        if ($urandom_range(3) == 0) continue;
        setups[m+1].chain  = 1'b1;
        setups[m+1].length = PATTERN_LEN_W'($urandom_range(LENGTH_VALUES - 1));
        if (next_head_length <= PATTERN_W + 1) begin
          setups[m].length = PATTERN_LEN_W'(next_head_length);
        end else begin
          setups[m].length = PATTERN_LEN_W'($urandom_range(LENGTH_VALUES - 1, PATTERN_W + 2));
        end
        if (all_hit)
          next_head_length = next_head_length == PATTERN_W + 2 ? 0 : next_head_length + 1;

        // the tail sets the mode of both halves
        setups[m].pattern = setups[m+1].pattern;
        case ($urandom_range(
            2
        ))
          0: setups[m+1].mask = '0;
          1:
          setups[m].mask = setups[m].mask & ~((PATTERN_W'(1) << head_length(setups[m].length)) - 1);
          default: ;
        endcase
      end
      return setups;
    endfunction

    // a pair whose patterns are mostly taken from the stream, chained or not
    function void random_pair(int lane, int pair, ref cfg_set_t setups);
      int unsigned    m;
      int unsigned    length;
      pho_match_cfg_t head;
      pho_match_cfg_t tail;
      m          = lane * MATCHERS_PER_LANE + 2 * pair;
      head       = random_cfg(lane);
      tail       = random_cfg(lane);
      tail.chain = $urandom_range(3) != 0;
      if (tail.chain) begin
        case ($urandom_range(
            9
        ))
          0:       head.length = 0;
          1:       head.length = PATTERN_LEN_W'($urandom_range(LENGTH_VALUES - 1, PATTERN_W + 1));
          2, 3:    head.length = PATTERN_LEN_W'($urandom_range(8, 1));
          default: head.length = PATTERN_LEN_W'($urandom_range(PATTERN_W, 1));
        endcase
        length = head_length(head.length);
        if ($urandom_range(2) != 0) begin
          for (int j = 0; j < PATTERN_W; j++) tail.pattern[j] = recent[lane][PATTERN_W-1-j];
          for (int j = 0; j < length; j++) head.pattern[j] = recent[lane][HEAD_BACK+length-1-j];
        end
        case ($urandom_range(
            5
        ))
          0:       head.mask = '0;
          1:       tail.mask = '0;
          default: ;
        endcase
      end
      setups[m]   = head;
      setups[m+1] = tail;
    endfunction

    function void new_segment();
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data_mode[lane] = $urandom_range(4);
        case ($urandom_range(
            4
        ))
          0:       valid_percent[lane] = 30;
          1:       valid_percent[lane] = 60;
          2:       valid_percent[lane] = 90;
          default: valid_percent[lane] = 100;
        endcase
        advance_mode[lane] = steady ? 0 : $urandom_range(3);
        period[lane]       = $urandom_range(40, 1);
        period_bits[lane]  = {$urandom(), $urandom()};
        period_phase[lane] = 0;
        if ($urandom_range(1) == 0) need_first[lane] = 1'b1;
      end
    endfunction

    // new bits of a lane in one cycle: whole words or gaps, any count, small steps, or whole
    // words broken by partial advances
    function int unsigned next_advance(int lane, int cycle);
      bit whole;
      whole = cycle > STAGE_ALIGNED && $urandom_range(99) < valid_percent[lane];
      if (cycle < directed_cycles) whole = cycle > STAGE_ALIGNED && $urandom_range(9) != 0;
      if (cycle <= STAGE_ALIGNED) return 0;
      if (steady) return whole ? WORD_W : 0;
      if (cycle < directed_cycles) return whole ? WORD_W : $urandom_range(WORD_W - 1);
      case (advance_mode[lane])
        0: return whole ? WORD_W : 0;
        1: return $urandom_range(WORD_W);
        2: return $urandom_range(4) == 0 ? 0 : $urandom_range(4, 1);
        default: return whole ? WORD_W : $urandom_range(WORD_W - 1);
      endcase
    endfunction

    // the windows of one cycle on every lane, with gaps and stream restarts
    function void drive_windows(int cycle, ref windows_t windows, ref hits_t hits);
      hits = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned advance;
        advance = next_advance(lane, cycle);
        windows[lane].start = WINDOW_START_W'(WORD_W - advance);
        windows[lane].first = 1'b0;
        windows[lane].data  = '0;
        start_seen[WORD_W-advance] = 1'b1;
        if (advance == 0) gap_windows++;
        else if (advance < WORD_W) partial_windows++;
        if (advance != 0 && $urandom_range(149) == 0) need_first[lane] = 1'b1;
        // outside the steady mode a restart can also come in a cycle without a new bit
        if (need_first[lane] && (advance != 0 || (!steady && $urandom_range(3) == 0))) begin
          windows[lane].first = 1'b1;
          need_first[lane]    = 1'b0;
          if (advance == 0) first_empty++;
          else if (advance < WORD_W) first_partial++;
        end
        if (advance != 0) windows[lane].data = next_data(lane, WORD_W - advance);
        model_window(lane, windows[lane], hits);
      end
    endfunction

    // a commit that joins or splits a pair while the lane's bits flow
    function void apply_cfg(cfg_set_t setups);
      for (int m = 1; m < NUM_LANES * MATCHERS_PER_LANE; m += 2) begin
        if (setups[m].chain && !cfg[m].chain) chain_set_commits++;
        if (!setups[m].chain && cfg[m].chain) chain_clear_commits++;
      end
      cfg = setups;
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
  windows_t window_s3;
  hits_t    hit_s7;

  pho_lane_match_array #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_match_cfg      (shadow_cfg),
      .regs_match_commit_s0(commit_s0),
      .deskew_match_window_s3(window_s3),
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

    bench               = new();
    bench.chain_enabled = $test$plusargs("chain");
    bench.steady        = $test$plusargs("steady");
    void'($value$plusargs("directed_cycles=%d", bench.directed_cycles));
    checks  = 0;
    errors  = 0;
    commits = 0;
    for (int r = 0; r < RING; r++) expected_known[r] = 1'b0;

    directed_all_hit = 1'b1;
    shadow_cfg       = bench.directed_cfg(directed_all_hit);
    commit_s0        = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      window_s3[lane] = '{start: WINDOW_START_W'(WORD_W), first: 1'b0, data: '0};
    end
    rst_n            = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n       = 1'b1;
    next_commit = $urandom_range(30, 10);
    last_commit = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      hits_t    hits;
      windows_t windows;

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
        if (cycle < bench.directed_cycles) next_commit = cycle + $urandom_range(12, 4);
        else next_commit = cycle + $urandom_range(60, SHADOW_HOLD_CYCLES);
      end else if (cycle < bench.directed_cycles) begin
        if (cycle == last_commit + STAGE_LANE_HIT) begin
          directed_all_hit = !directed_all_hit;
          shadow_cfg       = bench.directed_cfg(directed_all_hit);
        end
      end else if (cycle >= last_commit + SHADOW_HOLD_CYCLES && $urandom_range(7) == 0) begin
        int unsigned m;
        m = $urandom_range(NUM_LANE_MATCHERS - 1);
        if (bench.chain_enabled && $urandom_range(1) == 0) begin
          bench.random_pair(m / MATCHERS_PER_LANE, m % MATCHERS_PER_LANE / 2, shadow_cfg);
        end else begin
          shadow_cfg[m] = bench.random_cfg(m / MATCHERS_PER_LANE);
        end
      end
      if (cycle == bench.directed_cycles) bench.new_segment();
      if (cycle > bench.directed_cycles && $urandom_range(399) == 0) bench.new_segment();

      // the windows of reference cycle cycle-3 use the setup committed at or before that cycle
      while (pending_cycle.size() > 0 && pending_cycle[0] + STAGE_ALIGNED <= cycle) begin
        bench.apply_cfg(pending_cfg.pop_front());
        void'(pending_cycle.pop_front());
      end

      windows = window_s3;
      bench.drive_windows(cycle, windows, hits);
      window_s3                              = windows;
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
    $display("windows %0d partial, %0d gaps, %0d first partial, %0d first without a new bit",
             bench.partial_windows, bench.gap_windows, bench.first_partial, bench.first_empty);
    $display("partial-window hits %0d, %0d at the start, %0d blocked by the stream start",
             bench.partial_hits, bench.hits_at_start, bench.partial_blocked);
    if (bench.gap_windows == 0) fail("no gap");
    if (!bench.steady) begin
      for (int start = 0; start <= WORD_W; start++) begin
        if (!bench.start_seen[start]) fail($sformatf("no window with start %0d", start));
      end
      if (bench.partial_hits == 0 || bench.hits_at_start == 0) begin
        fail("no hit in a partial window or none at its first new bit");
      end
      if (bench.first_partial == 0 || bench.first_empty == 0) begin
        fail("no stream start in a partial window or none in a cycle without a new bit");
      end
      if (bench.partial_blocked == 0) fail("no partial-window hit was blocked by the stream start");
    end else if (bench.partial_windows != 0) begin
      fail("partial windows in the steady mode");
    end
    if (bench.chain_enabled) begin
      $display("pair hits %0d equal, %0d not equal, %0d head only, %0d tail only",
               bench.pair_equal_hits, bench.pair_not_equal_hits, bench.head_only_hits,
               bench.tail_only_hits);
      $display("pair windows %0d empty, %0d blocked, %0d first-reach hits, %0d shift-sensitive",
               bench.pair_empty_windows, bench.pair_blocked, bench.pair_first_reach_hits,
               bench.pair_shift_sensitive);
      $display("chain set by %0d commits and cleared by %0d, %0d hits with a reserved chain bit",
               bench.chain_set_commits, bench.chain_clear_commits, bench.reserved_chain_hits);
      if (bench.pair_hit_offsets != '1) begin
        fail($sformatf("pairs hit only at offsets %h", bench.pair_hit_offsets));
      end
      for (int v = 0; v <= PATTERN_W; v++) begin
        if (!bench.head_length_hit[v]) fail($sformatf("no pair hit with head length %0d", v));
      end
      begin
        bit long_head;
        long_head = 1'b0;
        for (int v = PATTERN_W + 1; v < LENGTH_VALUES; v++) long_head |= bench.head_length_hit[v];
        if (!long_head) fail("no pair hit with a head length above 64");
      end
      if (bench.pair_equal_hits == 0 || bench.pair_not_equal_hits == 0) begin
        fail("pairs did not hit in both modes");
      end
      if (bench.head_only_hits == 0) fail("no pair hit on the head's mask alone");
      if (bench.tail_only_hits == 0) fail("no pair hit on the tail's mask alone");
      if (bench.pair_empty_windows == 0) fail("no window met a pair with empty masks");
      if (bench.pair_blocked == 0) fail("no pair window was blocked by the first-word history");
      if (bench.pair_first_reach_hits == 0) fail("no pair hit at its earliest reach");
      if (bench.pair_shift_sensitive == 0) fail("no pair window depended on the head's place");
      if (bench.chain_set_commits == 0 || bench.chain_clear_commits == 0) begin
        fail("no commit set a chain or none cleared one");
      end
      if (bench.reserved_chain_hits == 0) fail("no hit with the reserved chain bit set");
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
