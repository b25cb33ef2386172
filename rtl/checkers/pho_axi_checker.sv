module pho_axi_checker
  import pho_pkg::*;
#(
    parameter int unsigned AXI_ADDR_WIDTH = 40,
    parameter int unsigned AXI_ID_WIDTH   = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    input logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_awlock,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [    AXI_DATA_W-1:0] m_axi_wdata,
    input logic [  AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [  AXI_ID_WIDTH-1:0] m_axi_bid
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned QUEUE_DEPTH = 2 * AXI_MAX_OUTSTANDING;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = QUEUE_W + 1;

  logic               aw_handshake;
  logic               w_handshake;
  logic               b_match;
  logic [        7:0] length_q      [QUEUE_DEPTH];
  logic [QUEUE_W-1:0] push_q;
  logic [QUEUE_W-1:0] pop_q;
  logic [COUNT_W-1:0] open_q;
  logic [COUNT_W-1:0] outstanding_q;
  logic [        7:0] beat_q;
  logic [        7:0] head_length;
  logic [   PAGE_W:0] burst_end;
  logic               reset_seen_q;

  assign aw_handshake = m_axi_awvalid && m_axi_awready;
  assign w_handshake  = m_axi_wvalid && m_axi_wready;
  assign b_match      = m_axi_bvalid && m_axi_bready && (m_axi_bid == '0) && (outstanding_q != '0);

  // lengths of the accepted bursts whose data is not complete, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q        <= '0;
      pop_q         <= '0;
      open_q        <= '0;
      outstanding_q <= '0;
      beat_q        <= '0;
    end else begin
      if (aw_handshake) begin
        length_q[push_q] <= m_axi_awlen;
        push_q           <= push_q + 1'b1;
      end
      if (w_handshake) begin
        beat_q <= m_axi_wlast ? '0 : beat_q + 1'b1;
      end
      if (w_handshake && m_axi_wlast) begin
        pop_q <= pop_q + 1'b1;
      end
      open_q        <= open_q + COUNT_W'(aw_handshake) - COUNT_W'(w_handshake && m_axi_wlast);
      outstanding_q <= outstanding_q + COUNT_W'(aw_handshake) - COUNT_W'(b_match);
    end
  end

  assign head_length = length_q[pop_q];
  assign burst_end = (PAGE_W + 1)'(m_axi_awaddr[PAGE_W-1:0]) +
      ((PAGE_W + 1)'(m_axi_awlen) + 1'b1) * (PAGE_W + 1)'(BEAT_BYTES);

  // payload held while valid waits for ready
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                 m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot}
  )));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  )));

  // a data beat only for a burst whose address was accepted before
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (open_q != '0));

  // wlast on the last beat of each burst and only there, so each burst has awlen + 1 beats
  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_wvalid && (open_q != '0)) |-> (m_axi_wlast == (beat_q == head_length)));

  a_beats_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_wvalid && (open_q != '0)) |-> (beat_q <= head_length));

  // window
  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= COUNT_W'(AXI_MAX_OUTSTANDING));

  a_open_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= COUNT_W'(QUEUE_DEPTH));

  // bursts stay inside one 4 KB page, which follows from the 256-byte alignment
  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> ((m_axi_awaddr[7:0] == '0) && (m_axi_awlen < 8'(AXI_BURST_BEATS))));

  a_no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (burst_end <= (PAGE_W + 1)'(PAGE_BYTES)));

  // fixed fields
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> ((m_axi_awid == '0) && (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'd1) &&
                       !m_axi_awlock && (m_axi_awcache == 4'b0011) && (m_axi_awprot == '0)));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (m_axi_wstrb == '1));

  // bready from the first edge after reset, and nothing valid in reset from its second edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= 1'b0;
    end
  end

  a_bready_out_of_reset :
  assert property (@(posedge clk) (rst_n && !reset_seen_q) |-> m_axi_bready);

  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n && $past(
      !rst_n
  )) |-> (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && (m_axi_awaddr == '0) &&
          (m_axi_awlen == '0) && (m_axi_wdata == '0) && !m_axi_wlast && (m_axi_wstrb == '0)));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind pho_axi_dma pho_axi_checker #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
    .AXI_ID_WIDTH  (AXI_ID_WIDTH)
) u_axi_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid)
);
