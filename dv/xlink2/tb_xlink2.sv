// verilator coverage_off
`include "pho_phy_lane.svh"
`include "pho_ref_align.svh"
`include "pho_ref_seq.svh"
`include "pho_ref_match.svh"
`include "pho_ref_group.svh"
`include "pho_ref_dict.svh"
`include "pho_ref_capture.svh"
`include "pho_ref_prbs.svh"
`include "pho_ref_xlink.svh"
`include "pho_ref_top.svh"
`include "pho_link_delay.svh"
`include "pho_top_phy.svh"

interface xlink2_apb_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 100ps;

  bit          valid;
  bit          done;
  bit          after_reset;
  bit          write;
  logic [15:0] addr;
  logic [31:0] data;
endinterface

// static and taking the interface as an argument, as the host of tb_top does
class xlink2_apb_host;
  static task transfer(virtual xlink2_apb_if bus, input bit write, input logic [15:0] addr,
                       input logic [31:0] data, input bit after_reset);
    while (bus.valid) @(posedge bus.clk);
    bus.write       = write;
    bus.addr        = addr;
    bus.data        = data;
    bus.after_reset = after_reset;
    bus.done        = 1'b0;
    bus.valid       = 1'b1;
    wait (bus.done);
  endtask
endclass

// Two 4-lane instances without dictionary or capture, each with its own reference model, linked
// both ways through delay models. Node 0 sends to receive link 1 of node 1 and node 1 to receive
// link 1 of node 0. Each node samples the shared sync pulse a number of edges after it is sent.
module tb_xlink2;
  timeunit 1ns;
  timeprecision 100ps;

  import pho_pkg::*;

  localparam int unsigned NODES = 2;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned PEER_LINK = 1;
  localparam int unsigned SKEW_MAX = 7;
  localparam int unsigned APB_WAIT_LIMIT = 64;
  localparam logic [63:0] MARKER = 64'hB29C_4D17_E85A_36F1;

  logic                                          clk;
  logic [NODES-1:0]                              rst_n;
  logic [NUM_LANES-1:0][WORD_W-1:0]              phy_rx_data[NODES];
  logic [NUM_LANES-1:0]                          phy_rx_valid[NODES];
  logic [NUM_XTRIG-1:0]                          xtrig_in[NODES];
  logic [NUM_TRIG_OUT-1:0]                       trig_valid[NODES];
  logic [NUM_TRIG_OUT-1:0][OFFSET_W-1:0]         trig_offset[NODES];
  logic [NUM_TRIG_OUT-1:0][TIMESTAMP_W-1:0]      trig_timestamp[NODES];
  logic [NUM_TRIG_OUT-1:0][GROUP_IDX_W-1:0]      trig_group[NODES];
  logic [NODES-1:0]                              psel;
  logic [NODES-1:0]                              penable;
  logic [NODES-1:0]                              pwrite;
  logic [15:0]                                   paddr[NODES];
  logic [31:0]                                   pwdata[NODES];
  logic [31:0]                                   prdata[NODES];
  logic [NODES-1:0]                              pready;
  logic [NODES-1:0]                              pslverr;
  logic [NODES-1:0]                              irq;
  logic [NODES-1:0]                              m_axi_awvalid;
  logic [NODES-1:0]                              m_axi_wvalid;
  logic [NODES-1:0]                              m_axi_bready;
  logic [NODES-1:0]                              sync_in;
  logic [NODES-1:0]                              xlink_tx_valid;
  logic [NUM_TRIG_OUT-1:0]                       xlink_tx_mask[NODES];
  logic [LINK_TIME_W-1:0]                        xlink_tx_tag[NODES];
  logic [NUM_LINKS-1:0]                          xlink_rx_valid[NODES];
  logic [NUM_LINKS-1:0][NUM_TRIG_OUT-1:0]        xlink_rx_mask[NODES];
  logic [NUM_LINKS-1:0][LINK_TIME_W-1:0]         xlink_rx_tag[NODES];

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic [3:0]   m_axi_awid;
    logic [39:0]  m_axi_awaddr;
    logic [7:0]   m_axi_awlen;
    logic [2:0]   m_axi_awsize;
    logic [1:0]   m_axi_awburst;
    logic         m_axi_awlock;
    logic [3:0]   m_axi_awcache;
    logic [2:0]   m_axi_awprot;
    logic [127:0] m_axi_wdata;
    logic [15:0]  m_axi_wstrb;
    logic         m_axi_wlast;

    pho_trig_top #(
      .NUM_LANES (NUM_LANES),
      .DICT_EN   (1'b0),
      .CAPTURE_EN(1'b0)
    ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n[n]),
      .phy_rx_data   (phy_rx_data[n]),
      .phy_rx_valid  (phy_rx_valid[n]),
      .xtrig_in      (xtrig_in[n]),
      .trig_valid    (trig_valid[n]),
      .trig_offset   (trig_offset[n]),
      .trig_timestamp(trig_timestamp[n]),
      .trig_group    (trig_group[n]),
      .psel          (psel[n]),
      .penable       (penable[n]),
      .pwrite        (pwrite[n]),
      .paddr         (paddr[n]),
      .pwdata        (pwdata[n]),
      .pstrb         (4'hF),
      .pprot         (3'd0),
      .prdata        (prdata[n]),
      .pready        (pready[n]),
      .pslverr       (pslverr[n]),
      .m_axi_awvalid (m_axi_awvalid[n]),
      .m_axi_awready (1'b0),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid[n]),
      .m_axi_wready  (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready[n]),
      .m_axi_bid     (4'd0),
      .m_axi_bresp   (2'd0),
      .irq           (irq[n]),
      .sync_in       (sync_in[n]),
      .xlink_tx_valid(xlink_tx_valid[n]),
      .xlink_tx_mask (xlink_tx_mask[n]),
      .xlink_tx_tag  (xlink_tx_tag[n]),
      .xlink_rx_valid(xlink_rx_valid[n]),
      .xlink_rx_mask (xlink_rx_mask[n]),
      .xlink_rx_tag  (xlink_rx_tag[n])
    );
  end

  // testbench state, one entry a node
  pho_top_phy      phy[NODES];
  pho_ref_top      model[NODES];
  longint          edge_count;
  int unsigned     high_run[NODES];
  bit              powered[NODES];
  longint          reset_edge[NODES];
  int unsigned     reset_count[NODES];
  int unsigned     xtrig_density[NODES][NUM_XTRIG];
  pho_ref_top::trigger_t seen[NODES][$];
  longint          cycle_limit;
  string           test_name;
  int unsigned     errors;
  longint unsigned checks;
  int unsigned     triggers_seen[NODES];
  int              latency_min;
  int              latency_max;
  int unsigned     tx_checked[NODES];
  int unsigned     first_access_checked;

  // APB hosts and monitors
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  xlink2_apb_if     apb_node0 (.clk(clk));
  xlink2_apb_if     apb_node1 (.clk(clk));
  virtual xlink2_apb_if apb_bus[NODES];
  apb_phase_e       apb_phase[NODES];
  longint           apb_setup_edge[NODES];
  longint           apb_done_edge[NODES];
  logic [31:0]      apb_rdata[NODES];
  logic             apb_err[NODES];
  int unsigned      apb_waits[NODES];

  // links both ways and the sync distribution
  pho_link_delay    link_delay[NODES];
  logic [NODES-1:0]                   link_direct;
  logic [NODES-1:0]                   link_valid_driven;
  logic [NODES-1:0][NUM_TRIG_OUT-1:0] link_mask_driven;
  logic [NODES-1:0][LINK_TIME_W-1:0]  link_tag_driven;
  longint           link_edge;
  bit               sync_level;
  logic [SKEW_MAX:0] sync_history;
  int unsigned      sync_skew[NODES];

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", edge_count, message);
  endfunction

  function automatic void note_latency(int latency);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endfunction

  // the sender of node n's receive link is the other node, whose link_delay[1 - n] feeds it
  for (genvar n = 0; n < NODES; n++) begin : g_link
    logic                    peer_valid;
    logic [NUM_TRIG_OUT-1:0] peer_mask;
    logic [LINK_TIME_W-1:0]  peer_tag;
    assign peer_valid        = link_direct[1-n] ? xlink_tx_valid[1-n] : link_valid_driven[1-n];
    assign peer_mask         = link_direct[1-n] ? xlink_tx_mask[1-n] : link_mask_driven[1-n];
    assign peer_tag          = link_direct[1-n] ? xlink_tx_tag[1-n] : link_tag_driven[1-n];
    assign xlink_rx_valid[n] = NUM_LINKS'(peer_valid) << PEER_LINK;
    assign xlink_rx_mask[n]  = (NUM_LINKS * NUM_TRIG_OUT)'(peer_mask) << (PEER_LINK * NUM_TRIG_OUT);
    assign xlink_rx_tag[n]   = (NUM_LINKS * LINK_TIME_W)'(peer_tag) << (PEER_LINK * LINK_TIME_W);
    assign sync_in[n]        = (sync_skew[n] == 0) ? sync_level : sync_history[sync_skew[n]-1];
  end

  class xlink2_tests;
    `include "tb_xlink2_tests.svh"
  endclass

  xlink2_tests tests;

  initial begin
    tests = new();
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // trigger outputs of node n updated at edge at_edge
  function automatic void check_outputs(int unsigned n, longint at_edge);
    pho_ref_top::trigger_t want[NUM_TRIG_OUT];
    bit have[NUM_TRIG_OUT];
    for (int k = 0; k < NUM_TRIG_OUT; k++) have[k] = 1'b0;
    while (model[n].expected.size() != 0 && model[n].expected[0].out_edge <= at_edge) begin
      pho_ref_top::trigger_t trigger = model[n].expected.pop_front();
      if (trigger.out_edge < at_edge) begin
        fail($sformatf("node %0d: trigger of output %0d for edge %0d was never checked", n, trigger.out,
                       trigger.out_edge));
        continue;
      end
      have[trigger.out] = 1'b1;
      want[trigger.out] = trigger;
    end
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      checks++;
      if (have[k] && trig_valid[n][k]) begin
        if (trig_offset[n][k] != want[k].offset || trig_timestamp[n][k] != TIMESTAMP_W'(want[k].timestamp) ||
            trig_group[n][k] != want[k].group) begin
          fail($sformatf("node %0d trigger %0d of cycle %0d: expected offset %0d timestamp %0d group %0d, seen %0d %0d %0d",
                         n, k, want[k].cycle, want[k].offset, want[k].timestamp, want[k].group, trig_offset[n][k],
                         trig_timestamp[n][k], trig_group[n][k]));
        end else begin
          triggers_seen[n]++;
          note_latency(int'(at_edge - want[k].cycle));
        end
      end else if (have[k]) begin
        fail($sformatf("node %0d: trigger %0d of cycle %0d (level %0d) missing at edge %0d", n, k, want[k].cycle,
                       want[k].level, at_edge));
      end else if (trig_valid[n][k]) begin
        fail($sformatf("node %0d: extra trigger %0d at edge %0d", n, k, at_edge));
      end
      if (trig_valid[n][k] === 1'b1) begin
        pho_ref_top::trigger_t pulse;
        pulse.out_edge  = at_edge;
        pulse.cycle     = at_edge - TRIGGER_LATENCY;
        pulse.out       = k;
        pulse.level     = 0;
        pulse.offset    = trig_offset[n][k];
        pulse.timestamp = trig_timestamp[n][k];
        pulse.group     = trig_group[n][k];
        seen[n].push_back(pulse);
      end
    end
  endfunction

  // link outputs of node n registered at edge at_edge
  function automatic void check_link_outputs(int unsigned n, longint at_edge, bit in_reset);
    bit          want_valid = in_reset ? 1'b0 : model[n].link_tx_valid;
    logic [3:0]  want_mask = in_reset ? '0 : model[n].link_tx_mask;
    logic [7:0]  want_tag = in_reset ? '0 : model[n].link_tx_tag;
    if (!in_reset && model[n].cycle != at_edge) return;
    checks++;
    tx_checked[n]++;
    if (xlink_tx_valid[n] !== want_valid || xlink_tx_mask[n] !== want_mask || xlink_tx_tag[n] !== want_tag) begin
      fail($sformatf("node %0d link message of edge %0d: valid %b mask %b tag %0d, expected %0b %b %0d%s", n, at_edge,
                     xlink_tx_valid[n], xlink_tx_mask[n], xlink_tx_tag[n], want_valid, want_mask, want_tag,
                     in_reset ? " in reset" : ""));
    end
  endfunction

  function automatic void check_reset_outputs(int unsigned n);
    checks++;
    if (trig_valid[n] !== '0 || trig_offset[n] !== '0 || trig_timestamp[n] !== '0 || trig_group[n] !== '0) begin
      fail($sformatf("node %0d trigger outputs not 0 in reset", n));
    end
    if (pready[n] !== 1'b0) fail($sformatf("node %0d pready high in reset", n));
    if (irq[n] !== 1'b0) fail($sformatf("node %0d irq high in reset", n));
    if (m_axi_awvalid[n] !== 1'b0 || m_axi_wvalid[n] !== 1'b0) fail($sformatf("node %0d AXI valid high in reset", n));
  endfunction

  // APB completion at this edge; writes reach the model before its step
  function automatic bit apb_monitor(int unsigned n);
    if (!(psel[n] && penable[n])) return 1'b0;
    if (!pready[n]) begin
      apb_waits[n]++;
      if (apb_waits[n] > APB_WAIT_LIMIT && high_run[n] > 2) $fatal(1, "node %0d APB transfer held for %0d cycles", n, apb_waits[n]);
      return 1'b0;
    end
    apb_rdata[n]     = prdata[n];
    apb_err[n]       = pslverr[n];
    apb_done_edge[n] = edge_count;
    apb_waits[n]     = 0;
    if (high_run[n] >= 3) begin
      longint due = apb_setup_edge[n] + pho_ref_top::ACCESS_CYCLES;
      if (apb_setup_edge[n] <= reset_edge[n]) due = reset_edge[n] + 1 + pho_ref_top::ACCESS_CYCLES;
      if (apb_setup_edge[n] == reset_edge[n] + 1) first_access_checked++;
      checks++;
      if (!pwrite[n] || !model[n].shadowed(paddr[n], pwdata[n])) begin
        if (edge_count != due) fail($sformatf("node %0d %s of %04h set up at %0d completed at %0d, expected %0d", n,
                                              pwrite[n] ? "write" : "read", paddr[n], apb_setup_edge[n], edge_count, due));
      end
      if (pwrite[n]) begin
        bit expect_error = model[n].write(paddr[n], pwdata[n], 4'hF);
        checks++;
        if (expect_error != pslverr[n]) begin
          fail($sformatf("node %0d write of %08h to %04h: pslverr %0b, expected %0b", n, pwdata[n], paddr[n], pslverr[n],
                         expect_error));
        end
      end else begin
        checks++;
        if (pslverr[n] !== (model[n].access(paddr[n]) == pho_ref_top::ACCESS_NONE)) begin
          fail($sformatf("node %0d read of %04h: pslverr %0b", n, paddr[n], pslverr[n]));
        end
      end
    end
    return 1'b1;
  endfunction

  // edge processing of node n: monitors, then the model, then the inputs of the next edge
  function automatic void node_edge(int unsigned n);
    logic [MAX_LANES-1:0][WORD_W-1:0] data;
    logic [MAX_LANES-1:0]             valid;
    logic [NUM_XTRIG-1:0]             xtrig_next;
    bit                               completed;

    if (!rst_n[n] || !powered[n]) high_run[n] = 0;
    else if (high_run[n] < 1000) high_run[n]++;

    if (high_run[n] <= 2) begin
      model[n].expected.delete();
      if (powered[n]) begin
        check_reset_outputs(n);
        check_link_outputs(n, edge_count - 1, 1'b1);
      end
      if (!rst_n[n]) powered[n] = 1'b1;
    end else begin
      check_outputs(n, edge_count - 1);
      check_link_outputs(n, edge_count - 1, 1'b0);
    end

    if (psel[n] && !penable[n]) apb_setup_edge[n] = edge_count;
    completed = apb_monitor(n);

    if (high_run[n] == 2) begin
      reset_edge[n] = edge_count;
      phy[n].restart_record();
      model[n].reset(edge_count + 1);
      reset_count[n]++;
    end else if (high_run[n] >= 3) begin
      model[n].link_sync_in  = sync_in[n];
      model[n].link_rx_valid = xlink_rx_valid[n];
      model[n].link_rx_mask  = xlink_rx_mask[n];
      model[n].link_rx_tag   = xlink_rx_tag[n];
      model[n].step(edge_count, xtrig_in[n]);
    end

    phy[n].drive_forced(edge_count + 1, high_run[n] >= 2, data, valid);
    phy_rx_data[n]  <= data[NUM_LANES-1:0];
    phy_rx_valid[n] <= valid[NUM_LANES-1:0];
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_next[i] = ($urandom_range(99) < xtrig_density[n][i]);
    xtrig_in[n] <= xtrig_next;

    // APB host
    if (completed) begin
      apb_bus[n].done  = 1'b1;
      apb_bus[n].valid = 1'b0;
      apb_phase[n]     = APB_IDLE;
      psel[n]    <= 1'b0;
      penable[n] <= 1'b0;
    end else if (apb_phase[n] == APB_SETUP) begin
      apb_phase[n] = APB_ACCESS;
      penable[n] <= 1'b1;
    end
    if (apb_phase[n] == APB_IDLE && apb_bus[n].valid && !apb_bus[n].done &&
        (!apb_bus[n].after_reset || high_run[n] == 2)) begin
      apb_phase[n] = APB_SETUP;
      psel[n]    <= 1'b1;
      penable[n] <= 1'b0;
      pwrite[n]  <= apb_bus[n].write;
      paddr[n]   <= apb_bus[n].addr;
      pwdata[n]  <= apb_bus[n].data;
    end
  endfunction

  always @(posedge clk) begin
    edge_count++;
    for (int n = 0; n < NODES; n++) node_edge(n);
    if (edge_count > cycle_limit) $fatal(1, "watchdog: test %s still running at edge %0d", test_name, edge_count);
  end

  // links and the sync line, drawing from their own generator and written as whole packed values
  // as in tb_top
  initial begin
    process                  link_process;
    int unsigned             link_seed;
    logic [NODES-1:0]                   direct_next;
    logic [NODES-1:0]                   valid_next;
    logic [NODES-1:0][NUM_TRIG_OUT-1:0] mask_next;
    logic [NODES-1:0][LINK_TIME_W-1:0]  tag_next;
    logic [NUM_TRIG_OUT-1:0] predicted;
    link_process = process::self();
    if (!$value$plusargs("seed=%d", link_seed)) $fatal(1, "no +seed, so the link delays cannot reseed their generator");
    link_process.srandom(link_seed ^ 32'h4C49_4E4B);
    forever begin
      @(posedge clk);
      link_edge++;
      sync_history <= {sync_history[SKEW_MAX-1:0], sync_level};
      for (int n = 0; n < NODES; n++) begin
        predicted = model[n].outputs_at(link_edge);
        link_delay[n].step(link_edge, xlink_tx_valid[n] === 1'b1, xlink_tx_mask[n], xlink_tx_tag[n], predicted);
        direct_next[n] = link_delay[n].direct;
        valid_next[n]  = link_delay[n].rx_valid;
        mask_next[n]   = link_delay[n].rx_mask;
        tag_next[n]    = link_delay[n].rx_tag;
      end
      link_direct       <= direct_next;
      link_valid_driven <= valid_next;
      link_mask_driven  <= mask_next;
      link_tag_driven   <= tag_next;
    end
  end

  initial begin
    errors        = 0;
    checks        = 0;
    latency_min   = 1 << 30;
    latency_max   = -(1 << 30);
    edge_count    = 0;
    link_edge     = 0;
    sync_level    = 1'b0;
    sync_history  = '0;
    link_direct       = '0;
    link_valid_driven = '0;
    link_mask_driven  = '0;
    link_tag_driven   = '0;
    first_access_checked = 0;
    apb_bus[0]    = apb_node0;
    apb_bus[1]    = apb_node1;
    for (int n = 0; n < NODES; n++) begin
      high_run[n]        = 0;
      powered[n]         = 1'b0;
      reset_edge[n]      = -1;
      reset_count[n]     = 0;
      triggers_seen[n]   = 0;
      tx_checked[n]      = 0;
      apb_phase[n]       = APB_IDLE;
      apb_waits[n]       = 0;
      apb_bus[n].valid   = 1'b0;
      apb_bus[n].done    = 1'b0;
      psel[n]            = 1'b0;
      penable[n]         = 1'b0;
      pwrite[n]          = 1'b0;
      paddr[n]           = '0;
      pwdata[n]          = '0;
      phy_rx_data[n]     = '0;
      phy_rx_valid[n]    = '0;
      xtrig_in[n]        = '0;
      sync_skew[n]       = 0;
      link_delay[n]      = new(1, 1);
      for (int i = 0; i < NUM_XTRIG; i++) xtrig_density[n][i] = 0;
      phy[n]   = new();
      model[n] = new(phy[n], NUM_LANES);
      model[n].set_build(1'b0, 1'b0);
    end
    rst_n = '1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "xlink2_skew";
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 40000;

    #0.5 rst_n = '0;
    @(negedge clk);
    begin
      process test_process;
      int unsigned test_seed;
      test_process = process::self();
      if (!$value$plusargs("seed=%d", test_seed)) $fatal(1, "no +seed, so the test cannot reseed its generator");
      test_process.srandom(test_seed);
      tests.run_test(test_name);
    end

    if (errors == 0 && checks != 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
