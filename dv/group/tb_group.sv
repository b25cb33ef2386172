module tb_group #(
    parameter int unsigned NUM_LANES = 16
);
  import pho_pkg::*;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned HIT_DEPTH = STAGE_GROUP_HIT - STAGE_ALIGNED;
  localparam int unsigned STREAM_DEPTH = STAGE_GROUP_STREAM - STAGE_ALIGNED;
  localparam int unsigned SHADOW_HOLD_CYCLES = 24;
  localparam int unsigned RING = 8;
  localparam int unsigned HISTORY = 2 * PATTERN_W / BYTE_W - 1;
  localparam int unsigned DICT_HISTORY = PATTERN_W / BYTE_W - 1;
  localparam int unsigned DICT_WINDOW = DICT_HISTORY + STREAM_BYTES;
  localparam int unsigned SPANS = PATTERN_W / BYTE_W;
  localparam int unsigned NUM_SIZES = 6;
  localparam int unsigned LOCK_CYCLES = 17;
  localparam int unsigned BIT_RING = 512;
  localparam int unsigned KEPT_BYTES = 160;
  localparam int unsigned NUM_ADVANCES = 4;

  typedef pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] cfg_set_t;
  typedef pho_group_hit_t [NUM_GROUP_MATCHERS-1:0] hits_t;
  typedef pho_lane_window_t [NUM_LANES-1:0] windows_t;
  typedef pho_group_align_t [NUM_GROUPS-1:0] aligns_t;
  typedef pho_group_cfg_t [NUM_GROUPS-1:0] lane_cfgs_t;
  typedef logic [BYTE_W-1:0] byte_t;

  // byte-serial reference model of the de-striped stream and the group matchers, with the
  // stimulus of a deskew unit: groups are enabled, lock, advance their frontier by 0 to 32 bits
  // per cycle, realign and are disabled again
  class group_bench;
    cfg_set_t                          cfg;
    logic            [GROUP_IDX_W-1:0] dict_group;
    bit                                steady;

    // group life
    bit                                enabled            [NUM_GROUPS];
    bit                                running            [NUM_GROUPS];
    int                                timer              [NUM_GROUPS];
    int unsigned                       first_lane         [NUM_GROUPS];
    int unsigned                       lane_count         [NUM_GROUPS];
    int unsigned                       marker_phase       [NUM_GROUPS];
    bit                                need_first         [NUM_GROUPS];
    int unsigned                       advance_mode       [NUM_GROUPS];
    int unsigned                       valid_percent      [NUM_GROUPS];
    int unsigned                       data_mode          [NUM_GROUPS];
    byte_t                             alphabet           [NUM_GROUPS] [     4];
    int unsigned                       alphabet_size      [NUM_GROUPS];
    byte_t                             symbol             [ NUM_LANES];
    pho_group_cfg_t                    lane_cfg           [NUM_GROUPS];
    int unsigned                       wanted             [NUM_GROUPS];
    int                                waiting;

    // frontier of each group and the first bit of its stream, in aligned bits
    longint unsigned                   frontier           [NUM_GROUPS];
    longint unsigned                   stream_start       [NUM_GROUPS];

    // model state: the aligned bits of every lane, and the byte stream of every group with the
    // hits found at each byte
    bit                                lane_bit           [ NUM_LANES] [BIT_RING];
    byte_t                             stream_byte        [NUM_GROUPS] [$];
    bit                                stream_valid       [NUM_GROUPS] [$];
    bit                                stream_hit         [NUM_GROUPS] [$];

    // coverage
    longint unsigned                   words_of_size      [ NUM_SIZES];
    longint unsigned                   phases_seen        [    BYTE_W];
    longint unsigned                   first_end_hits     [    BYTE_W];
    longint unsigned                   turn_hits          [   COLUMNS];
    longint unsigned                   start_column_hits  [   COLUMNS];
    longint unsigned                   advances_seen      [WORD_W + 1];
    longint unsigned                   partial_hits;
    longint unsigned                   old_hits_masked;
    longint unsigned                   partial_first_windows;
    longint unsigned                   quiet_advances;
    longint unsigned                   byte_hits;
    longint unsigned                   byte_misses;
    longint unsigned                   shared_offsets;
    longint unsigned                   not_equal_hits;
    longint unsigned                   invalid_blocked;
    longint unsigned                   empty_mask_windows;
    longint unsigned                   two_word_reach;
    longint unsigned                   first_words;
    longint unsigned                   dict_words;
    int unsigned                       errors;

    // chained pairs
    int unsigned                       chain_percent;
    longint unsigned                   pair_hits;
    longint unsigned                   pair_misses;
    longint unsigned                   pair_at_byte       [STREAM_BYTES];
    longint unsigned                   pair_at_phase      [    BYTE_W];
    longint unsigned                   pair_of_size       [ NUM_LANES];
    longint unsigned                   pair_of_span       [     SPANS];
    longint unsigned                   pair_short_field;
    longint unsigned                   pair_long_field;
    longint unsigned                   pair_odd_field;
    longint unsigned                   pair_equal_hits;
    longint unsigned                   pair_not_equal_hits;
    longint unsigned                   pair_empty_windows;
    longint unsigned                   pair_half_empty_hits;
    longint unsigned                   pair_blocked;
    longint unsigned                   pair_head_decides;
    longint unsigned                   pair_deep_reach;
    longint unsigned                   quiet_head_words;

    function new();
      cfg        = '0;
      dict_group = '0;
      steady     = 1'b0;
      waiting    = -1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        enabled[g]       = 1'b0;
        running[g]       = 1'b0;
        timer[g]         = $urandom_range(20, 1);
        first_lane[g]    = 0;
        lane_count[g]    = 0;
        marker_phase[g]         = 0;
        need_first[g]    = 1'b1;
        advance_mode[g]  = 0;
        valid_percent[g] = 100;
        data_mode[g]     = 0;
        alphabet_size[g] = 1;
        lane_cfg[g]      = '0;
        wanted[g]        = 0;
        frontier[g]      = 0;
        stream_start[g]  = 0;
        for (int k = 0; k < 4; k++) alphabet[g][k] = '0;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        symbol[lane] = '0;
        for (int b = 0; b < BIT_RING; b++) lane_bit[lane][b] = 1'b0;
      end
      for (int s = 0; s < NUM_SIZES; s++) words_of_size[s] = 0;
      for (int p = 0; p < BYTE_W; p++) begin
        phases_seen[p]    = 0;
        first_end_hits[p] = 0;
      end
      for (int w = 0; w < COLUMNS; w++) begin
        turn_hits[w]         = 0;
        start_column_hits[w] = 0;
      end
      for (int c = 0; c <= WORD_W; c++) advances_seen[c] = 0;
      partial_hits          = 0;
      old_hits_masked       = 0;
      partial_first_windows = 0;
      quiet_advances        = 0;
      byte_hits             = 0;
      byte_misses           = 0;
      shared_offsets        = 0;
      not_equal_hits        = 0;
      invalid_blocked       = 0;
      empty_mask_windows    = 0;
      two_word_reach        = 0;
      first_words           = 0;
      dict_words            = 0;
      errors                = 0;
      chain_percent         = 0;
      pair_hits             = 0;
      pair_misses           = 0;
      for (int j = 0; j < STREAM_BYTES; j++) pair_at_byte[j] = 0;
      for (int p = 0; p < BYTE_W; p++) pair_at_phase[p] = 0;
      for (int n = 0; n < NUM_LANES; n++) pair_of_size[n] = 0;
      for (int b = 0; b < SPANS; b++) pair_of_span[b] = 0;
      pair_short_field     = 0;
      pair_long_field      = 0;
      pair_odd_field       = 0;
      pair_equal_hits      = 0;
      pair_not_equal_hits  = 0;
      pair_empty_windows   = 0;
      pair_half_empty_hits = 0;
      pair_blocked         = 0;
      pair_head_decides    = 0;
      pair_deep_reach      = 0;
      quiet_head_words     = 0;
    endfunction

    static function int unsigned size_of(int unsigned index);
      case (index)
        0: return 1;
        1: return 2;
        2: return 3;
        3: return 5;
        4: return 8;
        default: return 16;
      endcase
    endfunction

    static function int unsigned span_bytes(logic [PATTERN_LEN_W-1:0] length);
      int unsigned value;
      value = int'(length);
      if (value < PATTERN_MIN_LEN) value = PATTERN_MIN_LEN;
      if (value > PATTERN_W) value = PATTERN_W;
      return value / BYTE_W;
    endfunction

    // lanes of the other enabled groups
    function bit lane_taken(int g, int unsigned lane);
      for (int other = 0; other < NUM_GROUPS; other++) begin
        if (other != g && enabled[other] && lane >= first_lane[other] &&
            lane < first_lane[other] + lane_count[other]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // a free range of one of the sizes of the plan, or of any size up to NUM_LANES
    // a group that found no room keeps its size and the others wait, so that wide groups occur
    function bit pick_range(int g);
      int unsigned size;
      int unsigned starts[$];
      if (waiting >= 0 && waiting != g) return 1'b0;
      if (wanted[g] != 0) begin
        size = wanted[g];
      end else if (NUM_LANES == MAX_LANES && $urandom_range(3) != 0) begin
        size = size_of($urandom_range(NUM_SIZES - 1));
      end else begin
        size = $urandom_range(NUM_LANES, 1);
      end
      for (int unsigned start = 0; start + size <= NUM_LANES; start++) begin
        bit free;
        free = 1'b1;
        for (int unsigned lane = start; lane < start + size; lane++) begin
          if (lane_taken(g, lane)) free = 1'b0;
        end
        if (free) starts.push_back(start);
      end
      if (starts.size() == 0) begin
        wanted[g] = size;
        waiting   = g;
        return 1'b0;
      end
      wanted[g]     = 0;
      waiting       = -1;
      first_lane[g] = starts[$urandom_range(starts.size()-1)];
      lane_count[g] = size;
      return 1'b1;
    endfunction

    function void new_segment(int g);
      case ($urandom_range(
          9
      ))
        0, 1: data_mode[g] = 0;
        2: data_mode[g] = 2;
        3: data_mode[g] = 3;
        default: data_mode[g] = 1;
      endcase
      alphabet_size[g] = $urandom_range(4, 1);
      for (int k = 0; k < 4; k++) alphabet[g][k] = byte_t'($urandom());
      case ($urandom_range(
          3
      ))
        0: valid_percent[g] = 40;
        1: valid_percent[g] = 80;
        default: valid_percent[g] = 100;
      endcase
      advance_mode[g] = steady ? 0 : $urandom_range(NUM_ADVANCES - 1);
    endfunction

    // bits delivered in one cycle: whole words with gaps, any count, mostly whole words with
    // partial cycles between them, or a few bits at a time
    function int unsigned next_advance(int g);
      case (advance_mode[g])
        0: return $urandom_range(99) < valid_percent[g] ? WORD_W : 0;
        1: return $urandom_range(WORD_W);
        2: return $urandom_range(9) < 6 ? WORD_W : $urandom_range(WORD_W - 1);
        default: return $urandom_range(9);
      endcase
    endfunction

    // enable, lock, realign and disable
    function void step_life(int g);
      timer[g]--;
      if (timer[g] > 0) return;
      if (!enabled[g]) begin
        if (pick_range(g)) begin
          enabled[g]                = 1'b1;
          running[g]                = 1'b0;
          lane_cfg[g]               = '0;
          lane_cfg[g].enable        = 1'b1;
          lane_cfg[g].first_lane    = LANE_IDX_W'(first_lane[g]);
          lane_cfg[g].lane_count    = LANE_COUNT_W'(lane_count[g]);
          lane_cfg[g].marker_period = MARKER_PERIOD_W'($urandom());
          lane_cfg[g].marker        = {$urandom(), $urandom()};
          marker_phase[g]                  = $urandom_range(WORD_W - 1);
          timer[g]                  = $urandom_range(40, LOCK_CYCLES);
        end else begin
          timer[g] = $urandom_range(30, 5);
        end
      end else if (!running[g]) begin
        // the stream begins at the frontier of the last settle edge, on a word boundary in
        // steady state and anywhere otherwise
        running[g]    = 1'b1;
        need_first[g] = 1'b1;
        timer[g]      = $urandom_range(300, 20);
        frontier[g]   = WORD_W * longint'($urandom_range(1 << 20));
        if (!steady && $urandom_range(1) == 0) frontier[g] += $urandom_range(WORD_W - 1);
        stream_start[g] = frontier[g];
        stream_byte[g].delete();
        stream_valid[g].delete();
        stream_hit[g].delete();
        new_segment(g);
      end else if ($urandom_range(2) == 0) begin
        // a realignment, possibly to another phase
        running[g] = 1'b0;
        if ($urandom_range(1) == 0) marker_phase[g] = $urandom_range(WORD_W - 1);
        timer[g] = $urandom_range(40, LOCK_CYCLES);
      end else begin
        enabled[g]         = 1'b0;
        running[g]         = 1'b0;
        lane_cfg[g].enable = 1'b0;
        timer[g]           = $urandom_range(30, 3);
        // a disabled group may hold any range, even one over the lanes of an enabled group
        if ($urandom_range(2) == 0) begin
          lane_cfg[g].first_lane = LANE_IDX_W'($urandom());
          lane_cfg[g].lane_count = LANE_COUNT_W'($urandom());
        end
      end
    endfunction

    // aligned bit b of a lane; bytes begin at the bits congruent to the marker phase
    function bit next_bit(int g, int unsigned lane, longint unsigned b);
      int unsigned bit_index;
      case (data_mode[g])
        0: return 1'($urandom());
        1: begin
          bit_index = int'((b + WORD_W - marker_phase[g]) % BYTE_W);
          if (bit_index == 0) symbol[lane] = alphabet[g][$urandom_range(alphabet_size[g]-1)];
          return symbol[lane][bit_index];
        end
        2: return $urandom_range(15) == 0;
        default: return alphabet[g][0][0];
      endcase
    endfunction

    // window and pair compares of every bound matcher at the newest byte of the group's stream,
    // which ends at window position position; window bit k is the k-th of the window's bits in time
    function void compare_byte(int g, int unsigned aligned_byte, int unsigned window_byte,
                               int unsigned position, ref hits_t hits,
                               ref int unsigned count_at[WORD_W]);
      int unsigned newest;
      int unsigned n;
      bit          any_hit;
      newest  = stream_byte[g].size() - 1;
      n       = lane_count[g];
      any_hit = 1'b0;
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        bit               head_of_chain;
        bit               tail_of_chain;
        logic [GROUP_IDX_W-1:0] bound;
        pho_match_cfg_t   head;
        pho_match_cfg_t   tail;
        int unsigned      head_bits;
        int unsigned      total;
        int               start;
        int               last;
        bit               complete;
        bit               head_compared;
        bit               tail_compared;
        bit               head_differ;
        bit               tail_differ;
        bit               compared;
        bit               hit;
        head_of_chain = m % 2 == 0 && cfg[m+1].match.chain;
        tail_of_chain = m % 2 == 1 && cfg[m].match.chain;
        bound = head_of_chain ? cfg[m+1].group : cfg[m].group;
        if (bound != GROUP_IDX_W'(g) || head_of_chain) continue;
        tail      = cfg[m].match;
        head      = tail_of_chain ? cfg[m-1].match : '0;
        head_bits = tail_of_chain ? BYTE_W * span_bytes(head.length) : 0;
        total     = head_bits + (tail_of_chain ? PATTERN_W : BYTE_W * span_bytes(tail.length));
        last      = int'(BYTE_W * (newest + 1)) - 1;
        start     = last - int'(total) + 1;
        complete      = 1'b1;
        head_compared = 1'b0;
        tail_compared = 1'b0;
        head_differ   = 1'b0;
        tail_differ   = 1'b0;
        for (int t = start; t <= last; t++) begin
          int unsigned k;
          bit          in_head;
          bit          care;
          bit          want;
          bit          seen;
          k       = t - start;
          in_head = k < head_bits;
          care    = in_head ? head.mask[k] : tail.mask[k-head_bits];
          want    = in_head ? head.pattern[k] : tail.pattern[k-head_bits];
          if (t < 0) begin
            complete = 1'b0;
            seen     = 1'b0;
          end else begin
            seen = stream_byte[g][t/BYTE_W][t%BYTE_W];
            if (!stream_valid[g][t/BYTE_W]) complete = 1'b0;
          end
          if (care && in_head) begin
            head_compared = 1'b1;
            if (seen != want) head_differ = 1'b1;
          end else if (care) begin
            tail_compared = 1'b1;
            if (seen != want) tail_differ = 1'b1;
          end
        end
        compared = head_compared || tail_compared;
        hit      = compared && ((head_differ || tail_differ) == tail.not_equal);
        if (tail_of_chain) begin
          if (!compared) pair_empty_windows++;
          if (hit && !complete) pair_blocked++;
          if (complete && compared && head_differ && !tail_differ) pair_head_decides++;
        end else begin
          if (!compared) empty_mask_windows++;
          if (hit && !complete) invalid_blocked++;
        end
        hit = hit && complete;
        if (!hit) begin
          if (tail_of_chain) pair_misses++;
          else byte_misses++;
          continue;
        end
        any_hit = 1'b1;
        count_at[position]++;
        hits[m].hit[position] = 1'b1;
        hits[m].byte_hits++;
        if (tail_of_chain) begin
          int field;
          field = int'(head.length);
          pair_hits++;
          pair_at_byte[aligned_byte]++;
          pair_at_phase[marker_phase[g]%BYTE_W]++;
          pair_of_size[n-1]++;
          pair_of_span[head_bits/BYTE_W-1]++;
          if (field < PATTERN_MIN_LEN) pair_short_field++;
          if (field > PATTERN_W) pair_long_field++;
          if (field > PATTERN_MIN_LEN && field < PATTERN_W && field % BYTE_W != 0) begin
            pair_odd_field++;
          end
          if (tail.not_equal) pair_not_equal_hits++;
          else pair_equal_hits++;
          if (!head_compared || !tail_compared) pair_half_empty_hits++;
          // the pair window begins before the seven history bytes of the window
          if (int'(window_byte) + 1 - int'(total / BYTE_W) < -int'(DICT_HISTORY)) begin
            pair_deep_reach++;
          end
        end else begin
          byte_hits++;
          if (tail.not_equal) not_equal_hits++;
          // the window of a one-lane group reaches back past the previous four columns
          if (n == 1 && int'(window_byte) + 1 - int'(total / BYTE_W) < -int'(LANE_BYTES)) begin
            two_word_reach++;
          end
        end
      end
      stream_hit[g][newest] = any_hit;
    endfunction

    // the bits that group g delivers in this cycle: every byte whose last bit is new is appended to
    // the stream and compared there, at the window position of that bit
    function void model_window(int g, int unsigned advance, ref hits_t hits,
                               ref bit matched[NUM_GROUP_MATCHERS]);
      int unsigned     n;
      longint unsigned previous;
      longint unsigned base;
      longint unsigned last;
      int unsigned     first_end;
      int unsigned     start;
      int unsigned     start_column;
      int unsigned     count_at    [WORD_W];
      int unsigned     columns_done;
      n        = lane_count[g];
      previous = frontier[g];
      frontier[g] += advance;
      base      = frontier[g] - WORD_W;
      start     = WORD_W - advance;
      first_end = (marker_phase[g] + BYTE_W - 1 + WORD_W - frontier[g] % WORD_W) % BYTE_W;
      start_column = 0;
      while (start_column < COLUMNS && BYTE_W * start_column + first_end < start) start_column++;
      for (int o = 0; o < WORD_W; o++) count_at[o] = 0;
      advances_seen[advance]++;

      // new bits of every lane
      for (longint unsigned b = previous; b < frontier[g]; b++) begin
        for (int unsigned lane = first_lane[g]; lane < first_lane[g] + n; lane++) begin
          lane_bit[lane][b%BIT_RING] = next_bit(g, lane, b);
        end
      end
      if (advance != 0 && start_column == COLUMNS) quiet_advances++;
      if (start_column == COLUMNS) return;

      phases_seen[marker_phase[g]%BYTE_W]++;
      for (int s = 0; s < NUM_SIZES; s++) begin
        if (size_of(s) == n) words_of_size[s]++;
      end
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        bit head_of_chain;
        logic [GROUP_IDX_W-1:0] bound;
        head_of_chain = m % 2 == 0 && cfg[m+1].match.chain;
        bound = head_of_chain ? cfg[m+1].group : cfg[m].group;
        if (bound != GROUP_IDX_W'(g)) continue;
        matched[m] = 1'b1;
        hits[m].group = GROUP_IDX_W'(g);
        if (head_of_chain) quiet_head_words++;
      end

      // hits of old columns stay with the cycle that completed them
      for (int unsigned k = 0; k < start_column * n; k++) begin
        int index;
        index = int'(stream_hit[g].size()) - 1 - int'(k);
        if (index >= 0 && stream_hit[g][index]) old_hits_masked++;
      end

      // byte j of an aligned word ends at offset e_(j div N) of lane first_lane + (j mod N)
      columns_done = 0;
      for (int unsigned w = start_column; w < COLUMNS; w++) begin
        longint unsigned earlier_hits;
        last = base + BYTE_W * w + first_end;
        earlier_hits = byte_hits + pair_hits;
        for (int unsigned k = 0; k < n; k++) begin
          int unsigned lane;
          byte_t       one;
          lane = first_lane[g] + k;
          for (int b = 0; b < BYTE_W; b++) one[b] = lane_bit[lane][(last-BYTE_W+1+b)%BIT_RING];
          stream_byte[g].push_back(one);
          stream_valid[g].push_back(last + 1 >= stream_start[g] + BYTE_W);
          stream_hit[g].push_back(1'b0);
          compare_byte(g, n * ((last % WORD_W) / BYTE_W) + k, n * w + k, BYTE_W * w + first_end,
                       hits, count_at);
        end
        if (byte_hits + pair_hits != earlier_hits) begin
          first_end_hits[first_end]++;
          turn_hits[((frontier[g] + first_end) % WORD_W) / BYTE_W]++;
          start_column_hits[start_column]++;
          if (start != 0) partial_hits++;
        end
      end
      while (stream_byte[g].size() > KEPT_BYTES) begin
        void'(stream_byte[g].pop_front());
        void'(stream_valid[g].pop_front());
        void'(stream_hit[g].pop_front());
      end
      for (int o = 0; o < WORD_W; o++) begin
        if (count_at[o] > 1) shared_offsets++;
      end
      if (dict_group == GROUP_IDX_W'(g)) dict_words++;
    endfunction

    // the stream of the dictionary group as it must appear: the last four columns, with the seven
    // bytes before them
    function pho_group_stream_t stream_of(int g, bit valid, int unsigned start);
      pho_group_stream_t stream;
      int unsigned       n;
      int unsigned       first_end;
      int                newest;
      n                 = lane_count[g];
      stream            = '0;
      stream.group      = GROUP_IDX_W'(g);
      stream.valid      = valid;
      stream.lane_count = LANE_COUNT_W'(lane_cfg[g].lane_count);
      if (!valid) return stream;
      first_end          = (marker_phase[g] + BYTE_W - 1 + WORD_W - frontier[g] % WORD_W) % BYTE_W;
      stream.first_end   = BYTE_END_W'(first_end);
      stream.column_turn = COLUMN_IDX_W'(((frontier[g] + first_end) % WORD_W) / BYTE_W);
      stream.start_column = '0;
      while (stream.start_column < COLUMNS &&
             BYTE_W * stream.start_column + first_end < start) begin
        stream.start_column++;
      end
      newest = int'(stream_byte[g].size()) - 1;
      for (int k = 0; k < int'(DICT_HISTORY + COLUMNS * n); k++) begin
        int index;
        index = newest - int'(DICT_HISTORY + COLUMNS * n) + 1 + k;
        if (index >= 0) begin
          stream.data[k]       = stream_byte[g][index];
          stream.byte_valid[k] = stream_valid[g][index];
        end
      end
      return stream;
    endfunction

    // the inputs of one cycle and the results they must give
    function void drive(int cycle, ref windows_t windows, ref aligns_t aligns,
                        ref lane_cfgs_t cfgs, ref hits_t hits,
                        ref bit matched[NUM_GROUP_MATCHERS], ref pho_group_stream_t stream);
      bit          valid [NUM_GROUPS];
      int unsigned starts[NUM_GROUPS];
      hits = '0;
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) matched[m] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        windows[lane].start = WINDOW_START_W'(WORD_W);
        windows[lane].first = 1'b0;
        windows[lane].data  = '0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int unsigned     advance;
        bit              first;
        longint unsigned previous;
        step_life(g);
        cfgs[g]                  = lane_cfg[g];
        aligns[g]                = '0;
        aligns[g].state = running[g] ? ALIGN_LOCKED : enabled[g] ? ALIGN_SEARCH : ALIGN_DISABLED;
        aligns[g].byte_phase     = OFFSET_W'(running[g] ? marker_phase[g] : $urandom());
        aligns[g].ref_lane       = LANE_IDX_W'($urandom());
        aligns[g].first_lane_ui  = {$urandom(), $urandom()};
        aligns[g].frontier_ui    = {$urandom(), $urandom()};
        aligns[g].start          = WINDOW_START_W'(WORD_W);
        aligns[g].phase          = OFFSET_W'($urandom());
        aligns[g].word_offset    = '0;
        valid[g]                 = 1'b0;
        starts[g]                = WORD_W;
        if (!running[g]) continue;

        advance = next_advance(g);
        first = need_first[g];
        if (first && advance == 0 && (steady || $urandom_range(19) != 0)) advance = WORD_W;
        need_first[g] = 1'b0;
        if (first) begin
          first_words++;
          if (advance != WORD_W) partial_first_windows++;
        end
        previous = frontier[g];
        model_window(g, advance, hits, matched);
        starts[g] = WORD_W - advance;
        valid[g]  = BYTE_W * (COLUMNS - 1) +
            (marker_phase[g] + BYTE_W - 1 + WORD_W - frontier[g] % WORD_W) % BYTE_W >= starts[g];
        aligns[g].start        = WINDOW_START_W'(starts[g]);
        aligns[g].phase        = OFFSET_W'(frontier[g] % WORD_W);
        aligns[g].word_offset  = OFFSET_W'(previous % WORD_W);
        aligns[g].stream_first = first;
        aligns[g].word_valid   = frontier[g] / WORD_W != previous / WORD_W;
        aligns[g].first_word   = aligns[g].word_valid && previous / WORD_W == stream_start[g] / WORD_W;
        for (int unsigned k = 0; k < lane_count[g]; k++) begin
          int unsigned lane;
          lane = first_lane[g] + k;
          windows[lane].start = WINDOW_START_W'(starts[g]);
          windows[lane].first = first;
          for (int i = starts[g]; i < WORD_W; i++) begin
            windows[lane].data[i] = lane_bit[lane][(frontier[g]-WORD_W+i)%BIT_RING];
          end
        end
        if (running[g] && $urandom_range(499) == 0) new_segment(g);
      end
      stream = stream_of(int'(dict_group), valid[dict_group], starts[dict_group]);
    endfunction

    static function logic [PATTERN_W-1:0] random_mask();
      logic [PATTERN_W-1:0] mask;
      case ($urandom_range(
          9
      ))
        0, 1, 2: mask = '1;
        3, 4: mask = {$urandom(), $urandom()};
        5, 6: begin
          mask = '0;
          for (int k = 0; k < PATTERN_W; k++) mask[k] = $urandom_range(7) == 0;
        end
        7: mask = {$urandom(), $urandom()} & {$urandom(), $urandom()} & {$urandom(), $urandom()};
        8: mask = ~64'hff << ($urandom_range(7) * BYTE_W);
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
        3, 4: return PATTERN_LEN_W'(BYTE_W * $urandom_range(4, 1));
        default: return PATTERN_LEN_W'($urandom_range(PATTERN_W, PATTERN_MIN_LEN));
      endcase
    endfunction

    // patterns are often cut from the recent stream of the group, so that they hit again
    function pho_group_match_cfg_t random_cfg();
      pho_group_match_cfg_t setup;
      int unsigned          g;
      int unsigned          span;
      g = $urandom_range(NUM_GROUPS - 1);
      if ($urandom_range(3) != 0) begin
        for (int tries = 0; tries < 8 && !running[g]; tries++) g = $urandom_range(NUM_GROUPS - 1);
      end
      setup.group           = GROUP_IDX_W'(g);
      setup.match.length    = random_length();
      setup.match.mask      = random_mask();
      setup.match.not_equal = $urandom_range(3) == 0;
      setup.match.chain     = chain_percent != 0 && $urandom_range(99) < chain_percent;
      setup.match.pattern   = {$urandom(), $urandom()};
      span                  = span_bytes(setup.match.length);
      if ($urandom_range(2) != 0 && stream_byte[g].size() >= span) begin
        int unsigned last;
        last = $urandom_range(stream_byte[g].size() - 1, span - 1);
        for (int a = 0; a < int'(span); a++) begin
          setup.match.pattern[BYTE_W*a+:BYTE_W] = stream_byte[g][last-span+1+a];
        end
      end
      return setup;
    endfunction

    // a pair whose chained pattern is often cut from the recent stream of the tail's group
    function void random_pair(ref cfg_set_t set, input int unsigned p);
      pho_group_match_cfg_t head;
      pho_group_match_cfg_t tail;
      int unsigned          g;
      int unsigned          head_span;
      head             = random_cfg();
      tail             = random_cfg();
      tail.match.chain = chain_percent != 0 && $urandom_range(99) < chain_percent;
      if (tail.match.chain) begin
        g         = tail.group;
        head_span = span_bytes(head.match.length);
        if ($urandom_range(9) == 0) begin
          head.match.mask = '0;
          tail.match.mask = '0;
        end
        if ($urandom_range(3) != 0 && stream_byte[g].size() >= head_span + SPANS) begin
          int unsigned last;
          last = $urandom_range(stream_byte[g].size() - 1, head_span + SPANS - 1);
          for (int a = 0; a < int'(SPANS); a++) begin
            tail.match.pattern[BYTE_W*a+:BYTE_W] = stream_byte[g][last-SPANS+1+a];
          end
          for (int a = 0; a < int'(head_span); a++) begin
            head.match.pattern[BYTE_W*a+:BYTE_W] = stream_byte[g][last-SPANS-head_span+1+a];
          end
        end
      end
      set[2*p]   = head;
      set[2*p+1] = tail;
    endfunction

    function void check(int cycle, hits_t seen, hits_t want, bit matched[NUM_GROUP_MATCHERS]);
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        if (seen[m].hit !== want[m].hit || seen[m].byte_hits !== want[m].byte_hits ||
            (matched[m] && seen[m].group !== want[m].group)) begin
          errors++;
          $error("cycle %0d matcher %0d: hit %h, byte hits %0d, group %0d, expected %h, %0d, %0d",
                 cycle, m, seen[m].hit, seen[m].byte_hits, seen[m].group, want[m].hit,
                 want[m].byte_hits, want[m].group);
        end
      end
    endfunction

    function void check_stream(int cycle, pho_group_stream_t seen, pho_group_stream_t want);
      bit wrong;
      wrong = seen.valid !== want.valid || seen.group !== want.group ||
          seen.lane_count !== want.lane_count;
      if (want.valid) begin
        if (seen.first_end !== want.first_end || seen.column_turn !== want.column_turn ||
            seen.start_column !== want.start_column || seen.byte_valid !== want.byte_valid) begin
          wrong = 1'b1;
        end
        for (int k = 0; k < DICT_WINDOW; k++) begin
          if (want.byte_valid[k] && seen.data[k] !== want.data[k]) wrong = 1'b1;
        end
      end
      if (wrong) begin
        errors++;
        $error("cycle %0d dictionary stream: %p, expected %p", cycle, seen, want);
      end
    endfunction
  endclass

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                rst_n;
  cfg_set_t                            shadow_cfg;
  logic              [GROUP_IDX_W-1:0] shadow_dict_group;
  logic                                commit_s0;
  lane_cfgs_t                          lane_cfg;
  windows_t                            window_s3;
  aligns_t                             align_s3;
  pho_group_stream_t                   stream_s4;
  hits_t                               hit_s6;

  pho_group_match_top #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_group_cfg       (shadow_cfg),
      .regs_group_dict_group(shadow_dict_group),
      .regs_group_commit_s0 (commit_s0),
      .regs_group_lane_cfg  (lane_cfg),
      .deskew_group_window_s3(window_s3),
      .deskew_group_align_s3(align_s3),
      .group_dict_stream_s4 (stream_s4),
      .group_merge_hit_s6   (hit_s6)
  );

  group_bench                          bench;
  cfg_set_t                            pending_cfg     [   $];
  logic              [GROUP_IDX_W-1:0] pending_dict    [   $];
  int                                  pending_cycle   [   $];
  hits_t                               expected        [RING];
  bit                                  expected_matched[RING] [NUM_GROUP_MATCHERS];
  bit                                  expected_known  [RING];
  pho_group_stream_t                   expected_stream [RING];
  bit                                  stream_known    [RING];
  int unsigned                         checks;
  int unsigned                         errors;
  int unsigned                         commits;
  int unsigned                         chain_sets;
  int unsigned                         chain_clears;
  cfg_set_t                            committed_cfg;
  pho_group_stream_t                   last_stream;
  int unsigned                         lane_count_changes;
  int unsigned                         dict_switches;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned next_commit;
    int unsigned last_commit;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 8000;
    void'($urandom(seed));

    bench   = new();
    checks  = 0;
    errors  = 0;
    commits = 0;
    chain_sets = 0;
    chain_clears = 0;
    if (!$value$plusargs("chain_percent=%d", bench.chain_percent)) bench.chain_percent = 0;
    bench.steady       = $test$plusargs("steady");
    lane_count_changes = 0;
    dict_switches      = 0;
    for (int r = 0; r < RING; r++) begin
      expected_known[r] = 1'b0;
      stream_known[r]   = 1'b0;
    end

    for (int p = 0; p < NUM_GROUP_MATCHERS / 2; p++) bench.random_pair(shadow_cfg, p);
    committed_cfg = '0;
    shadow_dict_group = '0;
    commit_s0         = 1'b0;
    lane_cfg          = '0;
    window_s3         = '0;
    align_s3          = '0;
    rst_n             = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n       = 1'b1;
    next_commit = $urandom_range(30, 10);
    last_commit = 0;

    for (int cycle = 0; cycle < int'(cycles); cycle++) begin
      hits_t             hits;
      bit                matched[NUM_GROUP_MATCHERS];
      pho_group_stream_t stream;
      windows_t          windows;
      aligns_t           aligns;
      lane_cfgs_t        cfgs;

      // the outputs of this cycle
      if (expected_known[cycle%RING]) begin
        checks++;
        bench.check(cycle, hit_s6, expected[cycle%RING], expected_matched[cycle%RING]);
      end
      if (stream_known[cycle%RING]) begin
        checks++;
        bench.check_stream(cycle, stream_s4, expected_stream[cycle%RING]);
      end

      // the lane count and turn announced a cycle ahead, for the dictionary's placement of its bytes
      if (cycle > 0) begin
        checks++;
        if (last_stream.next_lane_count !== stream_s4.lane_count) begin
          fail($sformatf("cycle %0d: lane count %0d, announced %0d", cycle, stream_s4.lane_count,
                         last_stream.next_lane_count));
        end
        if (stream_s4.valid && last_stream.next_column_turn !== stream_s4.column_turn) begin
          fail($sformatf("cycle %0d: column turn %0d, announced %0d", cycle,
                         stream_s4.column_turn, last_stream.next_column_turn));
        end
        if (last_stream.lane_count != stream_s4.lane_count) begin
          lane_count_changes++;
          if (last_stream.group != stream_s4.group) dict_switches++;
        end
      end

      // shadow setup and commit
      commit_s0 = 1'b0;
      if (cycle == int'(next_commit)) begin
        commit_s0 = 1'b1;
        pending_cfg.push_back(shadow_cfg);
        // chain set or cleared while the tail's group delivers words
        for (int p = 0; p < NUM_GROUP_MATCHERS / 2; p++) begin
          if (bench.running[shadow_cfg[2*p+1].group] &&
              shadow_cfg[2*p+1].match.chain != committed_cfg[2*p+1].match.chain) begin
            if (shadow_cfg[2*p+1].match.chain) chain_sets++;
            else chain_clears++;
          end
        end
        committed_cfg = shadow_cfg;
        pending_dict.push_back(shadow_dict_group);
        pending_cycle.push_back(cycle);
        last_commit = cycle;
        commits++;
        next_commit = cycle + $urandom_range(90, SHADOW_HOLD_CYCLES);
      end else if (cycle >= int'(last_commit + SHADOW_HOLD_CYCLES) && $urandom_range(5) == 0) begin
        if ($urandom_range(7) == 0) begin
          shadow_dict_group = GROUP_IDX_W'($urandom());
        end else begin
          case (bench.chain_percent != 0 ? $urandom_range(7) : 0)
            0, 1, 2: shadow_cfg[$urandom_range(NUM_GROUP_MATCHERS-1)] = bench.random_cfg();
            3, 4, 5: bench.random_pair(shadow_cfg, $urandom_range(NUM_GROUP_MATCHERS / 2 - 1));
            default: begin
              int unsigned tail;
              tail = 2 * $urandom_range(NUM_GROUP_MATCHERS / 2 - 1) + 1;
              shadow_cfg[tail].match.chain = !shadow_cfg[tail].match.chain;
            end
          endcase
        end
      end

      // the words of reference cycle cycle-3 use the setup committed at or before that cycle
      while (pending_cycle.size() > 0 && pending_cycle[0] + int'(STAGE_ALIGNED) <= cycle) begin
        bench.cfg        = pending_cfg.pop_front();
        bench.dict_group = pending_dict.pop_front();
        void'(pending_cycle.pop_front());
      end

      bench.drive(cycle, windows, aligns, cfgs, hits, matched, stream);
      window_s3                                  = windows;
      align_s3                                   = aligns;
      lane_cfg                                   = cfgs;
      expected[(cycle+HIT_DEPTH)%RING]           = hits;
      expected_matched[(cycle+HIT_DEPTH)%RING]   = matched;
      expected_known[(cycle+HIT_DEPTH)%RING]     = 1'b1;
      expected_stream[(cycle+STREAM_DEPTH)%RING] = stream;
      stream_known[(cycle+STREAM_DEPTH)%RING]    = 1'b1;

      @(negedge clk);
    end

    errors += bench.errors;
    $display("checks %0d, commits %0d, byte hits %0d, byte misses %0d, first words %0d", checks,
             commits, bench.byte_hits, bench.byte_misses, bench.first_words);
    $display("shared offsets %0d, not-equal hits %0d, blocked by invalid bytes %0d",
             bench.shared_offsets, bench.not_equal_hits, bench.invalid_blocked);
    $display("empty-mask windows %0d, two-word reaches %0d, dictionary words %0d",
             bench.empty_mask_windows, bench.two_word_reach, bench.dict_words);
    for (int s = 0; s < NUM_SIZES; s++) begin
      $display("words of %0d lanes: %0d", group_bench::size_of(s), bench.words_of_size[s]);
      if (group_bench::size_of(s) <= NUM_LANES && bench.words_of_size[s] == 0) begin
        fail($sformatf("no word of a %0d-lane group", group_bench::size_of(s)));
      end
    end
    for (int p = 0; p < BYTE_W; p++) begin
      if (bench.phases_seen[p] == 0) fail($sformatf("no word at byte phase %0d", p));
    end
    if (bench.byte_hits == 0 || bench.byte_misses == 0) fail("no byte hits or no misses");
    if (bench.shared_offsets == 0) fail("no offset with several byte hits");
    if (bench.not_equal_hits == 0) fail("no not-equal hit");
    if (bench.invalid_blocked == 0) fail("no window was blocked by an invalid byte");
    if (bench.empty_mask_windows == 0) fail("no window met a matcher with an empty mask");
    if (bench.two_word_reach == 0) fail("no hit reached two words back");
    if (bench.dict_words == 0) fail("no word of the dictionary group");
    if (commits < 10) fail("too few commits");
    $display("lane count changes %0d, %0d of them by a commit to another group",
             lane_count_changes, dict_switches);
    if (dict_switches == 0) fail("the dictionary never moved to a group of another lane count");
    $display("hits in partial windows %0d, old column hits masked %0d, first windows in part %0d",
             bench.partial_hits, bench.old_hits_masked, bench.partial_first_windows);
    $display("advances without a new column %0d", bench.quiet_advances);
    for (int e = 0; e < BYTE_W; e++) begin
      if (bench.steady) continue;
      if (bench.first_end_hits[e] == 0) fail($sformatf("no hit with first_end %0d", e));
    end
    for (int w = 0; w < COLUMNS; w++) begin
      if (bench.steady) continue;
      if (bench.turn_hits[w] == 0) fail($sformatf("no hit with column turn %0d", w));
      if (bench.start_column_hits[w] == 0) fail($sformatf("no hit with start column %0d", w));
    end
    for (int c = 0; c <= WORD_W; c++) begin
      if (bench.steady && c != 0 && c != WORD_W) begin
        if (bench.advances_seen[c] != 0) fail($sformatf("a steady run advanced by %0d", c));
      end else if (bench.advances_seen[c] == 0) begin
        fail($sformatf("no advance by %0d bits", c));
      end
    end
    if (bench.steady) begin
      if (bench.partial_hits != 0 || bench.turn_hits[0] != bench.first_end_hits.sum() ||
          bench.start_column_hits[0] != bench.turn_hits[0]) begin
        fail("a steady run left the word boundary");
      end
    end else if (bench.partial_hits == 0 || bench.old_hits_masked == 0 ||
                 bench.partial_first_windows == 0 || bench.quiet_advances == 0) begin
      fail("a partial window case was not reached");
    end
    if (bench.chain_percent != 0) begin
      $display("pair hits %0d, misses %0d, equal %0d, not equal %0d, blocked %0d, empty %0d",
               bench.pair_hits, bench.pair_misses, bench.pair_equal_hits,
               bench.pair_not_equal_hits, bench.pair_blocked, bench.pair_empty_windows);
      $display("pair hits with a half empty %0d, head deciding %0d, deep reach %0d",
               bench.pair_half_empty_hits, bench.pair_head_decides, bench.pair_deep_reach);
      $display("pair hits by head field: below 8 %0d, above 64 %0d, off the byte grid %0d",
               bench.pair_short_field, bench.pair_long_field, bench.pair_odd_field);
      $display("quiet head words %0d, chain set %0d and cleared %0d while words flow",
               bench.quiet_head_words, chain_sets, chain_clears);
      for (int j = 0; j < int'(LANE_BYTES * NUM_LANES); j++) begin
        if (bench.pair_at_byte[j] == 0) fail($sformatf("no pair hit at byte %0d", j));
      end
      for (int p = 0; p < BYTE_W; p++) begin
        if (bench.pair_at_phase[p] == 0) fail($sformatf("no pair hit at byte phase %0d", p));
      end
      for (int n = 1; n <= NUM_LANES; n++) begin
        if ((n <= 3 || n == NUM_LANES) && bench.pair_of_size[n-1] == 0) begin
          fail($sformatf("no pair hit in a %0d-lane group", n));
        end
      end
      for (int b = 1; b <= int'(SPANS); b++) begin
        if (bench.pair_of_span[b-1] == 0) fail($sformatf("no pair hit with a %0d-byte head", b));
      end
      if (bench.pair_short_field == 0) fail("no pair hit with a head field below 8");
      if (bench.pair_long_field == 0) fail("no pair hit with a head field above 64");
      if (bench.pair_odd_field == 0) fail("no pair hit with a head field off the byte grid");
      if (bench.pair_equal_hits == 0) fail("no equal pair hit");
      if (bench.pair_not_equal_hits == 0) fail("no not-equal pair hit");
      if (bench.pair_misses == 0) fail("no pair miss");
      if (bench.pair_empty_windows == 0) fail("no pair window without a compared bit");
      if (bench.pair_half_empty_hits == 0) fail("no pair hit with one half empty");
      if (bench.pair_blocked == 0) fail("no pair window was blocked by an invalid byte");
      if (bench.pair_head_decides == 0) fail("no pair window decided by its head alone");
      if (bench.pair_deep_reach == 0) fail("no pair hit reached past eight history bytes");
      if (bench.quiet_head_words == 0) fail("no word met a chained head");
      if (chain_sets == 0 || chain_clears == 0) fail("chain never set or never cleared");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

  // the stream as the edge that ends its cycle finds it
  always @(posedge clk) last_stream <= stream_s4;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
