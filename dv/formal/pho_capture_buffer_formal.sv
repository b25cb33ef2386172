module pho_capture_buffer_formal
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 1,
    parameter int unsigned ADDR_W    = 40,
    parameter int unsigned ENTRY_W   = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input pho_capture_cfg_t                        regs_capture_cfg,
    input pho_ctrl_t                               regs_capture_ctrl_s0,
    input pho_aligned_word_t [     NUM_LANES-1:0]  deskew_capture_word_s3,
    input pho_group_align_t  [    NUM_GROUPS-1:0]  deskew_capture_align_s3,
    input logic                                    seq_capture_trigger_s16,
    input pho_level_report_t                       seq_capture_report_s16,
    input logic                                    dma_buffer_done,
    input logic              [ SEGMENT_IDX_W-1:0]  dma_buffer_row_index
);

  logic                                            buffer_ram_write_s4;
  logic               [     CAPTURE_IDX_W-1:0]     buffer_ram_index_s4;
  pho_capture_state_e                              buffer_regs_state;
  logic               [   SEGMENT_COUNT_W-1:0]     buffer_regs_segments_ended;

  pho_capture_buffer #(
      .NUM_LANES(NUM_LANES),
      .ADDR_W   (ADDR_W),
      .ENTRY_W  (ENTRY_W)
  ) u_buffer (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_capture_cfg          (regs_capture_cfg),
      .regs_capture_ctrl_s0      (regs_capture_ctrl_s0),
      .deskew_capture_word_s3    (deskew_capture_word_s3),
      .deskew_capture_align_s3   (deskew_capture_align_s3),
      .seq_capture_trigger_s16   (seq_capture_trigger_s16),
      .seq_capture_report_s16    (seq_capture_report_s16),
      .dma_buffer_done           (dma_buffer_done),
      .buffer_ram_write_s4       (buffer_ram_write_s4),
      .buffer_ram_index_s4       (buffer_ram_index_s4),
      .buffer_ram_entry_s4       (),
      .buffer_dma_start          (),
      .buffer_dma_count          (),
      .buffer_dma_room           (),
      .buffer_dma_offset_mask    (),
      .buffer_dma_segments       (),
      .dma_buffer_row_index      (dma_buffer_row_index),
      .buffer_dma_row_oldest     (),
      .buffer_dma_row_held       (),
      .buffer_dma_base           (),
      .buffer_regs_state         (buffer_regs_state),
      .buffer_regs_count         (),
      .buffer_regs_skipped       (),
      .buffer_regs_segment_done  (),
      .buffer_regs_segments_ended(buffer_regs_segments_ended),
      .buffer_regs_not_captured  (),
      .buffer_regs_row           ()
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // the register file gives commands at least four cycles apart and only legal settings
  logic       command_s0;
  logic [1:0] command_gap_q;

  assign command_s0 = regs_capture_ctrl_s0.arm || regs_capture_ctrl_s0.rearm ||
      regs_capture_ctrl_s0.disarm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_gap_q <= '1;
    end else if (command_s0) begin
      command_gap_q <= '0;
    end else if (command_gap_q != '1) begin
      command_gap_q <= command_gap_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!command_s0 || command_gap_q == '1);
      assume (!(regs_capture_ctrl_s0.disarm &&
                (regs_capture_ctrl_s0.arm || regs_capture_ctrl_s0.rearm)));
      assume (regs_capture_cfg.segment_shift <= SEGMENT_SHIFT_W'($clog2(MAX_SEGMENTS)));
      assume (CAPTURE_COUNT_W'(regs_capture_cfg.pretrigger_depth) + CAPTURE_COUNT_W'(PRETRIGGER_MARGIN)
              <= (CAPTURE_COUNT_W'(CAPTURE_ENTRIES) >> regs_capture_cfg.segment_shift));
    end
  end

  // the step before each cycle, for the row count
  logic                       ending_q;
  logic [SEGMENT_COUNT_W-1:0] ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ending_q <= 1'b0;
      ended_q  <= '0;
    end else begin
      ending_q <= u_buffer.ending_s4;
      ended_q  <= buffer_regs_segments_ended;
    end
  end

  // the RAM port belongs to the drain while the capture drains; a write stays inside the segment
  // being written, which is the one after the ended segments, so no ended segment is overwritten;
  // each segment end stores the row of that segment and counts it once
  logic written_s4;

  assign written_s4 = buffer_ram_write_s4 && !u_buffer.start_s4;

  always_comb begin
    if (rst_n) begin
      a_no_write_draining : assert (!(buffer_ram_write_s4 && (buffer_regs_state == CAPTURE_DRAINING)));
      a_write_own_segment :
      assert (!written_s4 ||
              ((buffer_ram_index_s4 & ~u_buffer.offset_mask_q) == u_buffer.segment_base_q));
      a_segment_base :
      assert ((buffer_regs_state != CAPTURE_RUNNING) ||
              (u_buffer.segment_base_q == CAPTURE_IDX_W'(u_buffer.segment_q * u_buffer.entries_q)));
      a_no_ended_overwritten :
      assert (!written_s4 || (SEGMENT_COUNT_W'(u_buffer.segment_q) == buffer_regs_segments_ended));
      a_row_stored_once :
      assert (!u_buffer.ending_s4 ||
              ((SEGMENT_COUNT_W'(u_buffer.segment_q) == buffer_regs_segments_ended) &&
               (u_buffer.segment_q <= u_buffer.last_segment_q)));
      a_row_counted_once : assert (!ending_q || (buffer_regs_segments_ended == ended_q + 1'b1));
    end
  end

endmodule
