module pho_regs_apb_banks
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 16,
    parameter bit          DICT_EN    = 1'b1,
    parameter bit          CAPTURE_EN = 1'b1
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 psel,
    input  logic                                                 penable,
    input  logic                                                 pwrite,
    input  logic            [    APB_ADDR_W-1:0]                 paddr,
    input  logic            [    APB_DATA_W-1:0]                 pwdata,
    input  logic            [    APB_STRB_W-1:0]                 pstrb,
    output logic            [    APB_DATA_W-1:0]                 prdata,
    output logic                                                 pready,
    output logic                                                 pslverr,
    input  logic            [NUM_READ_BANKS-1:0][APB_DATA_W-1:0] bank_state_word,
    input  logic                                                 global_apb_commit_hold,
    input  logic                                                 dict_apb_busy,
    input  logic                                                 capture_apb_draining,
    input  logic                                                 xlink_apb_rx_enabled,
    output logic                                                 read_enable,
    output logic                                                 write_valid,
    output logic            [    APB_DATA_W-1:0]                 write_data,
    output pho_regs_bank_e                                       write_bank,
    output logic            [   BANK_WORD_W-1:0]                 write_offset,
    output logic            [  BANK_INDEX_W-1:0]                 write_index
);

  logic            [  BANK_INDEX_W-1:0]                 read_index;
  logic            [   BANK_WORD_W-1:0]                 read_offset;
  logic            [NUM_READ_BANKS-1:0][APB_DATA_W-1:0] read_word_p2;
  pho_regs_write_t                                      bank_write;

  function automatic logic indexed(pho_regs_bank_e bank);
    return bank inside {BANK_LANE, BANK_GROUP, BANK_MATCH, BANK_LEVEL, BANK_GROUP_MATCH, BANK_PRBS};
  endfunction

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
      .apb_bank_read_index_p1 (read_index),
      .apb_bank_read_offset_p1(read_offset),
      .apb_bank_read_enable_p1(read_enable),
      .bank_apb_read_word_p2  (read_word_p2),
      .apb_bank_write         (bank_write),
      .global_apb_commit_hold (global_apb_commit_hold),
      .dict_apb_busy          (dict_apb_busy),
      .capture_apb_draining   (capture_apb_draining),
      .xlink_apb_rx_enabled   (xlink_apb_rx_enabled)
  );

  // bank read words, registered at the read enable as in the banks
  // an indexed bank mixes its index and offset into the word, so that a word read at another
  // index differs wherever it reaches prdata, and the other banks have no index input
  always_ff @(posedge clk) begin
    if (read_enable) begin
      for (int bank = 0; bank < NUM_READ_BANKS; bank++) begin
        if (bank == 0 || bank > 32'(BANK_PRBS)) begin
          read_word_p2[bank] <= '0;
        end else if (indexed(pho_regs_bank_e'(bank))) begin
          read_word_p2[bank] <= bank_state_word[bank] ^ APB_DATA_W'({read_index, read_offset});
        end else begin
          read_word_p2[bank] <= bank_state_word[bank] ^ APB_DATA_W'(read_offset);
        end
      end
    end
  end

  // write as the banks decode it
  assign write_valid  = bank_write.valid;
  assign write_data   = bank_write.valid ? bank_write.data : '0;
  assign write_bank   = bank_write.valid ? bank_write.select.bank : BANK_NONE;
  assign write_offset = bank_write.valid ? bank_write.select.offset : '0;
  assign write_index  = (bank_write.valid && indexed(bank_write.select.bank)) ?
      bank_write.select.index : '0;

endmodule
