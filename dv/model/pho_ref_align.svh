`ifndef PHO_REF_ALIGN_SVH
`define PHO_REF_ALIGN_SVH

// step(T) must run once per reference cycle, after the words sampled at edge T
// are in the PHY record
class pho_ref_align;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam longint UI_MASK = (longint'(1) << pho_pkg::TIMESTAMP_W) - 1;
  localparam int SKEW_MAX = pho_pkg::SKEW_LIMIT_UI + pho_pkg::WANDER_UI;

  pho_phy phy;
  int unsigned num_lanes;

  // inputs of the current reference cycle
  pho_pkg::pho_group_cfg_t cfg_port[GROUPS];
  bit                      realign[GROUPS];
  int unsigned             down_limit[LANES];

  // lane state through the current reference cycle
  int unsigned lane_words[LANES];
  int unsigned lane_gap_run[LANES];
  bit          lane_valid[LANES];
  bit          lane_down[LANES];
  bit          lane_hit[LANES];
  longint      lane_marker[LANES];
  int unsigned lane_points[LANES];
  longint      lane_delta[LANES];
  int          lane_skew[LANES];
  int          skew_reg[LANES];
  longint      lane_discarded[LANES];
  int unsigned lane_unread[LANES];
  int unsigned lane_unread_peak[LANES];

  // words kept in each deskew FIFO, as indexes into the PHY record
  int          kept_map[LANES][$];
  longint      kept_marker[LANES];
  longint      ui_offset[GROUPS];
  int unsigned dropped_count[LANES];
  longint      overflow_word[LANES];
  longint      dropped_word[LANES];
  bit          keep_lost_word;

  // group state
  pho_pkg::pho_group_cfg_t  cfg[GROUPS];
  pho_pkg::pho_align_state_e state[GROUPS];
  bit          enable_last[GROUPS];
  bit          window_open[GROUPS];
  longint      window_start[GROUPS];
  longint      lock_cycle[GROUPS];
  int unsigned ref_lane[GROUPS];
  int unsigned byte_phase[GROUPS];
  longint      ref_marker[GROUPS];
  longint      lead[GROUPS];
  longint      lead_next[GROUPS];
  longint      next_word[GROUPS];
  longint      next_check[GROUPS];
  bit          first_pending[GROUPS];
  bit          lost[GROUPS];

  // frontier in aligned bits, that of the previous cycle and the stream's first bit
  longint      frontier[GROUPS];
  longint      frontier_last[GROUPS];
  longint      stream_start[GROUPS];
  bit          stream_pending[GROUPS];

  // results of the current reference cycle; a window delivers the bits [frontier_last, frontier)
  pho_pkg::pho_aligned_word_t word[LANES];
  pho_pkg::pho_lane_window_t  window[LANES];
  pho_pkg::pho_group_align_t  align[GROUPS];
  bit          delivers[GROUPS];
  longint      word_index[GROUPS];
  bit          loss_event[GROUPS];
  bit          error_event[GROUPS];
  bit          period_refused[GROUPS];
  bit          overlap_refused[GROUPS];
  bit          skew_measured[GROUPS];
  bit          fifo_near_full[GROUPS];

  // totals for the tests
  int unsigned lock_count[GROUPS];
  int unsigned error_count[GROUPS];
  int unsigned loss_count[GROUPS];
  int unsigned refused_count[GROUPS];
  int unsigned word_count[GROUPS];
  int unsigned overflow_count[GROUPS];
  int unsigned ignored_hits[LANES];
  longint      last_loss_cycle[GROUPS];
  longint      last_overflow_cycle[GROUPS];
  int unsigned frontier_errors;
  int unsigned partial_windows[GROUPS];
  int unsigned inside_word_windows[GROUPS];
  bit          verbose;

  function new(pho_phy phy, int unsigned num_lanes = LANES);
    this.phy       = phy;
    this.num_lanes = num_lanes;
    this.verbose   = 1'b0;
    this.frontier_errors = 0;
    for (int g = 0; g < GROUPS; g++) begin
      cfg_port[g]      = '0;
      lock_count[g]    = 0;
      error_count[g]   = 0;
      loss_count[g]    = 0;
      refused_count[g] = 0;
      word_count[g]    = 0;
      overflow_count[g] = 0;
      partial_windows[g] = 0;
      inside_word_windows[g] = 0;
      last_loss_cycle[g] = -1;
      last_overflow_cycle[g] = -1;
    end
    for (int l = 0; l < LANES; l++) begin
      down_limit[l]   = 0;
      ignored_hits[l] = 0;
    end
    reset();
  endfunction

  // reset of the unit, the PHY record restarts with it
  function void reset();
    for (int l = 0; l < LANES; l++) begin
      lane_words[l]   = 0;
      lane_gap_run[l] = 0;
      lane_valid[l]   = 1'b0;
      lane_down[l]    = 1'b0;
      lane_hit[l]     = 1'b0;
      lane_marker[l]  = 0;
      lane_points[l]  = 0;
      lane_delta[l]   = 0;
      lane_skew[l]    = 0;
      skew_reg[l]     = 0;
      word[l]         = '0;
      window[l]       = '0;
      window[l].start = pho_pkg::WINDOW_START_W'(pho_pkg::WORD_W);
      lane_discarded[l]   = 0;
      lane_unread[l]      = 0;
      lane_unread_peak[l] = 0;
      kept_map[l].delete();
      kept_marker[l]      = 0;
      dropped_count[l]    = 0;
      overflow_word[l]    = -1;
      dropped_word[l]     = -1;
    end
    keep_lost_word = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      cfg[g]           = '0;
      state[g]         = pho_pkg::ALIGN_DISABLED;
      enable_last[g]   = 1'b0;
      window_open[g]   = 1'b0;
      window_start[g]  = 0;
      lock_cycle[g]    = 0;
      ref_lane[g]      = 0;
      byte_phase[g]    = 0;
      ref_marker[g]    = 0;
      lead[g]          = 0;
      lead_next[g]     = 0;
      next_word[g]     = 0;
      next_check[g]    = 0;
      first_pending[g] = 1'b0;
      lost[g]          = 1'b0;
      ui_offset[g]     = 0;
      realign[g]       = 1'b0;
      align[g]         = '0;
      align[g].start   = pho_pkg::WINDOW_START_W'(pho_pkg::WORD_W);
      word_index[g]    = -1;
      frontier[g]      = 0;
      frontier_last[g] = 0;
      stream_start[g]  = 0;
      stream_pending[g] = 1'b0;
      delivers[g]      = 1'b0;
    end
  endfunction

  static function longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b) != 0 && a < 0) q--;
    return q;
  endfunction

  function bit in_group(int unsigned g, int unsigned l);
    return l >= cfg[g].first_lane && l < int'(cfg[g].first_lane) + int'(cfg[g].lane_count);
  endfunction

  function int unsigned kept_words(int unsigned l);
    return kept_map[l].size();
  endfunction

  // kept words of a lane with a record index below w
  function int unsigned kept_before(int unsigned l, longint w);
    int low = 0;
    int high = kept_map[l].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (kept_map[l][middle] < w) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // record word of kept word w; past the newest kept word the record runs on
  function longint kept_record_word(int unsigned l, longint w);
    if (w < 0) return w;
    if (w < kept_map[l].size()) return kept_map[l][w];
    return longint'(lane_words[l]) + w - kept_map[l].size();
  endfunction

  function longint kept_to_received(int unsigned l, longint kept_bit);
    return 32 * kept_record_word(l, floor_div(kept_bit, 32)) + (kept_bit & 31);
  endfunction

  // sampling edge of kept word w, -1 when the lane has not kept it
  function longint kept_cycle(int unsigned l, longint w);
    if (w < 0 || w >= kept_map[l].size()) return -1;
    return phy.lanes[l].word_cycle[kept_map[l][w]];
  endfunction

  function bit kept_bit(int unsigned l, longint kept_index);
    return phy.lanes[l].rx_data_bit(kept_to_received(l, kept_index));
  endfunction

  // aligned bits of a group sampled on every one of its lanes
  function longint lane_frontier(int unsigned l);
    return 32 * longint'(kept_words(l)) - lane_delta[l];
  endfunction

  function longint group_frontier(int unsigned g);
    longint lowest = 0;
    bit first = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      if (first || lane_frontier(l) < lowest) lowest = lane_frontier(l);
      first = 1'b0;
    end
    return lowest;
  endfunction

  // lane l's copy of aligned bit b of its group
  function bit aligned_bit(int unsigned l, longint b);
    return kept_bit(l, b + lane_delta[l]);
  endfunction

  // sampling edge of lane l's copy of aligned bit b, -1 when the lane has not kept it
  function longint aligned_bit_cycle(int unsigned l, longint b);
    return kept_cycle(l, floor_div(b + lane_delta[l], 32));
  endfunction

  // window position of aligned bit b in the current cycle of group g
  function int position_of(int unsigned g, longint b);
    return int'(b - (frontier[g] - pho_pkg::WORD_W));
  endfunction

  // bits [start, start+31] of a lane's FIFO stream as one word
  function bit [31:0] lane_bits(int unsigned l, longint start);
    bit [63:0] pair;
    longint w;
    int unsigned shift;
    if (start < 0) $fatal(1, "ref_align: lane %0d bit %0d before the record", l, start);
    w     = start >>> 5;
    shift = start & 31;
    if (w >= kept_map[l].size()) $fatal(1, "ref_align: lane %0d word %0d not in the FIFO", l, w);
    pair[31:0]  = phy.lanes[l].word_data[kept_map[l][w]];
    pair[63:32] = (shift != 0 && w + 1 < kept_map[l].size()) ? phy.lanes[l].word_data[kept_map[l][w+1]] : 32'h0;
    return 32'(pair >> shift);
  endfunction

  function bit [63:0] len_mask(int unsigned len);
    return (len >= 64) ? {64{1'b1}} : ((64'd1 << len) - 1);
  endfunction

  function int unsigned marker_length(int unsigned g);
    if (cfg[g].marker_len < pho_pkg::PATTERN_MIN_LEN) return pho_pkg::PATTERN_MIN_LEN;
    if (cfg[g].marker_len > pho_pkg::PATTERN_W) return pho_pkg::PATTERN_W;
    return cfg[g].marker_len;
  endfunction

  function bit marker_matches(int unsigned g, int unsigned l, longint first);
    bit [63:0] window;
    int unsigned len = marker_length(g);
    for (int k = 0; k < len; k++) window[k] = kept_bit(l, first + k);
    return ((window ^ cfg[g].marker) & cfg[g].marker_mask & len_mask(len)) == 0;
  endfunction

  // marker hit in the word sampled now, -1 if none
  function longint find_hit(int unsigned g, int unsigned l);
    bit [95:0] history;
    bit [63:0] window;
    int w = lane_words[l] - 1;
    int unsigned len = marker_length(g);
    longint found = -1;
    history = '0;
    history[95:64] = phy.lanes[l].word_data[w];
    if (w >= 1) history[63:32] = phy.lanes[l].word_data[w - 1];
    if (w >= 2) history[31:0] = phy.lanes[l].word_data[w - 2];
    for (int o = 0; o < 32; o++) begin
      longint first = 32 * longint'(w) + o - (len - 1);
      if (first < 0) continue;
      window = 64'(history >> (65 + o - len));
      if (((window ^ cfg[g].marker) & cfg[g].marker_mask & len_mask(len)) == 0) return first;
    end
    return found;
  endfunction

  // The read pointer is placed by counting stored words back from the hit, so a hit counts only
  // when the lane kept its hit word w and the three valid words before it.
  function bit hit_words_kept(int unsigned l, longint w);
    longint from = (w < 3) ? 0 : w - 3;
    return longint'(kept_before(l, w + 1)) - longint'(kept_before(l, from)) == w + 1 - from;
  endfunction

  function void start_search(int unsigned g);
    state[g]       = pho_pkg::ALIGN_SEARCH;
    window_open[g] = 1'b0;
    lost[g]        = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (in_group(g, l)) begin
        lane_hit[l]       = 1'b0;
        lane_discarded[l] = 0;
        lane_unread[l]    = 0;
      end
    end
  endfunction

  // unread words before LOCKED: from the word before the one holding the marker's first bit,
  // less the words discarded in settle
  function int unsigned unread_before_lock(int unsigned l);
    longint from;
    longint count;
    if (!lane_hit[l]) return 0;
    from = floor_div(lane_marker[l], 32) - 1;
    if (from < 0) from = 0;
    count = longint'(lane_words[l]) - from - lane_discarded[l];
    return (count < 0) ? 0 : int'(count);
  endfunction

  // Only a group held lost (LOCKED, auto_realign 0) keeps reading its stored words, so only
  // there does the lane lose its word of this cycle from the FIFO stream. Everywhere else the
  // stored words are discarded and the next search may need the word. The PHY record always
  // keeps it, because bit counts, marker hits and the lane's word count include it.
  function bit overflow(int unsigned g, int unsigned l, int unsigned unread);
    if (unread > lane_unread_peak[l]) lane_unread_peak[l] = unread;
    if (unread <= pho_pkg::FIFO_DEPTH || !lane_valid[l]) begin
      lane_unread[l] = unread;
      return 1'b0;
    end
    overflow_count[g]++;
    last_overflow_cycle[g] = phy.lanes[l].word_cycle[lane_words[l] - 1];
    overflow_word[l] = longint'(lane_words[l]) - 1;
    if (!keep_lost_word && state[g] == pho_pkg::ALIGN_LOCKED && !cfg[g].auto_realign) begin
      void'(kept_map[l].pop_back());
      dropped_count[l]++;
      dropped_word[l] = longint'(lane_words[l]) - 1;
      lane_unread[l] = unread - 1;
    end
    if (verbose) $display("ref_align: group %0d lane %0d overflows with %0d unread words", g, l, unread);
    return 1'b1;
  endfunction

  // enable, disable and realign of this reference cycle
  function void control(int unsigned g, longint t_now);
    bit enable = cfg_port[g].enable;
    bit rising = enable && !enable_last[g];
    enable_last[g] = enable;

    if (state[g] == pho_pkg::ALIGN_DISABLED) begin
      if (rising) begin
        pho_pkg::pho_group_cfg_t c = cfg_port[g];
        bit overlap = (c.lane_count == 0) || (int'(c.first_lane) + int'(c.lane_count) > int'(num_lanes));
        for (int h = 0; h < GROUPS; h++) begin
          if (h == g || state[h] == pho_pkg::ALIGN_DISABLED) continue;
          if (int'(c.first_lane) < int'(cfg[h].first_lane) + int'(cfg[h].lane_count) &&
              int'(cfg[h].first_lane) < int'(c.first_lane) + int'(c.lane_count)) overlap = 1'b1;
        end
        if (overlap) begin
          overlap_refused[g] = 1'b1;
          refused_count[g]++;
        end else if (c.marker_period != 0 && c.marker_period < pho_pkg::MIN_MARKER_PERIOD) begin
          period_refused[g] = 1'b1;
          refused_count[g]++;
        end else begin
          cfg[g] = c;
          start_search(g);
        end
      end
      return;
    end

    if (!enable) begin
      state[g] = pho_pkg::ALIGN_DISABLED;
      lost[g]  = 1'b0;
      return;
    end

    if (realign[g]) begin
      if (state[g] == pho_pkg::ALIGN_LOCKED && !lost[g] && t_now >= 0) begin
        // the search starts in this cycle, so the lane keeps its word
        keep_lost_word = 1'b1;
        void'(locked(g, t_now));
        keep_lost_word = 1'b0;
        fifo_near_full[g] = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          if (in_group(g, l)) word[l] = '0;
        end
        word_index[g] = -1;
      end
      start_search(g);
    end
  endfunction

  function void search(int unsigned g, longint t);
    bit all_hit = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      if (lane_valid[l] && !lane_hit[l]) begin
        longint first = find_hit(g, l);
        if (first >= 0 && !hit_words_kept(l, longint'(lane_words[l]) - 1)) begin
          if (verbose) $display("ref_align: group %0d lane %0d hit at %0d ignored after a dropped word", g, l, t);
          ignored_hits[l]++;
          first = -1;
        end
        if (first >= 0) begin
          lane_hit[l]    = 1'b1;
          lane_marker[l] = first;
          if (!window_open[g]) begin
            window_open[g]  = 1'b1;
            window_start[g] = t;
          end
        end
      end
      all_hit &= lane_hit[l];
    end

    for (int l = 0; l < LANES; l++) begin
      if (in_group(g, l) && overflow(g, l, unread_before_lock(l))) begin
        error_event[g] = 1'b1;
        error_count[g]++;
        start_search(g);
        return;
      end
    end

    if (!window_open[g]) return;
    if (all_hit) begin
      state[g]      = pho_pkg::ALIGN_SETTLE;
      lock_cycle[g] = t;
      for (int l = 0; l < LANES; l++) begin
        if (in_group(g, l)) lane_points[l] = 0;
      end
      if (verbose) $display("ref_align: group %0d lock cycle %0d window %0d", g, t, window_start[g]);
    end else if (t >= window_start[g] + pho_pkg::SEARCH_WINDOW_CYCLES) begin
      error_event[g] = 1'b1;
      error_count[g]++;
      if (verbose) $display("ref_align: group %0d window miss at %0d", g, t);
      start_search(g);
    end
  endfunction

  function longint bits_since_marker(int unsigned l);
    return 32 * longint'(lane_words[l]) - lane_marker[l];
  endfunction

  // skews of t_end against the reference lane, the skew registers and the first lane's lead;
  // returns whether a skew is past the limit
  function bit measure_skews(int unsigned g, int unsigned best);
    bit too_far = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      lane_skew[l] = bits_since_marker(l) - bits_since_marker(best);
      skew_reg[l]  = (lane_skew[l] > 511) ? 511 : (lane_skew[l] < -512) ? -512 : lane_skew[l];
      if (lane_skew[l] > SKEW_MAX || lane_skew[l] < -SKEW_MAX) too_far = 1'b1;
    end
    lead_next[g]     = lane_skew[cfg[g].first_lane];
    skew_measured[g] = 1'b1;
    return too_far;
  endfunction

  function void settle(int unsigned g, longint t);
    longint low = 0;
    bit first = 1'b1;
    int unsigned best;
    bit too_far = 1'b0;
    int unsigned fewest = pho_pkg::FIFO_DEPTH;
    bit overflowed = 1'b0;

    // FIFO limit, then the discard of this cycle, which counts from the next one
    for (int l = 0; l < LANES; l++) begin
      int unsigned unread;
      if (!in_group(g, l)) continue;
      unread = unread_before_lock(l);
      if (overflow(g, l, unread)) overflowed = 1'b1;
      if (lane_unread[l] < fewest) fewest = lane_unread[l];
    end
    if (overflowed && t != lock_cycle[g] + pho_pkg::SETTLE_CYCLES) begin
      error_event[g] = 1'b1;
      error_count[g]++;
      start_search(g);
      return;
    end
    if (!overflowed) begin
      for (int l = 0; l < LANES; l++) begin
        if (in_group(g, l)) lane_discarded[l] += (fewest == 0) ? 0 : ((fewest - 1 < 7) ? fewest - 1 : 7);
      end
    end

    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      if (first || bits_since_marker(l) < low) low = bits_since_marker(l);
      first = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      if (in_group(g, l) && bits_since_marker(l) == low) lane_points[l]++;
    end
    if (verbose) begin
      string line = "";
      for (int l = 0; l < LANES; l++) begin
        if (in_group(g, l)) line = {line, $sformatf(" %0d:%0d/%0d", l, bits_since_marker(l), lane_points[l])};
      end
      $display("ref_align: group %0d settle %0d b/points%s", g, t, line);
    end
    if (t != lock_cycle[g] + pho_pkg::SETTLE_CYCLES) return;

    // reference lane and skews at the end of settle
    best = cfg[g].first_lane;
    for (int l = 0; l < LANES; l++) begin
      if (in_group(g, l) && lane_points[l] > lane_points[best]) best = l;
    end

    // An overflow in t_end fails the attempt, but the skew registers and the first lane's
    // lead still take the skews of t_end, which are reported at each t_end, passed or failed.
    if (overflowed) begin
      void'(measure_skews(g, best));
      error_event[g]   = 1'b1;
      error_count[g]++;
      if (verbose) $display("ref_align: group %0d overflow at the end of settle %0d, skews measured", g, t);
      start_search(g);
      return;
    end
    ref_lane[g]   = best;
    for (int l = 0; l < LANES; l++) begin
      longint marker_word;
      if (!in_group(g, l)) continue;
      marker_word = floor_div(lane_marker[l], 32);
      kept_marker[l] = 32 * longint'(kept_before(l, marker_word)) + (lane_marker[l] & 31);
      if (kept_before(l, marker_word + 1) == kept_before(l, marker_word)) begin
        $fatal(1, "ref_align: group %0d lane %0d locked on a marker that starts in a dropped word", g, l);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (in_group(g, l)) lane_delta[l] = kept_marker[l] - kept_marker[best];
    end
    ref_marker[g] = kept_marker[best];
    ui_offset[g]  = lane_marker[cfg[g].first_lane] - kept_marker[cfg[g].first_lane];
    byte_phase[g] = lane_marker[best] & 31;
    too_far = measure_skews(g, best);
    if (too_far) begin
      error_event[g] = 1'b1;
      error_count[g]++;
      if (verbose) $display("ref_align: group %0d skew over the limit at %0d", g, t);
      start_search(g);
      return;
    end

    state[g]         = pho_pkg::ALIGN_LOCKED;
    first_pending[g] = 1'b1;
    lost[g]          = 1'b0;
    lock_count[g]++;
    frontier[g]       = group_frontier(g);
    stream_start[g]   = frontier[g];
    stream_pending[g] = 1'b1;

    // words complete by now were popped in settle and dropped
    next_word[g] = -1;
    for (int l = 0; l < LANES; l++) begin
      longint n;
      if (!in_group(g, l)) continue;
      n = floor_div(32 * longint'(kept_words(l)) - 31 - lane_delta[l] + 31, 32);
      if (next_word[g] < 0 || n < next_word[g]) next_word[g] = n;
    end

    // first marker instance checked by the monitor
    next_check[g] = 1;
    if (cfg[g].marker_period != 0) begin
      while (floor_div(ref_marker[g] + 32 * next_check[g] * cfg[g].marker_period +
                       marker_length(g) - 1, 32) < next_word[g]) begin
        next_check[g]++;
      end
    end
    if (verbose) begin
      $display("ref_align: group %0d locked at %0d ref %0d phase %0d first word %0d", g, t,
               ref_lane[g], byte_phase[g], next_word[g]);
      for (int l = 0; l < LANES; l++) begin
        if (in_group(g, l)) $display("ref_align:   lane %0d marker %0d words %0d skew %0d tx %0d kept %0d lost %0d", l,
                                     lane_marker[l], lane_words[l], lane_skew[l],
                                     phy.lanes[l].rx_tx_index(lane_marker[l]), kept_marker[l], dropped_count[l]);
      end
    end
  endfunction

  // returns 1 when a word pops in this reference cycle
  function bit locked(int unsigned g, longint t);
    bit pop = 1'b1;
    bit loss = 1'b0;
    longint n = next_word[g];

    // unread words hold a bit of aligned word n or a later one
    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      if (overflow(g, l, int'(longint'(kept_words(l)) - floor_div(32 * n + lane_delta[l], 32)))) loss = 1'b1;
    end

    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      if (32 * n + 31 + lane_delta[l] >= 32 * longint'(kept_words(l))) pop = 1'b0;
      if (lane_down[l]) loss = 1'b1;

      // words not yet consumed by the next aligned word, close to the FIFO depth
      if (kept_words(l) - floor_div(32 * n + lane_delta[l], 32) >= pho_pkg::FIFO_DEPTH - 1) begin
        fifo_near_full[g] = 1'b1;
      end
    end

    if (pop) begin
      for (int l = 0; l < LANES; l++) begin
        if (!in_group(g, l)) continue;
        word[l].valid = 1'b1;
        word[l].first = first_pending[g];
        word[l].data  = lane_bits(l, 32 * n + lane_delta[l]);
      end
      first_pending[g] = 1'b0;
      word_index[g]    = n;
      next_word[g]     = n + 1;
      word_count[g]++;

      // marker monitor on the word holding the expected marker's last bit
      if (cfg[g].marker_period != 0) begin
        longint start = ref_marker[g] + 32 * next_check[g] * cfg[g].marker_period;
        if (floor_div(start + marker_length(g) - 1, 32) == n) begin
          for (int l = 0; l < LANES; l++) begin
            if (in_group(g, l) && !marker_matches(g, l, start + lane_delta[l])) begin
              loss = 1'b1;
              if (verbose) $display("ref_align: group %0d lane %0d marker missing at %0d", g, l, t);
            end
          end
          next_check[g]++;
        end
      end
    end

    if (loss && !lost[g]) begin
      loss_event[g] = 1'b1;
      loss_count[g]++;
      last_loss_cycle[g] = t;
      if (verbose) $display("ref_align: group %0d loss at %0d", g, t);
    end
    if (loss) lost[g] = 1'b1;
    return pop;
  endfunction

  function void step(longint t);
    for (int l = 0; l < LANES; l++) begin
      word[l] = '0;
      window[l] = '0;
      window[l].start = pho_pkg::WINDOW_START_W'(pho_pkg::WORD_W);
      lane_valid[l] = 1'b0;
      if (phy.lanes[l].words() > lane_words[l]) begin
        if (phy.lanes[l].word_cycle[lane_words[l]] == t) lane_valid[l] = 1'b1;
      end
      if (lane_valid[l]) begin
        kept_map[l].push_back(int'(lane_words[l]));
        lane_words[l]++;
        lane_gap_run[l] = 0;
        lane_down[l]    = 1'b0;
      end else begin
        lane_gap_run[l]++;
        lane_down[l] = (down_limit[l] != 0) && (lane_gap_run[l] > down_limit[l]);
      end
    end

    for (int g = 0; g < GROUPS; g++) begin
      pho_pkg::pho_align_state_e seen;
      bit pop = 1'b0;
      int unsigned first_lane;

      loss_event[g]      = 1'b0;
      error_event[g]     = 1'b0;
      period_refused[g]  = 1'b0;
      overlap_refused[g] = 1'b0;
      skew_measured[g]   = 1'b0;
      fifo_near_full[g]  = 1'b0;
      word_index[g]      = -1;

      lead_next[g] = lead[g];
      delivers[g]  = 1'b0;
      control(g, t);
      seen = state[g];
      align[g] = '0;
      align[g].state = seen;
      align[g].start = pho_pkg::WINDOW_START_W'(pho_pkg::WORD_W);

      case (seen)
        pho_pkg::ALIGN_SEARCH: search(g, t);
        pho_pkg::ALIGN_SETTLE: settle(g, t);
        pho_pkg::ALIGN_LOCKED: pop = locked(g, t);
        default: ;
      endcase

      first_lane = (seen == pho_pkg::ALIGN_DISABLED) ? cfg_port[g].first_lane : cfg[g].first_lane;
      if (seen == pho_pkg::ALIGN_LOCKED) begin
        longint n = pop ? word_index[g] : next_word[g];
        longint offset_in_word = frontier[g] - 32 * n;
        frontier_last[g] = frontier[g];
        frontier[g]      = group_frontier(g);
        delivers[g]      = 1'b1;
        deliver(g, stream_pending[g]);
        align[g].start        = pho_pkg::WINDOW_START_W'(pho_pkg::WORD_W - (frontier[g] - frontier_last[g]));
        align[g].phase        = pho_pkg::OFFSET_W'(frontier[g] & 31);
        align[g].word_offset  = pho_pkg::OFFSET_W'(offset_in_word);
        align[g].stream_first = stream_pending[g];
        if (align[g].start != 0 && align[g].start != pho_pkg::WORD_W) partial_windows[g]++;
        if (align[g].phase != 0) inside_word_windows[g]++;
        stream_pending[g]     = 1'b0;
        align[g].word_valid    = pop;
        align[g].first_word    = pop && word[cfg[g].first_lane].first;
        align[g].lost          = lost[g];
        align[g].byte_phase    = pho_pkg::OFFSET_W'(byte_phase[g]);
        align[g].ref_lane      = pho_pkg::LANE_IDX_W'(ref_lane[g]);
        // received bits up to the lock, then 32 a delivered word, so a word lost while held
        // lost does not step the count
        align[g].first_lane_ui =
            pho_pkg::TIMESTAMP_W'((32 * n + lane_delta[first_lane] + ui_offset[g]) & UI_MASK);
        align[g].frontier_ui =
            pho_pkg::TIMESTAMP_W'((32 * n + offset_in_word + lane_delta[first_lane] + ui_offset[g]) & UI_MASK);
        if (lost[g] && cfg[g].auto_realign) start_search(g);
      end else begin
        align[g].first_lane_ui =
            pho_pkg::TIMESTAMP_W'((32 * longint'(lane_words[first_lane]) - lead[g]) & UI_MASK);
        align[g].frontier_ui = align[g].first_lane_ui;
      end
      lead[g] = lead_next[g];
    end
  endfunction

  // lane windows of a locked group: the 32 bits that end at its frontier, those delivered before
  // this cycle read as zero
  protected function void deliver(int unsigned g, bit first);
    longint advance = frontier[g] - frontier_last[g];
    int unsigned start;
    if (advance < 0 || advance > pho_pkg::WORD_W) begin
      $error("ref_align: group %0d frontier moves from %0d to %0d", g, frontier_last[g], frontier[g]);
      frontier_errors++;
      advance = (advance < 0) ? 0 : pho_pkg::WORD_W;
      frontier_last[g] = frontier[g] - advance;
    end
    start = pho_pkg::WORD_W - int'(advance);
    for (int l = 0; l < LANES; l++) begin
      if (!in_group(g, l)) continue;
      window[l].start = pho_pkg::WINDOW_START_W'(start);
      window[l].first = first;
      window[l].data  = '0;
      for (int i = start; i < pho_pkg::WORD_W; i++) begin
        window[l].data[i] = aligned_bit(l, frontier[g] - pho_pkg::WORD_W + i);
      end
    end
  endfunction

  // aligned bit k of the word popped now maps to one transmitted UI on every lane
  function bit aligned_to_tx(int unsigned g, output string why);
    longint n = word_index[g];
    longint expected;
    why = "";
    if (n < 0) return 1'b1;
    for (int k = 0; k < 32; k++) begin
      expected = -3;
      for (int l = 0; l < LANES; l++) begin
        longint tx;
        if (!in_group(g, l)) continue;
        tx = phy.lanes[l].rx_tx_index(kept_to_received(l, 32 * n + k + lane_delta[l]));
        if (expected == -3) expected = tx;
        else if (tx != expected) begin
          $sformat(why, "group %0d word %0d bit %0d lane %0d tx %0d, lane %0d tx %0d", g, n, k,
                   cfg[g].first_lane, expected, l, tx);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

endclass

`endif
