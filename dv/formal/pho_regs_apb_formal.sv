module pho_regs_apb_formal
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 16,
    parameter bit          DICT_EN    = 1'b1,
    parameter bit          CAPTURE_EN = 1'b1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic [        APB_ADDR_W-1:0]            paddr,
    input logic [        APB_DATA_W-1:0]            pwdata,
    input logic [        APB_STRB_W-1:0]            pstrb,
    input logic [NUM_READ_BANKS-1:0][APB_DATA_W-1:0] bank_apb_read_word_p2,
    input logic                                     global_apb_commit_hold,
    input logic                                     dict_apb_busy,
    input logic                                     capture_apb_draining,
    input logic                                     xlink_apb_rx_enabled
);

  logic            [  APB_DATA_W-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic            [BANK_INDEX_W-1:0] apb_bank_read_index_p1;
  logic            [ BANK_WORD_W-1:0] apb_bank_read_offset_p1;
  logic                               apb_bank_read_enable_p1;
  pho_regs_write_t                    apb_bank_write;

  pho_regs_apb #(
      .NUM_LANES (NUM_LANES),
      .DICT_EN   (DICT_EN),
      .CAPTURE_EN(CAPTURE_EN)
  ) u_apb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .apb_bank_read_index_p1 (apb_bank_read_index_p1),
      .apb_bank_read_offset_p1(apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1(apb_bank_read_enable_p1),
      .bank_apb_read_word_p2  (bank_apb_read_word_p2),
      .apb_bank_write         (apb_bank_write),
      .global_apb_commit_hold (global_apb_commit_hold),
      .dict_apb_busy          (dict_apb_busy),
      .capture_apb_draining   (capture_apb_draining),
      .xlink_apb_rx_enabled   (xlink_apb_rx_enabled)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // APB4 master: setup, then access held with a stable request until pready
  logic access;
  logic completion;

  assign access     = psel && penable;
  assign completion = access && pready;

  always_comb begin
    if (penable) assume (psel);
  end

  assume property (@(posedge clk) !started_q || !$past(
      psel && !penable
  ) || (psel && penable));

  assume property (@(posedge clk) !started_q || !$past(
      access && !pready
  ) || access);

  assume property (@(posedge clk) !started_q || !$past(
      completion
  ) || !penable);

  assume property (@(posedge clk) !started_q || !$past(
      psel && !completion
  ) || {pwrite, paddr, pwdata, pstrb} == $past(
      {pwrite, paddr, pwdata, pstrb}
  ));

  // access cycles of the transfer in progress, and whether the commit hold was up in any
  // a transfer that waited through reset has other timing, so only those set up after it count
  logic [2:0] access_cycles_q;
  logic       held_q;
  logic       set_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_cycles_q <= '0;
      held_q          <= 1'b0;
      set_up_q        <= 1'b0;
    end else if (!access || completion) begin
      access_cycles_q <= '0;
      held_q          <= 1'b0;
      set_up_q        <= psel && !penable;
    end else begin
      if (access_cycles_q != '1) access_cycles_q <= access_cycles_q + 1'b1;
      held_q <= held_q || global_apb_commit_hold;
    end
  end

  // address outside every block of the register map
  logic unmapped_address;
  assign unmapped_address = (paddr[15:12] > 4'h8)
                          || (paddr[15:12] == 4'h8 && paddr[11:6] != '0)
                          || (paddr[15:12] == 4'h8 && paddr[5:3] == 3'b011)
                          || (paddr[15:12] == 4'h7 && paddr[11:10] != '0)
                          || (paddr[15:12] == 4'h0 && paddr[11:8] > 4'h2);

  always_comb begin
    if (rst_n) begin
      a_pready_in_access : assert (!pready || access);
      a_pslverr_with_pready : assert (!pslverr || pready);
      a_read_two_waits : assert (!(access && set_up_q && !pwrite) || pready == (access_cycles_q == 3'd2));
      a_unheld_two_waits :
      assert (!(access && set_up_q && !held_q && !global_apb_commit_hold) || pready == (access_cycles_q == 3'd2));
      a_held_no_early_ready : assert (!(access && set_up_q && access_cycles_q < 3'd2) || !pready);
      a_misaligned_error : assert (!(completion && paddr[1:0] != '0) || pslverr);
      a_strobe_error : assert (!(completion && pwrite && pstrb != '1) || pslverr);
      a_unmapped_error : assert (!(completion && unmapped_address) || pslverr);
      a_error_read_zero : assert (!(completion && !pwrite && pslverr) || prdata == '0);
      a_write_only_when_ok :
      assert (!apb_bank_write.valid || (completion && pwrite && !pslverr));
      a_ok_write_taken :
      assert (!(completion && pwrite && !pslverr) || apb_bank_write.valid);
    end
    if (!rst_n) begin
      a_quiet_in_reset : assert (!pready && !pslverr);
    end
  end

endmodule
