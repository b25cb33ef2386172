module pho_destripe
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // only the lane range of each group is read here, and only the frontier of its alignment
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_group_cfg_t         [NUM_GROUPS-1:0]                   regs_destripe_lane_cfg,
    input  pho_lane_window_t       [ NUM_LANES-1:0]                   deskew_destripe_window_s3,
    input  pho_group_align_t       [NUM_GROUPS-1:0]                   deskew_destripe_align_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [NUM_GROUPS-1:0][COLUMN_IDX_W-1:0] destripe_top_column_turn_s3,
    output pho_group_pair_stream_t [NUM_GROUPS-1:0]                   destripe_match_stream_s4
);

  // the oldest history byte of a one-lane group begins 159 bits before the frontier
  localparam int unsigned HISTORY_COLUMNS = PAIR_HISTORY_BYTES;
  localparam int unsigned ALL_COLUMNS = HISTORY_COLUMNS + COLUMNS;
  localparam int unsigned TAIL_W = BYTE_W * ALL_COLUMNS + BYTE_W - 1;
  localparam int unsigned FRAMED_W = BYTE_W * ALL_COLUMNS;
  localparam int unsigned FILLED_W = 8;
  localparam int unsigned FILLED_MAX = TAIL_W;

  typedef logic [NUM_LANES-1:0][TAIL_W-1:0] lane_tails_t;
  typedef logic [STREAM_BYTES-1:0][BYTE_W-1:0] stream_bytes_t;
  typedef logic [PAIR_HISTORY_BYTES-1:0][BYTE_W-1:0] history_bytes_t;

  // stream byte t, counted back from byte 0 of the window when negative, lies in column
  // floor(t / n) on lane t mod n
  function automatic int column_of(int t, int n);
    if (t >= 0) return t / n;
    return -((-t - 1) / n) - 1;
  endfunction

  // lane range, decoded to one-hot selects
  logic        [NUM_GROUPS-1:0][        NUM_LANES-1:0]             first_select;
  logic        [NUM_GROUPS-1:0][        NUM_LANES-1:0]             count_select;
  logic        [NUM_GROUPS-1:0][     LANE_COUNT_W-1:0]             lane_count;

  // lane tails, the newest bit at the top
  lane_tails_t                                                     tail;
  lane_tails_t                                                     tail_s3;
  logic        [ NUM_LANES-1:0][         FILLED_W-1:0]             filled;
  logic        [ NUM_LANES-1:0][         FILLED_W-1:0]             filled_s3;

  logic        [NUM_GROUPS-1:0]                                    valid_s4;
  logic        [NUM_GROUPS-1:0][       BYTE_END_W-1:0]             first_end_s4;
  logic        [NUM_GROUPS-1:0][     COLUMN_IDX_W-1:0]             column_turn_s4;
  logic        [NUM_GROUPS-1:0][   START_COLUMN_W-1:0]             start_column_s4;
  logic        [NUM_GROUPS-1:0][PAIR_WINDOW_BYTES-1:0]             byte_valid_s4;
  logic        [NUM_GROUPS-1:0][PAIR_WINDOW_BYTES-1:0][BYTE_W-1:0] data_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_select <= '0;
      count_select <= '0;
      lane_count   <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          first_select[g][lane] <= regs_destripe_lane_cfg[g].first_lane == LANE_IDX_W'(lane);
          count_select[g][lane] <= regs_destripe_lane_cfg[g].lane_count == LANE_COUNT_W'(lane + 1);
        end
        lane_count[g] <= regs_destripe_lane_cfg[g].lane_count;
      end
    end
  end

  // tail step by the count of new bits
  // the old bits move down by 32 - start, taken as a shift up by start of a word above the tail,
  // to keep the subtract off the shift. Bits older than the stream's first bit stay in the tail,
  // and filled marks them invalid.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      // the low word only takes the bits that leave the tail
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ TAIL_W+WORD_W-1:0] moved;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [WINDOW_START_W-1:0] advance;
      logic [        FILLED_W:0] sum;
      moved = {(WORD_W)'(0), tail[lane]} << deskew_destripe_window_s3[lane].start;
      tail_s3[lane] = moved[WORD_W+:TAIL_W] |
          {deskew_destripe_window_s3[lane].data, (TAIL_W - WORD_W)'(0)};
      advance = WINDOW_START_W'(WORD_W) - deskew_destripe_window_s3[lane].start;
      sum = (FILLED_W + 1)'(deskew_destripe_window_s3[lane].first ? '0 : filled[lane]) +
          (FILLED_W + 1)'(advance);
      filled_s3[lane] = sum > (FILLED_W + 1)'(FILLED_MAX) ? FILLED_W'(FILLED_MAX) : FILLED_W'(sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (deskew_destripe_window_s3[lane].start != WINDOW_START_W'(WORD_W) ||
            deskew_destripe_window_s3[lane].first) begin
          filled[lane] <= filled_s3[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (deskew_destripe_window_s3[lane].start != WINDOW_START_W'(WORD_W)) begin
        tail[lane] <= tail_s3[lane];
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    lane_tails_t                                           slot_s3;
    logic           [         NUM_LANES-1:0][FRAMED_W-1:0] framed_s3;
    logic           [          FILLED_W-1:0]               filled_first_s3;
    logic           [            FILLED_W:0]               reach_s3;
    logic           [        BYTE_END_W-1:0]               first_end_s3;
    logic           [      COLUMN_IDX_W-1:0]               column_turn_s3;
    logic           [           COLUMNS-1:0]               column_old_s3;
    logic           [    START_COLUMN_W-1:0]               start_column_s3;
    logic                                                  valid_s3;
    logic           [       ALL_COLUMNS-1:0]               column_valid_s3;
    stream_bytes_t                                         bytes_s3;
    logic           [      STREAM_BYTES-1:0]               byte_valid_s3;
    history_bytes_t                                        history_s3;
    logic           [PAIR_HISTORY_BYTES-1:0]               history_valid_s3;

    // lane rotation by first_lane, a static select
    always_comb begin
      filled_first_s3 = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        filled_first_s3 |= {FILLED_W{first_select[g][lane]}} & filled[lane];
      end
      for (int s = 0; s < NUM_LANES; s++) begin
        slot_s3[s] = '0;
        for (int f = 0; f + s < NUM_LANES; f++) begin
          slot_s3[s] |= {TAIL_W{first_select[g][f]}} & tail_s3[f+s];
        end
      end
    end

    // window columns
    // bytes end at the offsets congruent to p + 7, and position i lies at offset phase + i
    always_comb begin
      first_end_s3 = deskew_destripe_align_s3[g].byte_phase[BYTE_END_W-1:0] + BYTE_END_W'(BYTE_W - 1)
          - deskew_destripe_align_s3[g].phase[BYTE_END_W-1:0];
      column_turn_s3 = COLUMN_IDX_W'((deskew_destripe_align_s3[g].phase + OFFSET_W'(first_end_s3)) >>
                                     BYTE_END_W);
      for (int w = 0; w < COLUMNS; w++) begin
        column_old_s3[w] = WINDOW_START_W'(BYTE_W * w) + WINDOW_START_W'(first_end_s3) <
            deskew_destripe_align_s3[g].start;
      end
      start_column_s3 = '0;
      for (int w = 0; w < COLUMNS; w++) begin
        start_column_s3 += START_COLUMN_W'(column_old_s3[w]);
      end
      valid_s3 = !column_old_s3[COLUMNS-1];
    end

    // byte framing, a shift of each slot by first_end
    always_comb begin
      for (int s = 0; s < NUM_LANES; s++) begin
        framed_s3[s] = '0;
        for (int e = 0; e < BYTE_W; e++) begin
          if (first_end_s3 == BYTE_END_W'(e)) begin
            framed_s3[s] |= slot_s3[s][e+:FRAMED_W];
          end
        end
      end
    end

    // column validity from the bits filled since the stream's first bit
    // the byte of column w begins 39 - 8 w - first_end bits before the frontier, and the stream
    // holds filled + 32 - start of them. The compare takes the filled count of the previous cycle
    // and the group's start, to keep the count's add and the lane rotation off the path from start.
    always_comb begin
      reach_s3 = (FILLED_W + 1)'(deskew_destripe_align_s3[g].stream_first ? '0 : filled_first_s3) +
          (FILLED_W + 1)'(first_end_s3);
      for (int k = 0; k < ALL_COLUMNS; k++) begin
        column_valid_s3[k] = (FILLED_W + 2)'(reach_s3) + (FILLED_W + 2)'(BYTE_W * k) >=
            (FILLED_W + 2)'(deskew_destripe_align_s3[g].start) +
            (FILLED_W + 2)'(BYTE_W * HISTORY_COLUMNS + BYTE_W - 1);
      end
    end

    // byte gather by lane_count, a static select
    // both selects follow the lane range, which only moves while the group is disabled
    always_comb begin
      for (int j = 0; j < STREAM_BYTES; j++) begin
        bytes_s3[j]      = '0;
        byte_valid_s3[j] = 1'b0;
        for (int n = 1; n <= NUM_LANES; n++) begin
          if (LANE_BYTES * n > j) begin
            bytes_s3[j] |= {BYTE_W{count_select[g][n-1]}} &
                framed_s3[j%n][BYTE_W*(HISTORY_COLUMNS+j/n)+:BYTE_W];
            byte_valid_s3[j] |= count_select[g][n-1] && column_valid_s3[HISTORY_COLUMNS+j/n];
          end
        end
      end
      for (int k = 0; k < PAIR_HISTORY_BYTES; k++) begin
        history_s3[k]       = '0;
        history_valid_s3[k] = 1'b0;
        for (int n = 1; n <= NUM_LANES; n++) begin
          int t;
          int column;
          t      = k - int'(PAIR_HISTORY_BYTES);
          column = column_of(t, n);
          history_s3[k] |= {BYTE_W{count_select[g][n-1]}} &
              framed_s3[t-column*n][BYTE_W*(int'(HISTORY_COLUMNS)+column)+:BYTE_W];
          history_valid_s3[k] |=
              count_select[g][n-1] && column_valid_s3[int'(HISTORY_COLUMNS)+column];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s4[g]        <= 1'b0;
        start_column_s4[g] <= START_COLUMN_W'(COLUMNS);
        byte_valid_s4[g]   <= '0;
      end else begin
        valid_s4[g]        <= valid_s3;
        start_column_s4[g] <= start_column_s3;
        byte_valid_s4[g]   <= {byte_valid_s3, history_valid_s3};
      end
    end

    // the stream loads in every cycle and valid qualifies it, because an enable formed from the
    // start would reach every data flop as late as the data
    always_ff @(posedge clk) begin
      first_end_s4[g]   <= first_end_s3;
      column_turn_s4[g] <= column_turn_s3;
      data_s4[g]        <= {bytes_s3, history_s3};
    end

    assign destripe_top_column_turn_s3[g]           = column_turn_s3;
    assign destripe_match_stream_s4[g].valid        = valid_s4[g];
    assign destripe_match_stream_s4[g].group        = GROUP_IDX_W'(g);
    assign destripe_match_stream_s4[g].lane_count   = lane_count[g];
    assign destripe_match_stream_s4[g].first_end    = first_end_s4[g];
    assign destripe_match_stream_s4[g].column_turn  = column_turn_s4[g];
    assign destripe_match_stream_s4[g].start_column = start_column_s4[g];
    assign destripe_match_stream_s4[g].byte_valid   = byte_valid_s4[g];
    assign destripe_match_stream_s4[g].data         = data_s4[g];
  end

endmodule
