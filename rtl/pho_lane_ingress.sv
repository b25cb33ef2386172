module pho_lane_ingress
  import pho_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  pho_lane_cfg_t              regs_ingress_cfg,
    input  logic          [WORD_W-1:0] phy_ingress_data,
    input  logic                       phy_ingress_valid,
    output pho_word_t                  ingress_deskew_word_s0,
    output logic                       ingress_deskew_down_s0
);

  localparam int unsigned GAP_W = DOWN_LIMIT_W + 1;

  logic [WORD_W-1:0] data_ordered;
  logic [WORD_W-1:0] data_normal;
  logic [WORD_W-1:0] data_q;
  logic              valid_q;
  logic [ GAP_W-1:0] gap_count_q;
  logic [ GAP_W-1:0] gap_count_next;
  logic              down_q;
  logic              down_next;

  // bit order, then polarity
  always_comb begin
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      data_ordered[bit_index] = regs_ingress_cfg.msb_first ? phy_ingress_data[WORD_W-1-bit_index]
                                                           : phy_ingress_data[bit_index];
    end
    data_normal = data_ordered ^ {WORD_W{regs_ingress_cfg.invert}};
  end

  // lane down after more than down_limit empty samples
  always_comb begin
    if (phy_ingress_valid) begin
      gap_count_next = '0;
    end else if (gap_count_q == '1) begin
      gap_count_next = gap_count_q;
    end else begin
      gap_count_next = gap_count_q + 1'b1;
    end
    down_next = !phy_ingress_valid && (regs_ingress_cfg.down_limit != '0) &&
        (gap_count_next > {1'b0, regs_ingress_cfg.down_limit});
  end

  // stage 0 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      gap_count_q <= '0;
      down_q      <= 1'b0;
    end else begin
      valid_q     <= phy_ingress_valid;
      gap_count_q <= gap_count_next;
      down_q      <= down_next;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_ingress_valid) begin
      data_q <= data_normal;
    end
  end

  assign ingress_deskew_word_s0.valid = valid_q;
  assign ingress_deskew_word_s0.data  = data_q;
  assign ingress_deskew_down_s0       = down_q;

endmodule
