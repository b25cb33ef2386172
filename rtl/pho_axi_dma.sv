module pho_axi_dma
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES      = MAX_LANES,
    parameter int unsigned AXI_ADDR_WIDTH = 40,
    parameter int unsigned AXI_ID_WIDTH   = 4,
    parameter int unsigned ENTRY_W        = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1),
    parameter int unsigned WINDOW_BURSTS  = AXI_MAX_OUTSTANDING
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       buffer_dma_start,
    input  logic [CAPTURE_COUNT_W-1:0] buffer_dma_count,
    input  logic [CAPTURE_COUNT_W-1:0] buffer_dma_room,
    input  logic [  CAPTURE_IDX_W-1:0] buffer_dma_offset_mask,
    input  logic [SEGMENT_COUNT_W-1:0] buffer_dma_segments,
    output logic [  SEGMENT_IDX_W-1:0] dma_buffer_row_index,
    input  logic [  CAPTURE_IDX_W-1:0] buffer_dma_row_oldest,
    input  logic [CAPTURE_COUNT_W-1:0] buffer_dma_row_held,
    // the base is burst aligned, and OKAY and EXOKAY differ only in bit 0 of the response
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ AXI_ADDR_WIDTH-1:0] buffer_dma_base,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       dma_ram_read,
    output logic [  CAPTURE_IDX_W-1:0] dma_ram_index,
    input  logic [        ENTRY_W-1:0] ram_dma_entry,
    output logic                       dma_buffer_done,
    output logic                       dma_regs_error,
    output logic [      COUNTER_W-1:0] dma_regs_error_count,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [   AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic [ AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [      AXI_LEN_W-1:0] m_axi_awlen,
    output logic [     AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [    AXI_BURST_W-1:0] m_axi_awburst,
    output logic                       m_axi_awlock,
    output logic [    AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [     AXI_PROT_W-1:0] m_axi_awprot,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    output logic [     AXI_DATA_W-1:0] m_axi_wdata,
    output logic [     AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    input  logic [   AXI_ID_WIDTH-1:0] m_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     AXI_RESP_W-1:0] m_axi_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LANES_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned RECORD_BEATS = (NUM_LANES + LANES_PER_BEAT - 1) / LANES_PER_BEAT + 1;
  localparam int unsigned BEATS_W = $clog2(CAPTURE_ENTRIES * RECORD_BEATS + 1);
  localparam int unsigned BURSTS_W = BEATS_W - $clog2(AXI_BURST_BEATS) + 1;
  localparam int unsigned BURST_BYTES = AXI_BURST_BEATS * AXI_DATA_W / 8;
  localparam int unsigned BURST_ALIGN_W = $clog2(BURST_BYTES);
  localparam int unsigned PAGE_W = AXI_ADDR_WIDTH - BURST_ALIGN_W;
  localparam int unsigned BURST_BEAT_W = $clog2(AXI_BURST_BEATS);
  localparam int unsigned WINDOW_W = $clog2(WINDOW_BURSTS + 1);
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_16_BYTES = 3'd4;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [AXI_CACHE_W-1:0] AXI_CACHE_BUFFERABLE = 4'b0011;
  localparam int unsigned AXI_RESP_ERROR_BIT = 1;

  // drain
  logic                    active_q;
  logic [     BEATS_W-1:0] drain_beats_q;
  logic [    BURSTS_W-1:0] drain_bursts_q;
  logic [BURST_BEAT_W-1:0] last_len_q;

  // address channel
  logic [    BURSTS_W-1:0] aw_bursts_q;
  logic [      PAGE_W-1:0] aw_page_q;
  logic                    aw_valid_q;
  logic [      PAGE_W-1:0] aw_addr_page_q;
  logic [BURST_BEAT_W-1:0] aw_len_q;
  logic                    aw_load;
  logic                    aw_handshake;
  logic                    aw_prepare;
  logic [      PAGE_W-1:0] aw_page_plus_q;
  logic                    next_valid_q;
  logic [      PAGE_W-1:0] next_page_q;
  logic [BURST_BEAT_W-1:0] next_len_q;

  // bursts in flight: presented or accepted, then accepted, then accepted without all data
  logic [    WINDOW_W-1:0] presented_q;
  logic [    WINDOW_W-1:0] outstanding_q;
  logic [    WINDOW_W-1:0] data_owed_q;

  // data channel
  logic [    BURSTS_W-1:0] w_bursts_q;
  logic                    w_last_burst;
  logic [BURST_BEAT_W-1:0] w_beat_q;
  logic                    w_valid_q;
  logic [  AXI_DATA_W-1:0] w_data_q;
  logic                    w_last_q;
  logic                    w_load;
  logic                    w_burst_end;
  logic                    prefetch_dma_valid;
  logic [  AXI_DATA_W-1:0] prefetch_dma_beat;

  // response channel
  logic                    b_ready_q;
  logic                    b_match;
  logic                    b_error_q;
  logic [   COUNTER_W-1:0] error_count_q;
  logic                    done_q;
  logic                    finished;

  pho_axi_dma_prefetch #(
      .NUM_LANES(NUM_LANES),
      .ENTRY_W  (ENTRY_W)
  ) u_prefetch (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .buffer_prefetch_start      (buffer_dma_start),
      .buffer_prefetch_room       (buffer_dma_room),
      .buffer_prefetch_offset_mask(buffer_dma_offset_mask),
      .buffer_prefetch_segments   (buffer_dma_segments),
      .prefetch_buffer_row_index  (dma_buffer_row_index),
      .buffer_prefetch_row_oldest (buffer_dma_row_oldest),
      .buffer_prefetch_row_held   (buffer_dma_row_held),
      .prefetch_ram_read          (dma_ram_read),
      .prefetch_ram_index         (dma_ram_index),
      .ram_prefetch_entry         (ram_dma_entry),
      .prefetch_dma_valid         (prefetch_dma_valid),
      .prefetch_dma_beat          (prefetch_dma_beat),
      .dma_prefetch_take          (w_load)
  );

  // beats and bursts of the whole drain
  // the count settles at the trigger stage, long before the drain starts, and the counters below
  // take these values in every idle cycle, so the start pulse meets no arithmetic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_beats_q  <= '0;
      drain_bursts_q <= '0;
      last_len_q     <= '0;
    end else begin
      drain_beats_q  <= BEATS_W'(buffer_dma_count) * BEATS_W'(RECORD_BEATS);
      drain_bursts_q <= BURSTS_W'((drain_beats_q + BEATS_W'(AXI_BURST_BEATS - 1)) >> BURST_BEAT_W);
      last_len_q     <= drain_beats_q[BURST_BEAT_W-1:0] - 1'b1;
    end
  end

  // address channel: the next burst is prepared a cycle ahead, so that the ready input only
  // moves it into the port registers and meets no address arithmetic
  assign aw_prepare = active_q && (aw_bursts_q != '0) && !next_valid_q;
  assign aw_load = next_valid_q && (presented_q < WINDOW_W'(WINDOW_BURSTS)) &&
      (!aw_valid_q || m_axi_awready);
  assign aw_handshake = aw_valid_q && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_bursts_q <= '0;
      aw_page_q   <= '0;
    end else if (!active_q) begin
      aw_bursts_q <= drain_bursts_q;
      aw_page_q   <= buffer_dma_base[AXI_ADDR_WIDTH-1:BURST_ALIGN_W];
    end else if (aw_prepare) begin
      aw_bursts_q <= aw_bursts_q - 1'b1;
      aw_page_q   <= aw_page_plus_q;
    end
  end

  // the page increment runs a cycle behind the page, which changes at most every other cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_page_plus_q <= '0;
    end else begin
      aw_page_plus_q <= aw_page_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (aw_prepare) begin
      next_valid_q <= 1'b1;
    end else if (aw_load) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_prepare) begin
      next_page_q <= aw_page_q;
      next_len_q <= (aw_bursts_q == BURSTS_W'(1)) ? last_len_q : BURST_BEAT_W'(AXI_BURST_BEATS - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q     <= 1'b0;
      aw_addr_page_q <= '0;
      aw_len_q       <= '0;
    end else if (aw_load) begin
      aw_valid_q     <= 1'b1;
      aw_addr_page_q <= next_page_q;
      aw_len_q       <= next_len_q;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // window counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented_q   <= '0;
      outstanding_q <= '0;
      data_owed_q   <= '0;
    end else begin
      if (aw_load != b_match) begin
        presented_q <= aw_load ? presented_q + 1'b1 : presented_q - 1'b1;
      end
      if (aw_handshake != b_match) begin
        outstanding_q <= aw_handshake ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
      if (aw_handshake != (w_load && w_burst_end)) begin
        data_owed_q <= aw_handshake ? data_owed_q + 1'b1 : data_owed_q - 1'b1;
      end
    end
  end

  // data channel: a beat is loaded when the register empties or is taken, once its burst's
  // address has been accepted
  assign w_last_burst = (w_bursts_q == BURSTS_W'(1));
  assign w_burst_end = (w_beat_q == BURST_BEAT_W'(AXI_BURST_BEATS - 1)) ||
      (w_last_burst && (w_beat_q == last_len_q));
  assign w_load = prefetch_dma_valid && (data_owed_q != '0) && (!w_valid_q || m_axi_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts_q <= '0;
      w_beat_q   <= '0;
    end else if (!active_q) begin
      w_bursts_q <= drain_bursts_q;
      w_beat_q   <= '0;
    end else if (w_load) begin
      if (w_burst_end) begin
        w_bursts_q <= w_bursts_q - 1'b1;
      end
      w_beat_q <= w_burst_end ? '0 : w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_last_q  <= w_burst_end;
    end else if (m_axi_wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= prefetch_dma_beat;
    end
  end

  // response channel: ID 0 and a burst outstanding, or the response is dropped
  assign b_match = m_axi_bvalid && b_ready_q && (m_axi_bid == '0) && (outstanding_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      b_error_q <= b_match && m_axi_bresp[AXI_RESP_ERROR_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_count_q <= '0;
    end else if (buffer_dma_start) begin
      error_count_q <= '0;
    end else if (b_error_q && (error_count_q != '1)) begin
      error_count_q <= error_count_q + 1'b1;
    end
  end

  // end of drain: every burst sent and answered
  assign finished = active_q && (aw_bursts_q == '0) && !next_valid_q && !aw_valid_q &&
      (w_bursts_q == '0) && !w_valid_q && (outstanding_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= finished;
      if (buffer_dma_start) begin
        active_q <= 1'b1;
      end else if (finished) begin
        active_q <= 1'b0;
      end
    end
  end

  assign dma_buffer_done      = done_q;
  assign dma_regs_error       = b_error_q;
  assign dma_regs_error_count = error_count_q;

  // ports; the fixed fields and the data follow valid, so every output is 0 in reset
  assign m_axi_awvalid        = aw_valid_q;
  assign m_axi_awid           = '0;
  assign m_axi_awaddr         = {aw_addr_page_q, BURST_ALIGN_W'(0)};
  assign m_axi_awlen          = AXI_LEN_W'(aw_len_q);
  assign m_axi_awsize         = aw_valid_q ? AXI_SIZE_16_BYTES : '0;
  assign m_axi_awburst        = aw_valid_q ? AXI_BURST_INCR : '0;
  assign m_axi_awlock         = 1'b0;
  assign m_axi_awcache        = aw_valid_q ? AXI_CACHE_BUFFERABLE : '0;
  assign m_axi_awprot         = '0;
  assign m_axi_wvalid         = w_valid_q;
  assign m_axi_wdata          = w_valid_q ? w_data_q : '0;
  assign m_axi_wstrb          = {AXI_STRB_W{w_valid_q}};
  assign m_axi_wlast          = w_last_q;
  assign m_axi_bready         = b_ready_q;

endmodule
