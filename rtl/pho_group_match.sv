module pho_group_match
  import pho_pkg::*;
#(
    parameter bit TAIL = 1'b0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // the chain bit of an even matcher is reserved, and a tail ignores the pair's group
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_group_match_cfg_t                      regs_match_cfg,
    input  logic                                      regs_match_chain,
    input  logic                   [ GROUP_IDX_W-1:0] regs_match_pair_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      group_match_decode_s2,
    input  logic                                      group_match_load_s3,
    // the column turn is not needed here, nor the head's compare by a head
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_group_pair_stream_t [  NUM_GROUPS-1:0] destripe_match_stream_s4,
    input  logic                   [STREAM_BYTES-1:0] head_match_differ_s5,
    input  logic                   [STREAM_BYTES-1:0] head_match_complete_s5,
    input  logic                                      head_match_live_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [STREAM_BYTES-1:0] match_tail_differ_s5,
    output logic                   [STREAM_BYTES-1:0] match_tail_complete_s5,
    output logic                                      match_tail_live_s4,
    output pho_group_hit_t                            match_merge_hit_s6
);

  localparam int unsigned SPAN_BYTES = PATTERN_W / BYTE_W;
  localparam int unsigned SHIFT_W = $clog2(PATTERN_W);
  localparam int unsigned BIT_IDX_W = $clog2(BYTE_W);
  localparam int unsigned PART_BYTES = BYTE_W;
  localparam int unsigned PARTS = STREAM_BYTES / PART_BYTES;
  localparam int unsigned PART_COUNT_W = $clog2(PART_BYTES) + 1;
  localparam int unsigned REACH_BYTES = PAIR_HISTORY_BYTES - STREAM_HISTORY_BYTES;
  localparam int unsigned POSITIONS = REACH_BYTES + STREAM_BYTES;

  // pattern and mask sit at the top of the 64-bit field, so bit 63 meets the end of byte j
  typedef struct packed {
    logic [PATTERN_W-1:0]  pattern;
    logic [PATTERN_W-1:0]  mask;
    logic [SPAN_BYTES-1:0] span;
    logic                  not_equal;
  } active_cfg_t;

  typedef struct packed {
    logic [SHIFT_W-1:0]    shift;
    logic [SPAN_BYTES-1:0] span;
    logic                  live;
  } decoded_cfg_t;

  function automatic decoded_cfg_t decode(logic [PATTERN_W-1:0] mask,
                                          logic [PATTERN_LEN_W-1:0] length, logic whole);
    decoded_cfg_t                     result;
    logic         [PATTERN_LEN_W-1:0] rounded;
    logic         [    PATTERN_W-1:0] in_length;
    // clamp to 8 to 64 bits, then whole bytes; a chained tail is always 64 bits
    if (whole) begin
      rounded = PATTERN_LEN_W'(PATTERN_W);
    end else if (length < PATTERN_LEN_W'(PATTERN_MIN_LEN)) begin
      rounded = PATTERN_LEN_W'(PATTERN_MIN_LEN);
    end else if (length > PATTERN_LEN_W'(PATTERN_W)) begin
      rounded = PATTERN_LEN_W'(PATTERN_W);
    end else begin
      rounded = {length[PATTERN_LEN_W-1:BIT_IDX_W], BIT_IDX_W'(0)};
    end
    result.shift = SHIFT_W'(PATTERN_LEN_W'(PATTERN_W) - rounded);
    for (int k = 0; k < SPAN_BYTES; k++) begin
      result.span[k] = PATTERN_LEN_W'(BYTE_W * (SPAN_BYTES - k)) <= rounded;
    end
    // a matcher without a compared bit never hits in either mode
    for (int k = 0; k < PATTERN_W; k++) begin
      in_length[k] = PATTERN_LEN_W'(k) < rounded;
    end
    result.live = |(mask & in_length);
    return result;
  endfunction

  // balanced adder trees; each level adds neighbouring sums in place, so the counts are powers of two
  function automatic logic [PART_COUNT_W-1:0] count_part(logic [PART_BYTES-1:0] bits);
    logic [PART_BYTES-1:0][PART_COUNT_W-1:0] sum;
    for (int k = 0; k < PART_BYTES; k++) begin
      sum[k] = PART_COUNT_W'(bits[k]);
    end
    for (int width = PART_BYTES; width > 1; width = width / 2) begin
      for (int k = 0; k < width / 2; k++) begin
        sum[k] = sum[2*k] + sum[2*k+1];
      end
    end
    return sum[0];
  endfunction

  function automatic logic [BYTE_HITS_W-1:0] count_parts(
      logic [PARTS-1:0][PART_COUNT_W-1:0] counts);
    logic [PARTS-1:0][BYTE_HITS_W-1:0] sum;
    for (int k = 0; k < PARTS; k++) begin
      sum[k] = BYTE_HITS_W'(counts[k]);
    end
    for (int width = PARTS; width > 1; width = width / 2) begin
      for (int k = 0; k < width / 2; k++) begin
        sum[k] = sum[2*k] + sum[2*k+1];
      end
    end
    return sum[0];
  endfunction

  decoded_cfg_t                                                decoded_cfg;
  active_cfg_t                                                 active_cfg;
  logic                                                        active_live;
  logic                                                        active_chain;
  logic                   [  NUM_GROUPS-1:0]                   active_select;

  pho_group_pair_stream_t                                      stream_s4;
  logic                   [   POSITIONS-1:0]                   position_differ_s4;
  logic                   [   POSITIONS-1:0]                   position_complete_s4;
  logic                   [STREAM_BYTES-1:0]                   differ_s4;
  logic                   [STREAM_BYTES-1:0]                   complete_s4;
  logic                   [     COLUMNS-1:0]                   column_new_s4;
  logic                   [STREAM_BYTES-1:0]                   byte_new_s4;
  logic                   [STREAM_BYTES-1:0]                   differ_s5;
  logic                   [STREAM_BYTES-1:0]                   complete_s5;
  logic                                                        enable_s5;
  logic                                                        not_equal_s5;
  logic                   [STREAM_BYTES-1:0]                   byte_hit_s5;
  logic                                                        word_valid_s5;
  logic                   [  BYTE_END_W-1:0]                   first_end_s5;
  logic                   [LANE_COUNT_W-1:0]                   lane_count_s5;
  logic                   [ GROUP_IDX_W-1:0]                   group_s5;
  logic                   [  LANE_BYTES-1:0]                   lane_byte_hit_s5;
  logic                   [      WORD_W-1:0]                   hit_s5;
  logic                   [       PARTS-1:0][PART_COUNT_W-1:0] part_count_s5;
  logic                   [ BYTE_HITS_W-1:0]                   byte_hits_s5;
  logic                                                        word_valid_s6;

  // length and empty-mask decode, one cycle ahead of the load, which alone reads it
  always_ff @(posedge clk) begin
    if (group_match_decode_s2) begin
      decoded_cfg <=
          decode(regs_match_cfg.match.mask, regs_match_cfg.match.length, TAIL && regs_match_chain);
    end
  end

  // active setup
  // the group select, live and chain keep a reset, because the select picks the stream valid and
  // no hit is formed while live is low. Both matchers of a pair load the tail's chain bit at the
  // same commit, and a chained head takes the tail's group. The group is kept one-hot to take
  // its decode off the compare path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_live   <= 1'b0;
      active_chain  <= 1'b0;
      active_select <= NUM_GROUPS'(1);
    end else if (group_match_load_s3) begin
      active_live  <= decoded_cfg.live;
      active_chain <= regs_match_chain;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!TAIL && regs_match_chain) begin
          active_select[g] <= regs_match_pair_group == GROUP_IDX_W'(g);
        end else begin
          active_select[g] <= regs_match_cfg.group == GROUP_IDX_W'(g);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_match_load_s3) begin
      active_cfg.pattern   <= regs_match_cfg.match.pattern << decoded_cfg.shift;
      active_cfg.mask      <= regs_match_cfg.match.mask << decoded_cfg.shift;
      active_cfg.span      <= decoded_cfg.span;
      active_cfg.not_equal <= regs_match_cfg.match.not_equal;
    end
  end

  // compare at every byte of the word and at the eight bytes before it
  always_comb begin
    stream_s4 = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      stream_s4 |= destripe_match_stream_s4[g] &
          {$bits(pho_group_pair_stream_t) {active_select[g]}};
    end
  end

  always_comb begin
    for (int q = 0; q < POSITIONS; q++) begin
      logic [PATTERN_W-1:0] window;
      window                  = stream_s4.data[q+:SPAN_BYTES];
      position_differ_s4[q]   = |((window ^ active_cfg.pattern) & active_cfg.mask);
      position_complete_s4[q] = &(stream_s4.byte_valid[q+:SPAN_BYTES] | ~active_cfg.span);
    end
  end

  // bytes of the columns from start_column up are new
  always_comb begin
    for (int w = 0; w < COLUMNS; w++) begin
      column_new_s4[w] = START_COLUMN_W'(w) >= stream_s4.start_column;
    end
    byte_new_s4 = '0;
    for (int n = 1; n <= MAX_LANES; n++) begin
      for (int j = 0; j < LANE_BYTES * n; j++) begin
        if (stream_s4.lane_count == LANE_COUNT_W'(n)) begin
          byte_new_s4[j] |= column_new_s4[j/n];
        end
      end
    end
  end

  // a chained head takes the windows ending eight bytes earlier. The select is applied to the
  // compare results, not to the stream bytes, to keep its fan-out off the compare path. Bytes of
  // old columns were compared in an earlier cycle and count as incomplete.
  always_comb begin
    if (!TAIL && active_chain) begin
      differ_s4   = position_differ_s4[0+:STREAM_BYTES];
      complete_s4 = position_complete_s4[0+:STREAM_BYTES] & byte_new_s4;
    end else begin
      differ_s4   = position_differ_s4[REACH_BYTES+:STREAM_BYTES];
      complete_s4 = position_complete_s4[REACH_BYTES+:STREAM_BYTES] & byte_new_s4;
    end
  end

  // the compare results are registered before the halves of a pair meet, to keep the group
  // select and the pair on separate stages. The word valid and the empty-mask rule are folded
  // into one enable, which is applied after the count to keep its fan-out off the adders.
  assign match_tail_live_s4 = active_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s5 <= 1'b0;
      enable_s5     <= 1'b0;
      not_equal_s5  <= 1'b0;
    end else begin
      word_valid_s5 <= stream_s4.valid;
      if (TAIL) begin
        enable_s5 <= stream_s4.valid && (active_live || (active_chain && head_match_live_s4));
      end else begin
        enable_s5 <= stream_s4.valid && active_live && !active_chain;
      end
      not_equal_s5 <= active_cfg.not_equal;
    end
  end

  // the hit register below loads only after a valid window has set these
  always_ff @(posedge clk) begin
    if (stream_s4.valid) begin
      differ_s5     <= differ_s4;
      complete_s5   <= complete_s4;
      first_end_s5  <= stream_s4.first_end;
      lane_count_s5 <= stream_s4.lane_count;
      group_s5      <= stream_s4.group;
    end
  end

  assign match_tail_differ_s5   = differ_s5;
  assign match_tail_complete_s5 = complete_s5;

  // a chained tail hits for the pair and a chained head stays quiet
  if (TAIL) begin : g_tail
    logic [STREAM_BYTES-1:0] pair_differ_s5;
    logic [STREAM_BYTES-1:0] pair_complete_s5;
    logic                    chain_s5;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_s5 <= 1'b0;
      end else begin
        chain_s5 <= active_chain;
      end
    end

    assign pair_differ_s5   = differ_s5 | ({STREAM_BYTES{chain_s5}} & head_match_differ_s5);
    assign pair_complete_s5 = complete_s5 & (head_match_complete_s5 | {STREAM_BYTES{!chain_s5}});

    always_comb begin
      for (int j = 0; j < STREAM_BYTES; j++) begin
        byte_hit_s5[j] = pair_complete_s5[j] && (pair_differ_s5[j] == not_equal_s5);
      end
    end
  end else begin : g_head
    always_comb begin
      for (int j = 0; j < STREAM_BYTES; j++) begin
        byte_hit_s5[j] = complete_s5[j] && (differ_s5[j] == not_equal_s5);
      end
    end
  end

  // byte hits to window positions, bytes i*N to i*N+N-1 end at position 8 i + first_end
  always_comb begin
    lane_byte_hit_s5 = '0;
    for (int n = 1; n <= MAX_LANES; n++) begin
      for (int i = 0; i < LANE_BYTES; i++) begin
        for (int k = 0; k < n; k++) begin
          if (lane_count_s5 == LANE_COUNT_W'(n)) begin
            lane_byte_hit_s5[i] |= byte_hit_s5[i*n+k];
          end
        end
      end
    end
    hit_s5 = '0;
    for (int i = 0; i < LANE_BYTES; i++) begin
      hit_s5[OFFSET_W'(BYTE_W*i)+OFFSET_W'(first_end_s5)] = lane_byte_hit_s5[i];
    end
  end

  // byte hit count
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_count_s5[p] = count_part(byte_hit_s5[PART_BYTES*p+:PART_BYTES]);
    end
    byte_hits_s5 = count_parts(part_count_s5);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s6 <= 1'b0;
    end else begin
      word_valid_s6 <= word_valid_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_merge_hit_s6 <= '0;
    end else if (word_valid_s5 || word_valid_s6) begin
      match_merge_hit_s6.hit       <= {WORD_W{enable_s5}} & hit_s5;
      match_merge_hit_s6.byte_hits <= {BYTE_HITS_W{enable_s5}} & byte_hits_s5;
      match_merge_hit_s6.group     <= group_s5;
    end
  end

endmodule
