package pho_xlink_top_tb_pkg;
  `include "pho_ref_xlink.svh"
endpackage

module tb_xlink_top;
  import pho_pkg::*;
  import pho_regs_pkg::*;
  import pho_xlink_top_tb_pkg::*;

  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LINKS = pho_ref_xlink::LINKS;
  localparam int unsigned TIME_W = pho_ref_xlink::TIME_W;
  localparam logic [15:0] BASE = pho_ref_xlink::REG_BASE;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned READ_DELAY = 3;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                                                   rst_n;
  logic              [NUM_LANES-1:0][       WORD_W-1:0]   phy_rx_data;
  logic              [NUM_LANES-1:0]                      phy_rx_valid;
  logic              [NUM_XTRIG-1:0]                      xtrig_in;
  logic              [NUM_TRIG_OUT-1:0]                   trig_valid;
  logic              [NUM_TRIG_OUT-1:0][     OFFSET_W-1:0] trig_offset;
  logic              [NUM_TRIG_OUT-1:0][  TIMESTAMP_W-1:0] trig_timestamp;
  logic              [NUM_TRIG_OUT-1:0][  GROUP_IDX_W-1:0] trig_group;
  logic                                                   sync_in;
  logic                                                   xlink_tx_valid;
  logic              [NUM_TRIG_OUT-1:0]                   xlink_tx_mask;
  logic              [  LINK_TIME_W-1:0]                  xlink_tx_tag;
  logic              [    NUM_LINKS-1:0]                  xlink_rx_valid;
  logic              [    NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_rx_mask;
  logic              [    NUM_LINKS-1:0][ LINK_TIME_W-1:0] xlink_rx_tag;
  logic                                                   psel;
  logic                                                   penable;
  logic                                                   pwrite;
  logic              [   APB_ADDR_W-1:0]                  paddr;
  logic              [   APB_DATA_W-1:0]                  pwdata;
  logic              [   APB_STRB_W-1:0]                  pstrb;
  logic              [   APB_PROT_W-1:0]                  pprot;
  logic              [   APB_DATA_W-1:0]                  prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  logic                                                   m_axi_awvalid;
  logic              [              3:0]                  m_axi_awid;
  logic              [             39:0]                  m_axi_awaddr;
  logic              [    AXI_LEN_W-1:0]                  m_axi_awlen;
  logic              [   AXI_SIZE_W-1:0]                  m_axi_awsize;
  logic              [  AXI_BURST_W-1:0]                  m_axi_awburst;
  logic                                                   m_axi_awlock;
  logic              [  AXI_CACHE_W-1:0]                  m_axi_awcache;
  logic              [   AXI_PROT_W-1:0]                  m_axi_awprot;
  logic                                                   m_axi_wvalid;
  logic              [   AXI_DATA_W-1:0]                  m_axi_wdata;
  logic              [   AXI_STRB_W-1:0]                  m_axi_wstrb;
  logic                                                   m_axi_wlast;
  logic                                                   m_axi_bready;
  logic                                                   irq;

  assign phy_rx_data  = '0;
  assign phy_rx_valid = '0;
  assign xtrig_in     = '0;
  assign pprot        = '0;

  pho_trig_top #(
      .NUM_LANES (NUM_LANES),
      .DICT_EN   (1'b0),
      .CAPTURE_EN(1'b0)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .xtrig_in      (xtrig_in),
      .trig_valid    (trig_valid),
      .trig_offset   (trig_offset),
      .trig_timestamp(trig_timestamp),
      .trig_group    (trig_group),
      .sync_in       (sync_in),
      .xlink_tx_valid(xlink_tx_valid),
      .xlink_tx_mask (xlink_tx_mask),
      .xlink_tx_tag  (xlink_tx_tag),
      .xlink_rx_valid(xlink_rx_valid),
      .xlink_rx_mask (xlink_rx_mask),
      .xlink_rx_tag  (xlink_rx_tag),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .irq           (irq)
  );

  pho_ref_xlink model;
  longint       cycle;
  longint       edges_high;
  int           errors;
  longint       checks;
  int           refused;
  int           accepted;

  // register image after each edge, by edge modulo HISTORY
  logic [31:0] image   [HISTORY][int];
  logic [ 1:0] irq_bits[HISTORY];

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [15:0] link_register(int unsigned offset);
    return BASE + 16'(offset);
  endfunction

  function automatic void keep_image();
    int unsigned slot;
    slot = cycle % HISTORY;
    image[slot].delete();
    for (int offset = 0; offset < 'h40; offset += 4) begin
      if (model.access_code(link_register(offset)) != 0) begin
        image[slot][offset] = model.read(link_register(offset));
      end
    end
    irq_bits[slot] = {model.irq_link_drop, model.irq_sync_error};
  endfunction

  // The model steps at every edge after R, the second edge that samples rst_n high, and checks
  // the link outputs of that edge.
  always @(posedge clk) begin
    pho_ref_xlink::links_t  sampled;
    logic                   sync_sample;
    sync_sample = sync_in;
    for (int i = 0; i < LINKS; i++) begin
      sampled[i].valid = xlink_rx_valid[i];
      sampled[i].mask  = xlink_rx_mask[i];
      sampled[i].tag   = xlink_rx_tag[i];
    end
    cycle++;
    edges_high = rst_n ? edges_high + 1 : 0;
    #1;
    if (edges_high > 2) begin
      void'(model.step(sync_sample, trig_valid, sampled));
      checks++;
      if (xlink_tx_valid !== model.tx.valid || xlink_tx_mask !== model.tx.mask ||
          xlink_tx_tag !== model.tx.tag) begin
        fail($sformatf("tx %b %b %0d, expected %b %b %0d", xlink_tx_valid, xlink_tx_mask,
                       xlink_tx_tag, model.tx.valid, model.tx.mask, model.tx.tag));
      end
    end else begin
      model.reset();
    end
    keep_image();
  end

  // One transfer. The completion edge W is the edge after the negedge that sees pready, and the
  // model takes a write after its step of W.
  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic err, output longint completion);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? '1 : '0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    while (!pready) @(negedge clk);
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #2;
    completion = cycle;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_link(int unsigned offset, logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    logic        expected;
    longint      completion;
    apb(1'b1, link_register(offset), data, unused, err, completion);
    expected = model.write(link_register(offset), data);
    checks++;
    if (err !== expected) begin
      fail($sformatf("write %h of %h: pslverr %b, expected %b", link_register(offset), data, err,
                     expected));
    end
    if (offset == pho_ref_xlink::REG_LATENCY) begin
      if (expected) refused++;
      else accepted++;
    end
  endtask

  task automatic write_irq_status(logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    longint      completion;
    apb(1'b1, REG_IRQ_STATUS, data, unused, err, completion);
    model.write_irq_status(data);
  endtask

  task automatic check_read(int unsigned offset);
    logic [31:0] data;
    logic        err;
    longint      completion;
    logic [31:0] expected;
    apb(1'b0, link_register(offset), '0, data, err, completion);
    if (model.access_code(link_register(offset)) == 2) expected = model.read(link_register(offset));
    else expected = image[(completion - READ_DELAY) % HISTORY][offset];
    checks++;
    if (err !== 1'b0 || data !== expected) begin
      fail($sformatf("read %h: %h (pslverr %b), expected %h", link_register(offset), data, err,
                     expected));
    end
  endtask

  task automatic check_irq();
    logic [31:0] data;
    logic        err;
    longint      completion;
    apb(1'b0, REG_IRQ_STATUS, '0, data, err, completion);
    checks++;
    if (data[19:18] !== irq_bits[(completion - READ_DELAY) % HISTORY]) begin
      fail($sformatf("interrupt bits 19:18 %b, expected %b", data[19:18],
                     irq_bits[(completion - READ_DELAY) % HISTORY]));
    end
  endtask

  task automatic check_all();
    for (int offset = 0; offset < 'h40; offset += 4) begin
      if (model.access_code(link_register(offset)) inside {1, 2, 4}) check_read(offset);
    end
    check_irq();
  endtask

  // messages drawn around the link time, one link at a time, while transfers go on
  bit     traffic_on;
  bit     traffic_late;
  longint late_edge;
  longint pulse_edge;
  always @(negedge clk) begin
    if (cycle + 1 == pulse_edge) sync_in = 1'b1;
    if (cycle == pulse_edge) sync_in = 1'b0;
    xlink_rx_valid = '0;
    if (traffic_late || cycle + 1 == late_edge) begin
      xlink_rx_valid = '1;
      for (int i = 0; i < LINKS; i++) xlink_rx_tag[i] = model.next_link_time() + 8'd100;
    end else if (traffic_on) begin
      for (int i = 0; i < LINKS; i++) begin
        if ($urandom_range(3) == 0) begin
          xlink_rx_valid[i] = 1'b1;
          xlink_rx_mask[i]  = NUM_TRIG_OUT'($urandom_range(15, 1));
          xlink_rx_tag[i]   = model.next_link_time() - TIME_W'($urandom_range(model.latency + 2));
        end
      end
    end
  end

  task automatic run_latency();
    int unsigned values[10] = '{0, 1, 2, 3, 31, 62, 63, 64, 66, 'h102};
    check_all();
    foreach (values[v]) begin
      write_link(pho_ref_xlink::REG_LATENCY, values[v]);
      check_read(pho_ref_xlink::REG_LATENCY);
    end
    for (int enable = 1; enable < 16; enable++) begin
      write_link(pho_ref_xlink::REG_RX_ENABLE, enable);
      write_link(pho_ref_xlink::REG_LATENCY, $urandom_range(63, 2));
      check_read(pho_ref_xlink::REG_LATENCY);
      write_link(pho_ref_xlink::REG_RX_ENABLE, 0);
      write_link(pho_ref_xlink::REG_LATENCY, $urandom_range(63, 2));
      check_read(pho_ref_xlink::REG_LATENCY);
    end
  endtask

  // sync pulses, traffic, sticky bits and clear commands, read back against the model
  task automatic run_status();
    write_link(pho_ref_xlink::REG_LATENCY, 9);
    write_link(pho_ref_xlink::REG_RX_ENABLE, 4'b1111);
    traffic_on = 1'b1;
    check_all();
    write_link(pho_ref_xlink::REG_SYNC, {16'd0, 8'd40, 6'd0, 1'b0, 1'b1});
    for (int round = 0; round < 60; round++) begin
      int unsigned pick;
      pick = $urandom_range(9);
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        sync_in = 1'b1;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        sync_in = 1'b0;
      end
      case (pick)
        0: write_link(pho_ref_xlink::REG_EVENTS, $urandom());
        1: write_link(pho_ref_xlink::REG_COMMAND, $urandom());
        2: write_irq_status($urandom());
        3: write_link(pho_ref_xlink::REG_SYNC, {16'd0, 8'($urandom_range(60, 30)), 6'd0,
                                                1'($urandom()), 1'($urandom_range(5) != 0)});
        4: write_link(pho_ref_xlink::REG_RX_ENABLE, $urandom());
        default: ;
      endcase
      check_all();
    end
    traffic_on = 1'b0;
    repeat (8) @(negedge clk);
    check_all();

    // A late message on every link sets the drop bits and interrupt bit 19 at the completion
    // edge of their clear, which leaves them set. A transfer started after edge E completes at
    // edge E + 4.
    write_link(pho_ref_xlink::REG_RX_ENABLE, 4'b1111);
    write_link(pho_ref_xlink::REG_SYNC, {16'd0, 8'd40, 6'd0, 1'b0, 1'b1});
    pulse_edge = cycle + 2;
    repeat (8) @(negedge clk);
    @(posedge clk);
    #2;
    late_edge = cycle + 2;
    write_link(pho_ref_xlink::REG_EVENTS, 32'hF1);
    check_all();
    late_edge = cycle + 2;
    write_irq_status(32'h000C_0000);
    check_all();
    for (int i = 0; i < LINKS; i++) begin
      if (!model.drop_flag[i] || !model.irq_link_drop) fail("drop bits cleared at their set edge");
    end
    write_link(pho_ref_xlink::REG_EVENTS, 32'hF1);
    write_irq_status(32'h000C_0000);
    check_all();

    // the same for sync_error, set two edges after a checked pulse that is off
    if (!model.synced) fail("not synced before the sync_error clear");
    write_link(pho_ref_xlink::REG_SYNC, {16'd0, model.link_time + 8'd100, 6'd0, 1'b0, 1'b1});
    @(posedge clk);
    #2;
    pulse_edge = cycle + 2;
    write_link(pho_ref_xlink::REG_EVENTS, 32'h01);
    check_all();
    repeat (4) @(negedge clk);
    @(posedge clk);
    #2;
    pulse_edge = cycle + 2;
    write_irq_status(32'h000C_0000);
    check_all();
    if (!model.sync_error || !model.irq_sync_error) fail("sync_error cleared at its set edge");
    write_link(pho_ref_xlink::REG_EVENTS, 32'h01);
    write_irq_status(32'h000C_0000);
    check_all();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model      = new();
    cycle      = 0;
    edges_high = 0;
    errors     = 0;
    checks     = 0;
    refused    = 0;
    accepted   = 0;
    traffic_on = 1'b0;
    traffic_late = 1'b0;
    late_edge  = -1;
    pulse_edge = -1;
    rst_n      = 1'b0;
    sync_in    = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    xlink_rx_valid = '0;
    xlink_rx_mask  = '0;
    xlink_rx_tag   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    run_latency();
    run_status();

    $display("%0d checks, latency writes refused %0d and accepted %0d, %0d aligns, %0d sync errors",
             checks, refused, accepted, model.align_total, model.sync_error_total);
    if (refused == 0 || accepted == 0) fail("latency writes not both refused and accepted");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
