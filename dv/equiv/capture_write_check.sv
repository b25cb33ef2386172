// the capture buffer never writes the RAM while the capture drains, so the drain owns the RAM
// port and its address in that state
module pho_capture_write_check
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES,
    parameter int unsigned ADDR_W    = 40,
    parameter int unsigned ENTRY_W   = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  pho_capture_cfg_t                         regs_capture_cfg,
    input  pho_ctrl_t                                regs_capture_ctrl_s0,
    input  pho_aligned_word_t  [      NUM_LANES-1:0] deskew_capture_word_s3,
    input  pho_group_align_t   [     NUM_GROUPS-1:0] deskew_capture_align_s3,
    input  logic                                     seq_capture_trigger_s16,
    input  logic                                     dma_buffer_done,
    output logic                                     buffer_ram_write_s4,
    output pho_capture_state_e                       buffer_regs_state
);

  pho_capture_buffer #(
      .NUM_LANES(NUM_LANES),
      .ADDR_W   (ADDR_W),
      .ENTRY_W  (ENTRY_W)
  ) u_buffer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_capture_cfg        (regs_capture_cfg),
      .regs_capture_ctrl_s0    (regs_capture_ctrl_s0),
      .deskew_capture_word_s3  (deskew_capture_word_s3),
      .deskew_capture_align_s3 (deskew_capture_align_s3),
      .seq_capture_trigger_s16 (seq_capture_trigger_s16),
      .dma_buffer_done         (dma_buffer_done),
      .buffer_ram_write_s4     (buffer_ram_write_s4),
      .buffer_ram_index_s4     (),
      .buffer_ram_entry_s4     (),
      .buffer_dma_start        (),
      .buffer_dma_oldest       (),
      .buffer_dma_count        (),
      .buffer_dma_trigger_index(),
      .buffer_dma_base         (),
      .buffer_regs_state       (buffer_regs_state),
      .buffer_regs_count       ()
  );

  always_comb begin
    if (rst_n) begin
      assert (!(buffer_ram_write_s4 && (buffer_regs_state == CAPTURE_DRAINING)));
    end
  end

endmodule
