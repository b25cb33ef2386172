module pho_trig_top
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES      = 16,
    parameter bit          DICT_EN        = 1'b1,
    parameter bit          CAPTURE_EN     = 1'b1,
    parameter int unsigned AXI_ADDR_WIDTH = 40,
    parameter int unsigned AXI_ID_WIDTH   = 4
) (
    input logic clk,
    input logic rst_n,

    // receive PHY
    input logic [NUM_LANES-1:0][WORD_W-1:0] phy_rx_data,
    input logic [NUM_LANES-1:0]             phy_rx_valid,

    // cross-trigger inputs
    input logic [NUM_XTRIG-1:0] xtrig_in,

    // trigger outputs
    output logic [NUM_TRIG_OUT-1:0]                  trig_valid,
    output logic [NUM_TRIG_OUT-1:0][   OFFSET_W-1:0] trig_offset,
    output logic [NUM_TRIG_OUT-1:0][TIMESTAMP_W-1:0] trig_timestamp,
    output logic [NUM_TRIG_OUT-1:0][GROUP_IDX_W-1:0] trig_group,

    // APB4 slave
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // AXI4 write master
    // the trigger-only build has no reader of the ready and response inputs
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [             127:0] m_axi_wdata,
    output logic [              15:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // interrupt
    output logic irq
);

  logic rst_sync_n;

  pho_trig_netlist u_netlist (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .xtrig_in      (xtrig_in),
      .trig_valid    (trig_valid),
      .trig_offset   (trig_offset),
      .trig_timestamp(trig_timestamp),
      .trig_group    (trig_group),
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
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

  // the testbench reads the synchronized reset by name; the netlist keeps it inverted in the
  // second flop of the synchronizer, whose instance name comes from synthesis
  assign rst_sync_n = ~u_netlist.\u_sync_reset.sync_q$_DFF_PN0_ .QN;

  // the netlist is the 4-lane build with dictionary and capture
  initial begin
    if (NUM_LANES != 4 || !DICT_EN || !CAPTURE_EN || AXI_ADDR_WIDTH != 40 || AXI_ID_WIDTH != 4) begin
      $fatal(1, "the gate-level netlist is the 4-lane build with dictionary and capture");
    end
  end

  // reset alone must leave no output unknown
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rst_sync_n === 1'b1) begin
      if ($isunknown(trig_valid)) $error("trig_valid unknown after reset");
      if ($isunknown(trig_offset)) $error("trig_offset unknown after reset");
      if ($isunknown(trig_timestamp)) $error("trig_timestamp unknown after reset");
      if ($isunknown(trig_group)) $error("trig_group unknown after reset");
      if ($isunknown(prdata)) $error("prdata unknown after reset");
      if ($isunknown(pready)) $error("pready unknown after reset");
      if ($isunknown(pslverr)) $error("pslverr unknown after reset");
      if ($isunknown(m_axi_awvalid)) $error("m_axi_awvalid unknown after reset");
      if ($isunknown(m_axi_awid)) $error("m_axi_awid unknown after reset");
      if ($isunknown(m_axi_awaddr)) $error("m_axi_awaddr unknown after reset");
      if ($isunknown(m_axi_awlen)) $error("m_axi_awlen unknown after reset");
      if ($isunknown(m_axi_awsize)) $error("m_axi_awsize unknown after reset");
      if ($isunknown(m_axi_awburst)) $error("m_axi_awburst unknown after reset");
      if ($isunknown(m_axi_awlock)) $error("m_axi_awlock unknown after reset");
      if ($isunknown(m_axi_awcache)) $error("m_axi_awcache unknown after reset");
      if ($isunknown(m_axi_awprot)) $error("m_axi_awprot unknown after reset");
      if ($isunknown(m_axi_wvalid)) $error("m_axi_wvalid unknown after reset");
      if ($isunknown(m_axi_wdata)) $error("m_axi_wdata unknown after reset");
      if ($isunknown(m_axi_wstrb)) $error("m_axi_wstrb unknown after reset");
      if ($isunknown(m_axi_wlast)) $error("m_axi_wlast unknown after reset");
      if ($isunknown(m_axi_bready)) $error("m_axi_bready unknown after reset");
      if ($isunknown(irq)) $error("irq unknown after reset");
    end
  end

endmodule
