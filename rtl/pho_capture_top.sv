module pho_capture_top
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES      = MAX_LANES,
    parameter int unsigned AXI_ADDR_WIDTH = 40,
    parameter int unsigned AXI_ID_WIDTH   = 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  pho_capture_cfg_t                         regs_capture_cfg,
    input  pho_ctrl_t                                regs_capture_ctrl_s0,
    input  pho_aligned_word_t   [     NUM_LANES-1:0] deskew_capture_word_s3,
    input  pho_group_align_t    [    NUM_GROUPS-1:0] deskew_capture_align_s3,
    input  logic                                     seq_capture_trigger_s16,
    input  pho_level_report_t                        seq_capture_report_s16,
    output pho_capture_status_t                      capture_regs_status,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    output logic                [  AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic                [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic                [     AXI_LEN_W-1:0] m_axi_awlen,
    output logic                [    AXI_SIZE_W-1:0] m_axi_awsize,
    output logic                [   AXI_BURST_W-1:0] m_axi_awburst,
    output logic                                     m_axi_awlock,
    output logic                [   AXI_CACHE_W-1:0] m_axi_awcache,
    output logic                [    AXI_PROT_W-1:0] m_axi_awprot,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    output logic                [    AXI_DATA_W-1:0] m_axi_wdata,
    output logic                [    AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                     m_axi_wlast,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    input  logic                [  AXI_ID_WIDTH-1:0] m_axi_bid,
    input  logic                [    AXI_RESP_W-1:0] m_axi_bresp
);

  localparam int unsigned ENTRY_W = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1);

  logic                                     buffer_ram_write_s4;
  logic               [  CAPTURE_IDX_W-1:0] buffer_ram_index_s4;
  logic               [        ENTRY_W-1:0] buffer_ram_entry_s4;
  logic                                     buffer_dma_start;
  logic               [CAPTURE_COUNT_W-1:0] buffer_dma_count;
  logic               [CAPTURE_COUNT_W-1:0] buffer_dma_room;
  logic               [  CAPTURE_IDX_W-1:0] buffer_dma_offset_mask;
  logic               [SEGMENT_COUNT_W-1:0] buffer_dma_segments;
  logic               [  SEGMENT_IDX_W-1:0] dma_buffer_row_index;
  logic               [  CAPTURE_IDX_W-1:0] buffer_dma_row_oldest;
  logic               [CAPTURE_COUNT_W-1:0] buffer_dma_row_held;
  logic               [ AXI_ADDR_WIDTH-1:0] buffer_dma_base;
  pho_capture_state_e                       buffer_regs_state;
  logic               [CAPTURE_COUNT_W-1:0] buffer_regs_count;
  logic                                     buffer_regs_skipped;
  logic                                     buffer_regs_segment_done;
  logic               [SEGMENT_COUNT_W-1:0] buffer_regs_segments_ended;
  logic               [      COUNTER_W-1:0] buffer_regs_not_captured;
  pho_segment_row_t                         buffer_regs_row;
  logic                                     dma_ram_read;
  logic               [  CAPTURE_IDX_W-1:0] dma_ram_index;
  logic               [        ENTRY_W-1:0] ram_dma_entry;
  logic                                     dma_buffer_done;
  logic                                     dma_regs_error;
  logic               [      COUNTER_W-1:0] dma_regs_error_count;
  logic                                     ram_enable;
  logic               [  CAPTURE_IDX_W-1:0] ram_index;

  pho_capture_buffer #(
      .NUM_LANES(NUM_LANES),
      .ADDR_W   (AXI_ADDR_WIDTH),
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
      .buffer_ram_entry_s4       (buffer_ram_entry_s4),
      .buffer_dma_start          (buffer_dma_start),
      .buffer_dma_count          (buffer_dma_count),
      .buffer_dma_room           (buffer_dma_room),
      .buffer_dma_offset_mask    (buffer_dma_offset_mask),
      .buffer_dma_segments       (buffer_dma_segments),
      .dma_buffer_row_index      (dma_buffer_row_index),
      .buffer_dma_row_oldest     (buffer_dma_row_oldest),
      .buffer_dma_row_held       (buffer_dma_row_held),
      .buffer_dma_base           (buffer_dma_base),
      .buffer_regs_state         (buffer_regs_state),
      .buffer_regs_count         (buffer_regs_count),
      .buffer_regs_skipped       (buffer_regs_skipped),
      .buffer_regs_segment_done  (buffer_regs_segment_done),
      .buffer_regs_segments_ended(buffer_regs_segments_ended),
      .buffer_regs_not_captured  (buffer_regs_not_captured),
      .buffer_regs_row           (buffer_regs_row)
  );

  // one port, written while capturing and read while draining
  assign ram_enable = buffer_ram_write_s4 || dma_ram_read;
  assign ram_index  = (buffer_regs_state == CAPTURE_DRAINING) ? dma_ram_index : buffer_ram_index_s4;

  pho_ram_1p #(
      .DEPTH(CAPTURE_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (buffer_ram_write_s4),
      .addr (ram_index),
      .wdata(buffer_ram_entry_s4),
      .rdata(ram_dma_entry)
  );

  pho_axi_dma #(
      .NUM_LANES     (NUM_LANES),
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
      .AXI_ID_WIDTH  (AXI_ID_WIDTH),
      .ENTRY_W       (ENTRY_W)
  ) u_dma (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .buffer_dma_start      (buffer_dma_start),
      .buffer_dma_count      (buffer_dma_count),
      .buffer_dma_room       (buffer_dma_room),
      .buffer_dma_offset_mask(buffer_dma_offset_mask),
      .buffer_dma_segments   (buffer_dma_segments),
      .dma_buffer_row_index  (dma_buffer_row_index),
      .buffer_dma_row_oldest (buffer_dma_row_oldest),
      .buffer_dma_row_held   (buffer_dma_row_held),
      .buffer_dma_base       (buffer_dma_base),
      .dma_ram_read          (dma_ram_read),
      .dma_ram_index         (dma_ram_index),
      .ram_dma_entry         (ram_dma_entry),
      .dma_buffer_done       (dma_buffer_done),
      .dma_regs_error        (dma_regs_error),
      .dma_regs_error_count  (dma_regs_error_count),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp)
  );

  // status
  always_comb begin
    capture_regs_status                = '0;
    capture_regs_status.state          = buffer_regs_state;
    capture_regs_status.skipped        = buffer_regs_skipped;
    capture_regs_status.count          = buffer_regs_count;
    capture_regs_status.error_count    = dma_regs_error_count;
    capture_regs_status.drain_done     = dma_buffer_done;
    capture_regs_status.drain_error    = dma_regs_error;
    capture_regs_status.segment_done   = buffer_regs_segment_done;
    capture_regs_status.segments_ended = buffer_regs_segments_ended;
    capture_regs_status.not_captured   = buffer_regs_not_captured;
    capture_regs_status.row            = buffer_regs_row;
  end

endmodule
