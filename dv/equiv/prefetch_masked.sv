// the prefetch with its RAM index shown only while it reads and its beat only while it is valid,
// since the RAM ignores the index otherwise; pho_axi_dma takes a beat only while it is valid, and
// so does the take here
module pho_prefetch_masked
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES,
    parameter int unsigned ENTRY_W   = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       buffer_prefetch_start,
    input  logic [CAPTURE_COUNT_W-1:0] buffer_prefetch_room,
    input  logic [  CAPTURE_IDX_W-1:0] buffer_prefetch_offset_mask,
    input  logic [SEGMENT_COUNT_W-1:0] buffer_prefetch_segments,
    output logic [  SEGMENT_IDX_W-1:0] prefetch_buffer_row_index,
    input  logic [  CAPTURE_IDX_W-1:0] buffer_prefetch_row_oldest,
    input  logic [CAPTURE_COUNT_W-1:0] buffer_prefetch_row_held,
    output logic                       prefetch_ram_read,
    output logic [  CAPTURE_IDX_W-1:0] prefetch_ram_index_read,
    input  logic [        ENTRY_W-1:0] ram_prefetch_entry,
    output logic                       prefetch_dma_valid,
    output logic [     AXI_DATA_W-1:0] prefetch_dma_beat_valid,
    input  logic                       dma_prefetch_take
);

  logic [CAPTURE_IDX_W-1:0] index;
  logic [   AXI_DATA_W-1:0] beat;

  pho_axi_dma_prefetch #(
      .NUM_LANES(NUM_LANES),
      .ENTRY_W  (ENTRY_W)
  ) u_prefetch (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .buffer_prefetch_start       (buffer_prefetch_start),
      .buffer_prefetch_room        (buffer_prefetch_room),
      .buffer_prefetch_offset_mask (buffer_prefetch_offset_mask),
      .buffer_prefetch_segments    (buffer_prefetch_segments),
      .prefetch_buffer_row_index   (prefetch_buffer_row_index),
      .buffer_prefetch_row_oldest  (buffer_prefetch_row_oldest),
      .buffer_prefetch_row_held    (buffer_prefetch_row_held),
      .prefetch_ram_read           (prefetch_ram_read),
      .prefetch_ram_index          (index),
      .ram_prefetch_entry          (ram_prefetch_entry),
      .prefetch_dma_valid          (prefetch_dma_valid),
      .prefetch_dma_beat           (beat),
      .dma_prefetch_take           (dma_prefetch_take && prefetch_dma_valid)
  );

  assign prefetch_ram_index_read = prefetch_ram_read ? index : '0;
  assign prefetch_dma_beat_valid = prefetch_dma_valid ? beat : '0;

endmodule
