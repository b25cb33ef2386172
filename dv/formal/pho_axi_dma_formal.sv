module pho_axi_dma_formal
  import pho_pkg::*;
#(
    parameter bit          INVARIANTS     = 1'b1,
    parameter int unsigned NUM_LANES      = 4,
    parameter int unsigned AXI_ADDR_WIDTH = 40,
    parameter int unsigned AXI_ID_WIDTH   = 4,
    parameter int unsigned ENTRY_W        = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1),
    parameter int unsigned WINDOW_BURSTS  = AXI_MAX_OUTSTANDING
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       buffer_dma_start,
    input logic [CAPTURE_COUNT_W-1:0] buffer_dma_count,
    input logic [CAPTURE_COUNT_W-1:0] buffer_dma_room,
    input logic [  CAPTURE_IDX_W-1:0] buffer_dma_offset_mask,
    input logic [SEGMENT_COUNT_W-1:0] buffer_dma_segments,
    input logic [  CAPTURE_IDX_W-1:0] buffer_dma_row_oldest,
    input logic [CAPTURE_COUNT_W-1:0] buffer_dma_row_held,
    input logic [ AXI_ADDR_WIDTH-1:0] buffer_dma_base,
    input logic [        ENTRY_W-1:0] ram_dma_entry,
    input logic                       m_axi_awready,
    input logic                       m_axi_wready,
    input logic                       m_axi_bvalid,
    input logic [   AXI_ID_WIDTH-1:0] m_axi_bid,
    input logic [                1:0] m_axi_bresp,
    input logic                       track_pick
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LANES_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned RECORD_BEATS = (NUM_LANES + LANES_PER_BEAT - 1) / LANES_PER_BEAT + 1;
  localparam int unsigned BEATS_W = $clog2(CAPTURE_ENTRIES * RECORD_BEATS + 1);
  localparam int unsigned BURSTS_W = BEATS_W - $clog2(AXI_BURST_BEATS) + 1;
  localparam int unsigned BURST_BEAT_W = $clog2(AXI_BURST_BEATS);
  localparam int unsigned WINDOW_W = $clog2(WINDOW_BURSTS + 1);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);

  logic [ SEGMENT_IDX_W-1:0] dma_buffer_row_index;
  logic                      dma_ram_read;
  logic [ CAPTURE_IDX_W-1:0] dma_ram_index;
  logic                      dma_buffer_done;
  logic                      dma_regs_error;
  logic [     COUNTER_W-1:0] dma_regs_error_count;
  logic                      m_axi_awvalid;
  logic [  AXI_ID_WIDTH-1:0] m_axi_awid;
  logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr;
  logic [               7:0] m_axi_awlen;
  logic [               2:0] m_axi_awsize;
  logic [               1:0] m_axi_awburst;
  logic                      m_axi_awlock;
  logic [               3:0] m_axi_awcache;
  logic [               2:0] m_axi_awprot;
  logic                      m_axi_wvalid;
  logic [    AXI_DATA_W-1:0] m_axi_wdata;
  logic [  AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_bready;

  pho_axi_dma #(
      .NUM_LANES     (NUM_LANES),
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
      .AXI_ID_WIDTH  (AXI_ID_WIDTH),
      .ENTRY_W       (ENTRY_W),
      .WINDOW_BURSTS (WINDOW_BURSTS)
  ) u_dma (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .buffer_dma_start        (buffer_dma_start),
      .buffer_dma_count        (buffer_dma_count),
      .buffer_dma_room         (buffer_dma_room),
      .buffer_dma_offset_mask  (buffer_dma_offset_mask),
      .buffer_dma_segments     (buffer_dma_segments),
      .dma_buffer_row_index    (dma_buffer_row_index),
      .buffer_dma_row_oldest   (buffer_dma_row_oldest),
      .buffer_dma_row_held     (buffer_dma_row_held),
      .buffer_dma_base         (buffer_dma_base),
      .dma_ram_read            (dma_ram_read),
      .dma_ram_index           (dma_ram_index),
      .ram_dma_entry           (ram_dma_entry),
      .dma_buffer_done         (dma_buffer_done),
      .dma_regs_error          (dma_regs_error),
      .dma_regs_error_count    (dma_regs_error_count),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awsize            (m_axi_awsize),
      .m_axi_awburst           (m_axi_awburst),
      .m_axi_awlock            (m_axi_awlock),
      .m_axi_awcache           (m_axi_awcache),
      .m_axi_awprot            (m_axi_awprot),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // handshakes and burst counts
  logic               aw_handshake;
  logic               w_handshake;
  logic               b_handshake;
  logic [COUNT_W-1:0] owed_q;
  logic [COUNT_W-1:0] unanswered_q;
  logic [COUNT_W-1:0] written_q;
  logic [        8:0] beat_q;

  assign aw_handshake = m_axi_awvalid && m_axi_awready;
  assign w_handshake  = m_axi_wvalid && m_axi_wready;
  assign b_handshake  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q       <= '0;
      unanswered_q <= '0;
      written_q    <= '0;
      beat_q       <= '0;
    end else begin
      owed_q       <= owed_q + COUNT_W'(aw_handshake) - COUNT_W'(w_handshake && m_axi_wlast);
      unanswered_q <= unanswered_q + COUNT_W'(aw_handshake) - COUNT_W'(b_handshake);
      written_q    <= written_q + COUNT_W'(w_handshake && m_axi_wlast) - COUNT_W'(b_handshake);
      if (w_handshake) beat_q <= m_axi_wlast ? '0 : beat_q + 1'b1;
    end
  end

  // memory side: a response only for a burst whose data is complete, with ID 0, held until ready
  always_comb begin
    if (rst_n && m_axi_bvalid) assume (written_q != '0 && m_axi_bid == '0);
  end

  assume property (@(posedge clk) !started_q || !$past(
      rst_n
  ) || !$past(
      m_axi_bvalid && !m_axi_bready
  ) || (m_axi_bvalid && m_axi_bresp == $past(
      m_axi_bresp
  )));

  // capture side: one drain at a time, its count settled two cycles before the start and held
  logic                       busy_q;
  logic [CAPTURE_COUNT_W-1:0] count_q;
  logic [                1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      count_q   <= '0;
      settled_q <= '0;
    end else begin
      if (buffer_dma_start) busy_q <= 1'b1;
      else if (dma_buffer_done) busy_q <= 1'b0;
      count_q <= buffer_dma_count;
      if (buffer_dma_count != count_q) settled_q <= '0;
      else if (settled_q != '1) settled_q <= settled_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (buffer_dma_count <= CAPTURE_COUNT_W'(CAPTURE_ENTRIES));
      if (buffer_dma_start) assume (!busy_q && settled_q == '1 && buffer_dma_count == count_q);
      if (busy_q) assume (buffer_dma_count == count_q);
    end
  end

  // one burst chosen freely is followed from its address to its last beat
  logic               tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [        7:0] length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      length_q   <= '0;
    end else if (!tracking_q) begin
      if (aw_handshake && track_pick) begin
        tracking_q <= 1'b1;
        ahead_q    <= owed_q - COUNT_W'(w_handshake && m_axi_wlast);
        length_q   <= m_axi_awlen;
      end
    end else if (w_handshake && m_axi_wlast) begin
      if (ahead_q == '0) tracking_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  logic [PAGE_W:0] burst_end;
  assign burst_end = (PAGE_W + 1)'(m_axi_awaddr[PAGE_W-1:0]) +
      (((PAGE_W + 1)'(m_axi_awlen) + 1'b1) << m_axi_awsize);

  // invariants that make the proof inductive, on the DMA's own counters
  localparam int unsigned WIDE_W = 16;
  localparam int unsigned LAST_BEAT = AXI_BURST_BEATS - 1;

  logic              data_end_waits;
  logic [WIDE_W-1:0] loading_to_port;
  logic [WIDE_W-1:0] after_port;
  logic [WIDE_W-1:0] loading_to_tracked;
  logic [       7:0] final_length;

  assign data_end_waits = m_axi_wvalid && m_axi_wlast;
  assign final_length = 8'(u_dma.last_len_q);
  assign loading_to_port = WIDE_W'(owed_q) - WIDE_W'(data_end_waits);
  assign after_port = WIDE_W'(u_dma.aw_bursts_q) + WIDE_W'(u_dma.next_valid_q);
  assign loading_to_tracked = WIDE_W'(ahead_q) - WIDE_W'(data_end_waits);

  always_comb begin
    if (rst_n && INVARIANTS) begin
      a_burst_balance :
      assert (unanswered_q == owed_q + written_q && owed_q <= unanswered_q &&
              written_q <= unanswered_q);
      a_window_outstanding : assert (u_dma.outstanding_q == WINDOW_W'(unanswered_q));
      a_window_presented :
      assert (u_dma.presented_q == u_dma.outstanding_q + WINDOW_W'(m_axi_awvalid) &&
              u_dma.presented_q <= WINDOW_W'(WINDOW_BURSTS));
      a_data_owed : assert (WIDE_W'(owed_q) == WIDE_W'(u_dma.data_owed_q) + WIDE_W'(data_end_waits));
      a_no_partial_burst : assert (owed_q != '0 || beat_q == '0);
      a_busy : assert (busy_q == (u_dma.active_q || u_dma.done_q));
      a_idle_empty :
      assert (u_dma.active_q ||
              (owed_q == '0 && unanswered_q == '0 && beat_q == '0 && !m_axi_awvalid && !m_axi_wvalid &&
               !u_dma.next_valid_q && !tracking_q));
      a_drain_settled :
      assert (!busy_q || (u_dma.drain_beats_q == BEATS_W'(count_q) * BEATS_W'(RECORD_BEATS) &&
              u_dma.last_len_q == BURST_BEAT_W'(u_dma.drain_beats_q) - 1'b1));
      a_drain_bursts :
      assert (!busy_q || u_dma.drain_bursts_q ==
              BURSTS_W'((u_dma.drain_beats_q + BEATS_W'(LAST_BEAT)) >> BURST_BEAT_W));
      a_count_settled : assert (!busy_q || settled_q == '1);
    end
    if (rst_n && INVARIANTS && u_dma.active_q) begin
      a_bursts_left :
      assert (WIDE_W'(u_dma.w_bursts_q) ==
              loading_to_port + WIDE_W'(m_axi_awvalid) + after_port);
      a_next_length :
      assert (!u_dma.next_valid_q || 8'(u_dma.next_len_q) ==
              (u_dma.aw_bursts_q == '0 ? final_length : 8'(LAST_BEAT)));
      a_port_length :
      assert (!m_axi_awvalid || m_axi_awlen == (after_port == '0 ? final_length : 8'(LAST_BEAT)));
      a_loaded_beats :
      assert (m_axi_wvalid ? (m_axi_wlast ? u_dma.w_beat_q == '0 :
                              WIDE_W'(u_dma.w_beat_q) == WIDE_W'(beat_q) + 1'b1) :
              WIDE_W'(u_dma.w_beat_q) == WIDE_W'(beat_q));
      a_loading_burst :
      assert (u_dma.w_bursts_q == '0 || (WIDE_W'(u_dma.w_beat_q) <=
              (u_dma.w_bursts_q == BURSTS_W'(1) ? WIDE_W'(final_length) : WIDE_W'(LAST_BEAT))));
    end
    if (rst_n && INVARIANTS && tracking_q) begin
      a_tracked_length :
      assert ((ahead_q == '0 && data_end_waits) ?
              beat_q == {1'b0, length_q} :
              (WIDE_W'(u_dma.w_bursts_q) > loading_to_tracked &&
               length_q == (WIDE_W'(u_dma.w_bursts_q) == loading_to_tracked + 1'b1 ?
                            final_length : 8'(LAST_BEAT))));
    end
  end

  // payload held while valid waits for ready
  a_aw_stable :
  assert property (@(posedge clk) !started_q || !$past(
      rst_n
  ) || !rst_n || !$past(
      m_axi_awvalid && !m_axi_awready
  ) || (m_axi_awvalid && {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      } == $past(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      }
  )));

  a_w_stable :
  assert property (@(posedge clk) !started_q || !$past(
      rst_n
  ) || !rst_n || !$past(
      m_axi_wvalid && !m_axi_wready
  ) || (m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == $past(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  )));

  // beats of the chosen burst: wlast exactly on beat awlen
  always_comb begin
    if (rst_n) begin
      a_w_after_aw : assert (!m_axi_wvalid || owed_q != '0);
      a_wlast_position :
      assert (!(m_axi_wvalid && tracking_q && ahead_q == '0) ||
              (m_axi_wlast == (beat_q == {1'b0, length_q})));
      a_beats_in_burst :
      assert (!(m_axi_wvalid && tracking_q && ahead_q == '0) || beat_q <= {1'b0, length_q});
      a_outstanding_limit : assert (unanswered_q <= COUNT_W'(WINDOW_BURSTS));
      a_no_page_crossing :
      assert (!m_axi_awvalid || (m_axi_awburst == 2'd1 && burst_end <= (PAGE_W + 1)'(PAGE_BYTES)));
    end
  end

endmodule
