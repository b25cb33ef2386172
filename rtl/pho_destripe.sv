module pho_destripe
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // only the lane range of each group is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_group_cfg_t         [NUM_GROUPS-1:0] regs_destripe_lane_cfg,
    input  pho_aligned_word_t      [ NUM_LANES-1:0] deskew_destripe_word_s3,
    input  pho_group_align_t       [NUM_GROUPS-1:0] deskew_destripe_align_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    output pho_group_pair_stream_t [NUM_GROUPS-1:0] destripe_match_stream_s4
);

  localparam int unsigned BIT_IDX_W = $clog2(BYTE_W);
  localparam int unsigned CARRY_W = BYTE_W - 1;
  localparam int unsigned EXTENDED_W = WORD_W + CARRY_W;

  typedef logic [NUM_LANES-1:0][WORD_W-1:0] lane_words_t;
  typedef logic [NUM_LANES-1:0][EXTENDED_W-1:0] lane_extended_t;
  typedef logic [STREAM_BYTES-1:0][BYTE_W-1:0] stream_bytes_t;
  typedef logic [PAIR_HISTORY_BYTES-1:0][BYTE_W-1:0] history_bytes_t;

  // lane range, decoded to one-hot selects
  logic           [NUM_GROUPS-1:0][        NUM_LANES-1:0]             first_select;
  logic           [NUM_GROUPS-1:0][        NUM_LANES-1:0]             count_select;
  logic           [NUM_GROUPS-1:0][     LANE_COUNT_W-1:0]             lane_count;

  logic           [ NUM_LANES-1:0][          CARRY_W-1:0]             carry;
  lane_extended_t                                                     extended_s3;
  logic           [NUM_GROUPS-1:0]                                    word_valid_s4;
  logic           [NUM_GROUPS-1:0][         OFFSET_W-1:0]             byte_phase_s4;
  logic           [NUM_GROUPS-1:0][PAIR_WINDOW_BYTES-1:0]             byte_valid_s4;
  logic           [NUM_GROUPS-1:0][PAIR_WINDOW_BYTES-1:0][BYTE_W-1:0] data_s4;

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

  // end of the last byte of the previous word, per lane
  // a carry that no valid word has loaded reaches only lead bytes, which are marked invalid
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (deskew_destripe_word_s3[lane].valid) begin
        carry[lane] <= deskew_destripe_word_s3[lane].data[WORD_W-1-:CARRY_W];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      extended_s3[lane] = {deskew_destripe_word_s3[lane].data, carry[lane]};
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    lane_extended_t                          slot_s3;
    lane_words_t                             framed_s3;
    logic           [            BYTE_W-1:0] shift_s3;
    stream_bytes_t                           bytes_s3;
    logic           [      STREAM_BYTES-1:0] byte_valid_s3;
    logic                                    lead_invalid_s3;
    history_bytes_t                          history_s3;
    logic           [PAIR_HISTORY_BYTES-1:0] history_valid_s3;
    logic           [      STREAM_BYTES-1:0] in_word;
    logic           [      STREAM_BYTES-1:0] lead;

    // lane rotation by first_lane, a static select
    always_comb begin
      for (int s = 0; s < NUM_LANES; s++) begin
        slot_s3[s] = '0;
        for (int f = 0; f + s < NUM_LANES; f++) begin
          slot_s3[s] |= {EXTENDED_W{first_select[g][f]}} & extended_s3[f+s];
        end
      end
    end

    // byte framing
    // the first byte ends at offset (p + 7) mod 8, so each lane word moves down by that amount
    // behind its carried bits. The phase comes with the first word itself, so the framing is
    // placed after the rotation to keep the late phase bits off the rotation's path.
    always_comb begin
      logic [BIT_IDX_W-1:0] first_end;
      first_end = deskew_destripe_align_s3[g].byte_phase[BIT_IDX_W-1:0] + BIT_IDX_W'(BYTE_W - 1);
      for (int s = 0; s < BYTE_W; s++) begin
        shift_s3[s] = first_end == BIT_IDX_W'(s);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        framed_s3[lane] = '0;
        for (int s = 0; s < BYTE_W; s++) begin
          framed_s3[lane] |= {WORD_W{shift_s3[s]}} & slot_s3[lane][s+:WORD_W];
        end
      end
    end

    // byte gather by lane_count, a static select
    // both selects follow the lane range, which only moves while the group is disabled
    always_comb begin
      for (int j = 0; j < STREAM_BYTES; j++) begin
        bytes_s3[j] = '0;
        in_word[j]  = 1'b0;
        lead[j]     = 1'b0;
        for (int n = 1; n <= NUM_LANES; n++) begin
          if (LANE_BYTES * n > j) begin
            bytes_s3[j] |= {BYTE_W{count_select[g][n-1]}} & framed_s3[j%n][BYTE_W*(j/n)+:BYTE_W];
            in_word[j] |= count_select[g][n-1];
          end
          if (n > j) begin
            lead[j] |= count_select[g][n-1];
          end
        end
      end
    end

    // byte validity
    // on the first word the lead bytes began in a word that was not delivered, unless the
    // phase puts the byte boundary on the word boundary
    assign lead_invalid_s3 = deskew_destripe_align_s3[g].first_word &&
        (deskew_destripe_align_s3[g].byte_phase[BIT_IDX_W-1:0] != '0);
    assign byte_valid_s3 = in_word & ~({STREAM_BYTES{lead_invalid_s3}} & lead);

    // history, the last bytes of the previous window
    always_comb begin
      for (int k = 0; k < PAIR_HISTORY_BYTES; k++) begin
        history_s3[k]       = '0;
        history_valid_s3[k] = 1'b0;
        for (int n = 1; n <= NUM_LANES; n++) begin
          history_s3[k] |= {BYTE_W{count_select[g][n-1]}} & data_s4[g][LANE_BYTES*n+k];
          history_valid_s3[k] |= count_select[g][n-1] && byte_valid_s4[g][LANE_BYTES*n+k];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_valid_s4[g] <= 1'b0;
        byte_valid_s4[g] <= '0;
      end else begin
        word_valid_s4[g] <= deskew_destripe_align_s3[g].word_valid;
        if (deskew_destripe_align_s3[g].word_valid) begin
          byte_valid_s4[g] <= {
            byte_valid_s3,
            history_valid_s3 & {PAIR_HISTORY_BYTES{!deskew_destripe_align_s3[g].first_word}}
          };
        end
      end
    end

    always_ff @(posedge clk) begin
      if (deskew_destripe_align_s3[g].word_valid) begin
        byte_phase_s4[g] <= deskew_destripe_align_s3[g].byte_phase;
        data_s4[g]       <= {bytes_s3, history_s3};
      end
    end

    assign destripe_match_stream_s4[g].word_valid = word_valid_s4[g];
    assign destripe_match_stream_s4[g].group      = GROUP_IDX_W'(g);
    assign destripe_match_stream_s4[g].lane_count = lane_count[g];
    assign destripe_match_stream_s4[g].byte_phase = byte_phase_s4[g];
    assign destripe_match_stream_s4[g].byte_valid = byte_valid_s4[g];
    assign destripe_match_stream_s4[g].data       = data_s4[g];
  end

endmodule
