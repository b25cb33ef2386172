module pho_axi_dma_prefetch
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
    output logic [  CAPTURE_IDX_W-1:0] prefetch_ram_index,
    input  logic [        ENTRY_W-1:0] ram_prefetch_entry,
    output logic                       prefetch_dma_valid,
    output logic [     AXI_DATA_W-1:0] prefetch_dma_beat,
    input  logic                       dma_prefetch_take
);

  localparam int unsigned LANES_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned LANE_BEATS = (NUM_LANES + LANES_PER_BEAT - 1) / LANES_PER_BEAT;
  localparam int unsigned RECORD_BEATS = LANE_BEATS + 1;
  localparam int unsigned BEAT_IDX_W = $clog2(RECORD_BEATS);
  localparam int unsigned LANE_DATA_W = NUM_LANES * WORD_W;
  // two entries cover the read latency at two beats a record, the shortest record
  localparam int unsigned DEPTH = 2;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic               marker;
    logic [ENTRY_W-1:0] entry;
  } slot_t;

  // reads, segment by segment
  logic                   [  CAPTURE_COUNT_W-1:0]                 read_left_q;
  logic                   [    CAPTURE_IDX_W-1:0]                 read_index_q;
  logic                   [    CAPTURE_IDX_W-1:0]                 read_index_step;
  logic                   [  SEGMENT_COUNT_W-1:0]                 segments_left_q;
  logic                   [    SEGMENT_IDX_W-1:0]                 row_index_q;
  logic                                                           read_pending_q;
  logic                                                           marker_pending_q;
  logic                                                           read_now;
  logic                                                           segment_move;

  // entry queue
  slot_t                                                          slot_q           [DEPTH];
  logic                   [           SLOT_W-1:0]                 push_slot_q;
  logic                   [           SLOT_W-1:0]                 pop_slot_q;
  logic                   [          LEVEL_W-1:0]                 level_q;
  logic                                                           pop_now;
  logic                   [       BEAT_IDX_W-1:0]                 beat_q;
  slot_t                                                          head;

  // beats of the head record, the index range padded with zero beats
  logic                   [(1 << BEAT_IDX_W)-1:0][AXI_DATA_W-1:0] beats;
  logic                   [      LANE_DATA_W-1:0]                 head_lanes;
  logic                   [        NUM_LANES-1:0]                 head_lane_valid;
  pho_capture_meta_t                                              head_meta;
  pho_capture_meta_beat_t                                         meta_beat;

  // read requests, one entry ahead of a free slot
  assign read_now = (read_left_q != '0) &&
      ((LEVEL_W + 1)'(level_q) + (LEVEL_W + 1)'(read_pending_q) < (LEVEL_W + 1)'(DEPTH));

  // the index wraps inside its segment, and after a segment's last read the row of the next
  // segment is loaded in place of the decrement, so the next read follows without a gap
  assign read_index_step = (read_index_q & ~buffer_prefetch_offset_mask) |
      ((read_index_q + 1'b1) & buffer_prefetch_offset_mask);
  assign segment_move = read_now && (read_left_q == CAPTURE_COUNT_W'(1)) && (segments_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q     <= '0;
      read_index_q    <= '0;
      segments_left_q <= '0;
      row_index_q     <= '0;
    end else if (buffer_prefetch_start) begin
      read_left_q     <= buffer_prefetch_row_held;
      read_index_q    <= buffer_prefetch_row_oldest;
      segments_left_q <= buffer_prefetch_segments - 1'b1;
      row_index_q     <= SEGMENT_IDX_W'(1);
    end else if (segment_move) begin
      read_left_q     <= buffer_prefetch_row_held;
      read_index_q    <= buffer_prefetch_row_oldest;
      segments_left_q <= segments_left_q - 1'b1;
      row_index_q     <= row_index_q + 1'b1;
    end else if (read_now) begin
      read_left_q  <= read_left_q - 1'b1;
      read_index_q <= read_index_step;
    end else if (read_left_q == '0) begin
      row_index_q <= '0;
    end
  end

  assign prefetch_buffer_row_index = row_index_q;

  // a segment's trigger entry is followed by room - 1 entries, whatever its depth held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q   <= 1'b0;
      marker_pending_q <= 1'b0;
    end else begin
      read_pending_q   <= read_now;
      marker_pending_q <= read_now && (read_left_q == buffer_prefetch_room);
    end
  end

  assign prefetch_ram_read  = read_now;
  assign prefetch_ram_index = read_index_q;

  // entry queue, written from the RAM output in the cycle after each read
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      slot_q[push_slot_q].marker <= marker_pending_q;
      slot_q[push_slot_q].entry  <= ram_prefetch_entry;
    end
  end

  assign head    = slot_q[pop_slot_q];
  assign pop_now = dma_prefetch_take && (beat_q == BEAT_IDX_W'(RECORD_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_slot_q <= '0;
      pop_slot_q  <= '0;
      level_q     <= '0;
      beat_q      <= '0;
    end else begin
      if (read_pending_q) begin
        push_slot_q <= (push_slot_q == SLOT_W'(DEPTH - 1)) ? '0 : push_slot_q + 1'b1;
      end
      if (pop_now) begin
        pop_slot_q <= (pop_slot_q == SLOT_W'(DEPTH - 1)) ? '0 : pop_slot_q + 1'b1;
      end
      if (read_pending_q != pop_now) begin
        level_q <= read_pending_q ? level_q + 1'b1 : level_q - 1'b1;
      end
      if (dma_prefetch_take) begin
        beat_q <= pop_now ? '0 : beat_q + 1'b1;
      end
    end
  end

  // record beats: lane words four to a beat, then the metadata beat
  assign {head_meta, head_lane_valid, head_lanes} = head.entry;

  always_comb begin
    beats = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      beats[lane/LANES_PER_BEAT][(lane%LANES_PER_BEAT)*WORD_W+:WORD_W] =
          head_lanes[lane*WORD_W+:WORD_W];
    end
    meta_beat            = '0;
    meta_beat.lane_valid = MAX_LANES'(head_lane_valid);
    meta_beat.valid      = head_meta.valid;
    meta_beat.first      = head_meta.first;
    meta_beat.lost       = head_meta.lost;
    meta_beat.marker     = head.marker;
    meta_beat.cycle      = head_meta.cycle;
    beats[LANE_BEATS]    = meta_beat;
  end

  assign prefetch_dma_valid = (level_q != '0);
  assign prefetch_dma_beat  = beats[beat_q];

endmodule
