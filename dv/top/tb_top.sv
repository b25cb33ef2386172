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
`include "pho_axi_mem.svh"
`include "pho_link_delay.svh"
`include "pho_top_phy.svh"

// APB host requests, served by the edge process of tb_top
interface pho_apb_request_if (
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
  logic [3:0]  strb;

  // a second transfer, set up follow_gap cycles after the first completes (0: in the cycle right
  // after the completion edge, back to back)
  bit          follow;
  int unsigned follow_gap;
  bit          follow_write;
  logic [15:0] follow_addr;
  logic [31:0] follow_data;
  logic [3:0]  follow_strb;
endinterface

// The handshake waits live in a class because Verilator inlines a module task at every call
// site and keeps a class method as one function. The task is static and takes the interface as
// an argument, because a constructed object would take a seed from the process that builds it
// and shift every test's random draws, and Verilator 5.052 reads a static interface member as null.
class pho_apb_host;
  // places one request once the bus is free, without waiting for it
  static task post(virtual pho_apb_request_if bus, input bit write, input logic [15:0] addr,
                   input logic [31:0] data, input logic [3:0] strb, input bit after_reset);
    while (bus.valid) @(posedge bus.clk);
    bus.write       = write;
    bus.addr        = addr;
    bus.data        = data;
    bus.strb        = strb;
    bus.after_reset = after_reset;
    bus.follow      = 1'b0;
    bus.done        = 1'b0;
    bus.valid       = 1'b1;
  endtask

  static task transfer(virtual pho_apb_request_if bus, input bit write, input logic [15:0] addr,
                       input logic [31:0] data, input logic [3:0] strb, input bit after_reset);
    post(bus, write, addr, data, strb, after_reset);
    wait (bus.done);
  endtask

  // two transfers, the second set up `gap` cycles after the completion edge of the first
  static task transfer_pair(virtual pho_apb_request_if bus, input bit write, input logic [15:0] addr,
                            input logic [31:0] data, input logic [3:0] strb, input bit follow_write,
                            input logic [15:0] follow_addr, input logic [31:0] follow_data,
                            input logic [3:0] follow_strb, input int unsigned gap);
    post(bus, write, addr, data, strb, 1'b0);
    bus.follow       = 1'b1;
    bus.follow_gap   = gap;
    bus.follow_write = follow_write;
    bus.follow_addr  = follow_addr;
    bus.follow_data  = follow_data;
    bus.follow_strb  = follow_strb;
    wait (bus.done);
  endtask
endclass

module tb_top #(
  parameter int unsigned NUM_LANES = 16,
  parameter bit DICT_EN = 1'b1,
  parameter bit CAPTURE_EN = 1'b1
);
  timeunit 1ns;
  timeprecision 100ps;

  import pho_pkg::*;

  localparam int unsigned APB_WAIT_LIMIT = 64;
  localparam int unsigned NEVER = 4 * NUM_LANES - 1;
  localparam logic [63:0] MARKER = 64'hB29C_4D17_E85A_36F1;
  localparam logic [31:0] CMD_ARM = 32'h01;
  localparam logic [31:0] CMD_DISARM = 32'h02;
  localparam logic [31:0] CMD_REARM = 32'h04;
  localparam logic [31:0] CMD_COMMIT = 32'h08;
  localparam logic [31:0] CMD_CLEAR_HITS = 32'h10;
  localparam logic [31:0] CMD_CLEAR_SUPPRESSED = 32'h20;

  // ports
  logic                                     clk;
  logic                                     rst_n;
  logic [NUM_LANES-1:0][WORD_W-1:0]         phy_rx_data;
  logic [NUM_LANES-1:0]                     phy_rx_valid;
  logic [NUM_XTRIG-1:0]                     xtrig_in;
  logic [NUM_TRIG_OUT-1:0]                  trig_valid;
  logic [NUM_TRIG_OUT-1:0][OFFSET_W-1:0]    trig_offset;
  logic [NUM_TRIG_OUT-1:0][TIMESTAMP_W-1:0] trig_timestamp;
  logic [NUM_TRIG_OUT-1:0][GROUP_IDX_W-1:0] trig_group;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic [15:0]                              paddr;
  logic [31:0]                              pwdata;
  logic [3:0]                               pstrb;
  logic [2:0]                               pprot;
  logic [31:0]                              prdata;
  logic                                     pready;
  logic                                     pslverr;
  logic                                     m_axi_awvalid;
  logic                                     m_axi_awready;
  logic [3:0]                               m_axi_awid;
  logic [39:0]                              m_axi_awaddr;
  logic [7:0]                               m_axi_awlen;
  logic [2:0]                               m_axi_awsize;
  logic [1:0]                               m_axi_awburst;
  logic                                     m_axi_awlock;
  logic [3:0]                               m_axi_awcache;
  logic [2:0]                               m_axi_awprot;
  logic                                     m_axi_wvalid;
  logic                                     m_axi_wready;
  logic [127:0]                             m_axi_wdata;
  logic [15:0]                              m_axi_wstrb;
  logic                                     m_axi_wlast;
  logic                                     m_axi_bvalid;
  logic                                     m_axi_bready;
  logic [3:0]                               m_axi_bid;
  logic [1:0]                               m_axi_bresp;
  logic                                     irq;
  logic                                     sync_in;
  logic                                     xlink_tx_valid;
  logic [NUM_TRIG_OUT-1:0]                  xlink_tx_mask;
  logic [LINK_TIME_W-1:0]                   xlink_tx_tag;
  logic [NUM_LINKS-1:0]                     xlink_rx_valid;
  logic [NUM_LINKS-1:0][NUM_TRIG_OUT-1:0]   xlink_rx_mask;
  logic [NUM_LINKS-1:0][LINK_TIME_W-1:0]    xlink_rx_tag;

  pho_trig_top #(
    .NUM_LANES (NUM_LANES),
    .DICT_EN   (DICT_EN),
    .CAPTURE_EN(CAPTURE_EN)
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

  // testbench state
  pho_top_phy      phy;
  pho_ref_top      model;
  longint          edge_count;
  int unsigned     high_run;
  longint          reset_edge;
  longint          cycle_limit;
  string           test_name;
  int unsigned     errors;
  longint unsigned checks;
  int unsigned     triggers_seen;
  int              latency_min;
  int              latency_max;
  int unsigned     xtrig_density[NUM_XTRIG];
  pho_ref_top::trigger_t missed[$];
  pho_ref_top::trigger_t seen[$];
  bit              record_seen;
  int unsigned     reset_count;
  bit              powered;

  // APB monitor results
  longint          apb_setup_edge;
  longint          apb_done_edge;
  logic [31:0]     apb_rdata;
  logic            apb_err;
  int unsigned     apb_waits;
  // the first transfer of a pair, and the first edge at which the host may set up the second
  longint          apb_first_done_edge;
  logic            apb_first_err;
  longint          apb_start_edge;
  longint          last_commit_edge;
  int unsigned     commit_holds;
  bit              apb_trace;
  bit              apb_random_pprot;

  // APB host requests, driven from the edge process
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  apb_phase_e        apb_phase;
  pho_apb_request_if apb_request (.clk(clk));

  // register images kept by the tests
  logic [31:0]     group_word[NUM_GROUPS];
  bit              group_counters;

  // patterns placed in a group's byte stream, checked against the model when their last bit arrives
  typedef struct {
    int unsigned group;
    int unsigned matcher;
    longint      last_ui;
    int unsigned last_byte;
    int unsigned bytes;
    logic [63:0] bits;
    int unsigned offset;
    longint      first_ui;
    longint      first_cycle;
    longint      first_front;
    bit          done;
    longint      cycle;
    bit          over_gap;
  } injection_t;

  injection_t      injections[$];
  int unsigned     injections_checked;
  int unsigned     injections_over_gap;
  int unsigned     deliveries_lost;
  int unsigned     commits_on_group_hits;
  longint          word_cycles[NUM_GROUPS][$];

  // bit errors placed on a lane of a group, checked against the model's error events
  typedef struct {
    int unsigned group;
    int unsigned lane;
    longint      ui;
    int unsigned offset;
    bit          expect_event;
    bit          done;
  } prbs_mark_t;

  prbs_mark_t  prbs_marks[$];
  int unsigned prbs_marks_checked;

  // AXI memory side
  pho_axi_mem  axi_mem;
  longint      axi_edge;
  bit          axi_port_checks;
  int unsigned axi_port_faults;
  int unsigned axi_errors_passed;
  int unsigned captures_checked;

  // lane down flags of each reference cycle
  logic [MAX_LANES-1:0] plan_down_log[longint];

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", edge_count, message);
  endfunction

  function automatic void note_latency(int latency);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endfunction

  `include "tb_top_xlink_ports.svh"

  // Module tasks are inlined by Verilator at every call site, which put every test into one
  // coroutine that took half an hour to verilate, so the stimulus, checks and tests are methods of
  // a class. A new test is a task of a tb_top_*.svh file included here, with a line in run_test.
  // The class holds no process, so monitors and the state they write stay in the module.
  class pho_top_tests;
    `include "tb_top_common.svh"
    `include "tb_top_dict.svh"
    `include "tb_top_capture.svh"
    `include "tb_top_plan.svh"
    `include "tb_top_drop.svh"
    `include "tb_top_tests.svh"
    `include "tb_top_cover_tests.svh"
    `include "tb_top_regress.svh"
    `include "tb_top_status.svh"
    `include "tb_top_relock.svh"
    `include "tb_top_place.svh"
    `include "tb_top_chain.svh"
    `include "tb_top_prbs.svh"
    `include "tb_top_prbs_random.svh"
    `include "tb_top_segment.svh"
    `include "tb_top_capture_derived.svh"
    `include "tb_top_xlink.svh"
    `include "tb_top_latency.svh"
    `include "tb_top_frontier_dict.svh"
    `include "tb_top_frontier_commit.svh"
    `include "tb_top_frontier_realign.svh"
    `include "tb_top_frontier_arm.svh"
  endclass

  pho_top_tests tests;

  // The clock process builds the tests, because an object takes its random seed from the process
  // that builds it, and this one draws nothing.
  initial begin
    tests = new();
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // trigger outputs updated at edge at_edge
  function automatic void check_outputs(longint at_edge);
    pho_ref_top::trigger_t want[NUM_TRIG_OUT];
    bit have[NUM_TRIG_OUT];
    for (int k = 0; k < NUM_TRIG_OUT; k++) have[k] = 1'b0;
    while (model.expected.size() != 0 && model.expected[0].out_edge <= at_edge) begin
      pho_ref_top::trigger_t trigger = model.expected.pop_front();
      if (trigger.out_edge < at_edge) begin
        fail($sformatf("trigger of output %0d for edge %0d was never checked", trigger.out,
                       trigger.out_edge));
        continue;
      end
      if (have[trigger.out]) fail($sformatf("model: two triggers of output %0d at edge %0d",
                                            trigger.out, at_edge));
      have[trigger.out] = 1'b1;
      want[trigger.out] = trigger;
    end

    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      checks++;
      if (have[k] && trig_valid[k]) begin
        if (trig_offset[k] != want[k].offset ||
            trig_timestamp[k] != TIMESTAMP_W'(want[k].timestamp) ||
            trig_group[k] != want[k].group) begin
          fail($sformatf({"trigger %0d of cycle %0d (level %0d): expected offset %0d timestamp %0d ",
                          "group %0d, seen offset %0d timestamp %0d group %0d"}, k, want[k].cycle,
                         want[k].level, want[k].offset, want[k].timestamp, want[k].group,
                         trig_offset[k], trig_timestamp[k], trig_group[k]));
        end else begin
          triggers_seen++;
          note_latency(int'(at_edge - want[k].cycle));
        end
      end else if (have[k]) begin
        fail($sformatf("trigger %0d of cycle %0d (level %0d offset %0d timestamp %0d group %0d) missing at edge %0d",
                       k, want[k].cycle, want[k].level, want[k].offset, want[k].timestamp,
                       want[k].group, at_edge));
        missed.push_back(want[k]);
        if (missed.size() > 32) void'(missed.pop_front());
      end else if (trig_valid[k]) begin
        string where = "no expected trigger nearby";
        foreach (missed[i]) begin
          if (missed[i].out == k && missed[i].offset == trig_offset[k] &&
              TIMESTAMP_W'(missed[i].timestamp) == trig_timestamp[k]) begin
            where = $sformatf("matches cycle %0d at latency %0d", missed[i].cycle,
                              at_edge - missed[i].cycle);
            note_latency(int'(at_edge - missed[i].cycle));
          end
        end
        foreach (model.expected[i]) begin
          if (model.expected[i].out_edge > at_edge + 8) break;
          if (model.expected[i].out == k && model.expected[i].offset == trig_offset[k] &&
              TIMESTAMP_W'(model.expected[i].timestamp) == trig_timestamp[k]) begin
            where = $sformatf("matches cycle %0d at latency %0d", model.expected[i].cycle,
                              at_edge - model.expected[i].cycle);
            note_latency(int'(at_edge - model.expected[i].cycle));
          end
        end
        fail($sformatf("extra trigger %0d at edge %0d offset %0d timestamp %0d group %0d (%s)", k,
                       at_edge, trig_offset[k], trig_timestamp[k], trig_group[k], where));
      end
    end
  endfunction

  // while the internal reset holds
  function automatic void check_reset_outputs();
    checks++;
    if (trig_valid !== '0 || trig_offset !== '0 || trig_timestamp !== '0 || trig_group !== '0) begin
      fail("trigger outputs not 0 in reset");
    end
    if (pready !== 1'b0) fail("pready high in reset");
    if (irq !== 1'b0) fail("irq high in reset");
    if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0) fail("AXI valid high in reset");
  endfunction

  // edge processing: monitors, then the model, then the inputs of the next edge
  always @(posedge clk) begin
    logic [MAX_LANES-1:0][WORD_W-1:0] data;
    logic [MAX_LANES-1:0]             valid;
    logic [NUM_XTRIG-1:0]             xtrig_next;
    bit                               completed;

    edge_count++;
    if (!rst_n || !powered) high_run = 0;
    else if (high_run < 1000) high_run++;

    // the internal reset must end exactly at edge R
    if (powered && (high_run == 2 || high_run == 3)) begin
      checks++;
      if (u_dut.rst_sync_n !== (high_run == 3)) begin
        fail($sformatf("internal reset %0b at edge R%s", u_dut.rst_sync_n,
                       (high_run == 3) ? "+1" : ""));
      end
    end

    if (high_run <= 2) begin
      model.expected.delete();
      if (powered) check_reset_outputs();
      if (powered) check_link_outputs(edge_count - 1, 1'b1);
      if (!rst_n) powered = 1'b1;
    end else begin
      check_outputs(edge_count - 1);
      check_link_outputs(edge_count - 1, 1'b0);
      for (int k = 0; k < NUM_TRIG_OUT; k++) begin
        pho_ref_top::trigger_t pulse;
        if (!record_seen || trig_valid[k] !== 1'b1) continue;
        pulse.out_edge  = edge_count - 1;
        pulse.cycle     = edge_count - 1 - TRIGGER_LATENCY;
        pulse.out       = k;
        pulse.level     = 0;
        pulse.offset    = trig_offset[k];
        pulse.timestamp = trig_timestamp[k];
        pulse.group     = trig_group[k];
        seen.push_back(pulse);
      end
      if (!model.capture.drain_started && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)) begin
        fail("AXI write without a capture");
      end
    end

    // APB completion at this edge
    if (apb_trace && (psel || penable)) begin
      $display("%0d: apb psel %0b %s %04h penable %0b pready %0b pslverr %0b", edge_count, psel,
               pwrite ? "write" : "read", paddr, penable, pready, pslverr);
    end
    completed = 1'b0;
    if (psel && !penable) apb_setup_edge = edge_count;
    if (psel && penable) begin
      if (pready) begin
        completed     = 1'b1;
        apb_rdata     = prdata;
        apb_err       = pslverr;
        apb_done_edge = edge_count;
        apb_waits = 0;
        if (high_run >= 3) begin
          bit     expect_error;
          bit     held;
          longint due;

          // wait states, and the hold behind a commit
          due  = apb_setup_edge + pho_ref_top::ACCESS_CYCLES;
          // a transfer that waited through reset is served as if set up in the cycle after R
          if (apb_setup_edge <= reset_edge) due = reset_edge + 1 + pho_ref_top::ACCESS_CYCLES;
          held = pwrite && model.shadowed(paddr, pwdata) && last_commit_edge >= 0 &&
                 due < last_commit_edge + pho_ref_top::COMMIT_HOLD;
          if (held) due = last_commit_edge + pho_ref_top::COMMIT_HOLD;
          checks++;
          if (edge_count != due) begin
            fail($sformatf("%s of %04h set up at %0d completed at edge %0d, expected %0d",
                           pwrite ? "write" : "read", paddr, apb_setup_edge, edge_count, due));
          end
          if (held) commit_holds++;

          if (pwrite) begin
            expect_error = model.write(paddr, pwdata, pstrb);
            checks++;
            if (expect_error != pslverr) begin
              fail($sformatf("write of %08h to %04h: pslverr %0b, expected %0b", pwdata, paddr,
                             pslverr, expect_error));
            end
            if (!expect_error && paddr == pho_ref_top::REG_CONTROL &&
                pwdata[pho_ref_top::CTRL_COMMIT]) last_commit_edge = edge_count;
          end else begin
            checks++;
            if (pslverr !== (model.access(paddr) == pho_ref_top::ACCESS_NONE)) begin
              fail($sformatf("read of %04h: pslverr %0b", paddr, pslverr));
            end
          end
        end
      end else begin
        apb_waits++;
        if (apb_waits > APB_WAIT_LIMIT && high_run > 2) begin
          $fatal(1, "APB transfer to %04h held for %0d cycles", paddr, apb_waits);
        end
      end
    end

    if (high_run == 2) begin
      reset_edge       = edge_count;
      last_commit_edge = -1;
      phy.restart_record();
      model.reset(edge_count + 1);
    end else if (high_run >= 3) begin
      link_sample();
      model.step(edge_count, xtrig_in);
      check_injections(edge_count);
      prbs_check_marks(edge_count);
      count_commit_hits(edge_count);
    end

    phy.drive_forced(edge_count + 1, high_run >= 2, data, valid);
    phy_rx_data  <= data[NUM_LANES-1:0];
    phy_rx_valid <= valid[NUM_LANES-1:0];
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_next[i] = ($urandom_range(99) < xtrig_density[i]);
    xtrig_in <= xtrig_next;

    // APB host
    if (completed) begin
      if (apb_request.follow) begin
        // the second transfer of a pair may be set up in the cycle after this edge
        apb_first_done_edge  = apb_done_edge;
        apb_first_err        = apb_err;
        apb_start_edge       = edge_count + apb_request.follow_gap;
        apb_request.write    = apb_request.follow_write;
        apb_request.addr     = apb_request.follow_addr;
        apb_request.data     = apb_request.follow_data;
        apb_request.strb     = apb_request.follow_strb;
        apb_request.follow   = 1'b0;
      end else begin
        apb_request.done  = 1'b1;
        apb_request.valid = 1'b0;
      end
      apb_phase         = APB_IDLE;
      psel    <= 1'b0;
      penable <= 1'b0;
    end else if (apb_phase == APB_SETUP) begin
      apb_phase = APB_ACCESS;
      penable <= 1'b1;
    end
    if (apb_phase == APB_IDLE && apb_request.valid && !apb_request.done && edge_count >= apb_start_edge &&
        (!apb_request.after_reset || high_run == 2)) begin
      apb_phase = APB_SETUP;
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= apb_request.write;
      paddr   <= apb_request.addr;
      pwdata  <= apb_request.data;
      pstrb   <= apb_request.strb;
      pprot   <= apb_random_pprot ? 3'($urandom()) : 3'd0;
    end

    if (edge_count > cycle_limit) $fatal(1, "watchdog: test %s still running at edge %0d", test_name,
                                         edge_count);
    if (high_run == 2) reset_count++;
  end

  // tx UI of lane l's copy of aligned bit b of its group, from the PHY record, or -1
  function automatic longint aligned_tx(input int unsigned l, input longint b);
    longint r = model.align.kept_to_received(l, b + model.align.lane_delta[l]);
    if (r < 0 || (r >>> 5) >= longint'(phy.lanes[l].words())) return -1;
    return phy.forced_lanes[l].tx_of(r);
  endfunction

  // window position at which group g delivers lane l's copy of tx UI ui in this cycle, or -1
  function automatic int delivered_position(input int unsigned g, input int unsigned l, input longint ui);
    longint low = model.align.frontier_last[g];
    longint high = model.align.frontier[g];
    longint first;
    longint last;
    if (!model.align.delivers[g] || high <= low) return -1;
    first = aligned_tx(l, low);
    last  = aligned_tx(l, high - 1);
    if (first < 0 || last < 0 || ui < first || ui > last) return -1;
    for (longint b = low; b < high; b++) if (aligned_tx(l, b) == ui) return model.align.position_of(g, b);
    return -1;
  endfunction

  // record word of lane l that holds the latest copy of tx UI ui, or -1
  function automatic int phy_word_of(input int unsigned l, input longint ui);
    longint r = phy.forced_lanes[l].rx_of(ui);
    return (r < 0) ? -1 : int'(r >>> 5);
  endfunction

  // sampling edge of lane l's latest copy of tx UI ui, or -1 while the lane has not sampled it
  function automatic longint phy_lane_sampled(input int unsigned l, input longint ui);
    int w = phy_word_of(l, ui);
    return (w < 0) ? -1 : phy.lanes[l].word_cycle[w];
  endfunction

  // words of lane l sampled at edge t or earlier
  function automatic longint phy_words_by(input int unsigned l, input longint t);
    int low = 0;
    int high = int'(phy.lanes[l].words());
    while (low < high) begin
      int middle = (low + high) / 2;
      if (phy.lanes[l].word_cycle[middle] <= t) low = middle + 1;
      else high = middle;
    end
    return longint'(low);
  endfunction

  // first tx UI that edge t has not sampled on lane l
  function automatic longint phy_lane_front(input int unsigned l, input longint t);
    longint words = phy_words_by(l, t);
    return (words == 0) ? 0 : phy.forced_lanes[l].word_tx_high[words - 1] + 1;
  endfunction

  // the same over lanes first to first + count - 1, 0 for no lanes
  function automatic longint phy_range_front(input int unsigned first, input int unsigned count,
                                             input longint t);
    longint front = 0;
    for (int unsigned l = first; l < first + count; l++) begin
      longint lane_front = phy_lane_front(l, t);
      if (l == first || lane_front < front) front = lane_front;
    end
    return front;
  endfunction

  // latest sampling edge, over lanes first to first + count - 1, of the copies of tx UI ui, or -1
  // while a lane has not sampled it
  function automatic longint phy_range_sampled(input int unsigned first, input int unsigned count,
                                               input longint ui);
    longint latest = -1;
    for (int unsigned l = first; l < first + count; l++) begin
      longint sampled = phy_lane_sampled(l, ui);
      if (sampled < 0) return -1;
      if (sampled > latest) latest = sampled;
    end
    return latest;
  endfunction

  // the same over the lanes of group g as the model holds them
  function automatic longint phy_sampled_edge(input int unsigned g, input longint ui);
    return phy_range_sampled(model.align.cfg[g].first_lane, model.align.cfg[g].lane_count, ui);
  endfunction

  // first tx UI that edge t has not sampled on every lane of group g as the model holds them
  function automatic longint phy_front(input int unsigned g, input longint t);
    return phy_range_front(model.align.cfg[g].first_lane, model.align.cfg[g].lane_count, t);
  endfunction

  // offset of tx UI ui in its ingress word on lane l, whose word boundaries are the aligned ones
  // when l is the reference lane, or -1
  function automatic int phy_word_offset(input int unsigned l, input longint ui);
    longint r = phy.forced_lanes[l].rx_of(ui);
    return (r < 0) ? -1 : int'(r & 31);
  endfunction

  // A bit delivered in cycle t at a window position lies at its offset. Its last sampling edge and
  // the frontier of the PHY records place it there while the group is aligned. A group held lost
  // need not carry the same tx UI on its lanes, so only the copy found on `lane` is known, and it
  // must have been sampled by edge t. Returns whether the group is held lost, whose events the
  // callers must see suppressed.
  function automatic bit check_delivery(input int unsigned g, input int unsigned lane, input longint ui,
                                        input longint t, input int position, input int offset,
                                        input string what);
    checks++;
    if ((int'(model.align.align[g].phase) + position) % 32 != offset) begin
      fail($sformatf("model: group %0d delivers the %s at offset %0d at position %0d of phase %0d", g,
                     what, offset, position, model.align.align[g].phase));
    end
    if (model.align.align[g].lost) begin
      int w = phy_word_of(lane, ui);
      checks++;
      if (w < 0 || phy.lanes[lane].word_cycle[w] > t) begin
        fail($sformatf("model: group %0d, held lost, delivers the %s at UI %0d of lane %0d in cycle %0d before the PHY sends it",
                       g, what, ui, lane, t));
      end
      deliveries_lost++;
      return 1'b1;
    end else begin
      longint sampled = phy_sampled_edge(g, ui);
      longint front = phy_front(g, t);
      checks++;
      if (sampled != t || longint'(position) != 31 - (front - 1 - ui)) begin
        fail($sformatf({"model: group %0d delivers the %s at UI %0d in cycle %0d at position %0d, ",
                        "the PHY samples it last at edge %0d with the frontier at UI %0d"}, g, what, ui, t,
                       position, sampled, front));
      end
      return 1'b0;
    end
  endfunction

  // An injected pattern hits in the reference cycle of its last bit, at the window position of that
  // bit, and a group held lost clears the matcher's hits before the sequencer.
  function automatic void check_injections(longint t);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!model.align.align[g].word_valid) continue;
      if (model.align.align[g].first_word) word_cycles[g].delete();
      word_cycles[g].push_back(t);
      if (word_cycles[g].size() > 8) void'(word_cycles[g].pop_front());
    end
    foreach (injections[i]) begin
      int unsigned g = injections[i].group;
      int unsigned m = injections[i].matcher;
      int unsigned ref_lane = model.align.ref_lane[g];
      int position;
      int offset;
      bit lost;
      if (injections[i].done || !model.align.delivers[g]) continue;
      if (injections[i].first_cycle < 0 && delivered_position(g, ref_lane, injections[i].first_ui) >= 0) begin
        injections[i].first_cycle = t;
        injections[i].first_front = model.align.frontier[g];
      end
      position = delivered_position(g, ref_lane, injections[i].last_ui);
      if (position < 0) continue;
      injections[i].done  = 1'b1;
      injections[i].cycle = t;
      injections_checked++;

      // a cycle between its first and last bit delivered fewer than 32 bits
      if (injections[i].first_cycle >= 0 &&
          model.align.frontier[g] - injections[i].first_front < 32 * (t - injections[i].first_cycle)) begin
        injections[i].over_gap = 1'b1;
        injections_over_gap++;
      end

      offset = phy_word_offset(ref_lane, injections[i].last_ui);
      checks++;
      if (offset != int'(injections[i].offset)) begin
        fail($sformatf("model: group %0d byte end at UI %0d lies at offset %0d, the stream places it at %0d",
                       g, injections[i].last_ui, offset, injections[i].offset));
        continue;
      end
      lost = check_delivery(g, ref_lane, injections[i].last_ui, t, position, offset, "byte end");
      checks++;
      if (lost) begin
        if (model.group.hit[m] != '0) begin
          fail($sformatf("model: group matcher %0d hits %08h in cycle %0d while group %0d is held lost", m,
                         model.group.hit[m], t, g));
        end
      end else if (!model.group.hit_raw[m][position]) begin
        bit valid;
        logic [63:0] seen = model.group.window(g, injections[i].last_byte, injections[i].bytes, valid);
        fail($sformatf({"model: group matcher %0d has no hit at position %0d (offset %0d) of cycle %0d, the ",
                        "window of byte %0d reads %016h (valid %0b) for %016h"}, m, position, offset, t,
                       injections[i].last_byte, seen, valid,
                       injections[i].bits & pho_ref_group::length_mask(8 * injections[i].bytes)));
      end
    end
  endfunction

  // A placed error gives an event of its lane in the reference cycle of its bit, at the window
  // position of that bit, and a group held lost clears the lane's events before the sequencer.
  function automatic void prbs_check_marks(longint t);
    foreach (prbs_marks[i]) begin
      int unsigned g = prbs_marks[i].group;
      int unsigned lane = prbs_marks[i].lane;
      int position;
      int offset;
      bit lost;
      if (prbs_marks[i].done) continue;
      position = delivered_position(g, lane, prbs_marks[i].ui);
      if (position < 0) continue;
      prbs_marks[i].done = 1'b1;
      prbs_marks_checked++;

      offset = phy_word_offset(model.align.ref_lane[g], prbs_marks[i].ui);
      checks++;
      if (offset != int'(prbs_marks[i].offset)) begin
        fail($sformatf("error at UI %0d lies at offset %0d, placed for %0d", prbs_marks[i].ui, offset,
                       prbs_marks[i].offset));
        continue;
      end
      lost = check_delivery(g, lane, prbs_marks[i].ui, t, position, offset, "error");
      checks++;
      if (lost) begin
        if (model.prbs.event_vector[lane] != '0) begin
          fail($sformatf("model: lane %0d error events %08h in cycle %0d while group %0d is held lost", lane,
                         model.prbs.event_vector[lane], t, g));
        end
      end else if (model.prbs.event_vector[lane][position] != prbs_marks[i].expect_event) begin
        fail($sformatf("model: lane %0d error event at position %0d (offset %0d) is %0b, expected %0b", lane,
                       position, offset, model.prbs.event_vector[lane][position], prbs_marks[i].expect_event));
      end
    end
  endfunction

  // commits whose cycle has a group matcher hit under the new setup
  function automatic void count_commit_hits(longint t);
    bit any = 1'b0;
    if (model.commit_log.size() == 0 || model.commit_log[$] != t) return;
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) if (model.group.hit[m] != '0) any = 1'b1;
    if (any) commits_on_group_hits++;
  endfunction

  // AXI memory, reset together with the block
  localparam int unsigned AXI_FAULT_REPORTS = 6;

  initial begin
    axi_mem           = new();
    axi_edge          = 0;
    axi_port_checks   = 1'b0;
    axi_port_faults   = 0;
    axi_errors_passed = 0;
    captures_checked  = 0;
    m_axi_awready     = 1'b0;
    m_axi_wready      = 1'b0;
    m_axi_bvalid      = 1'b0;
    m_axi_bid         = '0;
    m_axi_bresp       = '0;
  end

  // the memory reseeds its own generator from +seed, because verilator shares one stream between
  // processes without a handle and orders the edge processes differently in each build. the
  // handle is taken in a statement, since a declaration's initializer runs before the process.
  initial begin
    process memory_process;
    int unsigned memory_seed;
    memory_process = process::self();
    if (!$value$plusargs("seed=%d", memory_seed)) $fatal(1, "no +seed, so the AXI memory cannot reseed its generator");
    memory_process.srandom(memory_seed ^ 32'h4D45_4D00);
    forever begin
      @(posedge clk);
      axi_edge++;
      if (!rst_n) begin
        axi_mem.reset();
      end else begin
        axi_mem.step(axi_edge, m_axi_awvalid === 1'b1, m_axi_awid, 64'(m_axi_awaddr), m_axi_awlen,
                     m_axi_awsize, m_axi_awburst, m_axi_awlock === 1'b1, m_axi_awcache,
                     m_axi_awprot, m_axi_wvalid === 1'b1, m_axi_wdata, m_axi_wstrb,
                     m_axi_wlast === 1'b1, m_axi_bready === 1'b1);
      end
      m_axi_awready <= axi_mem.awready;
      m_axi_wready  <= axi_mem.wready;
      m_axi_bvalid  <= axi_mem.bvalid;
      m_axi_bid     <= axi_mem.bid;
      m_axi_bresp   <= axi_mem.bresp;
    end
  end

  // responses reach the model between edges, so that no write of the same edge races them
  always @(negedge clk) begin
    if (model != null) begin
      while (axi_errors_passed < axi_mem.error_responses) begin
        model.capture.error_response();
        axi_errors_passed++;
      end
      if (model.capture.state == CAPTURE_DRAINING && axi_mem.done(model.capture.total_bursts())) begin
        model.capture.drain_finished(axi_mem.last_b_edge);
      end
      if (axi_port_checks) check_axi_ports();
    end
  end

  function automatic void axi_fault(input string message);
    axi_port_faults++;
    if (axi_port_faults <= AXI_FAULT_REPORTS) fail(message);
    else errors++;
  endfunction

  // the AXI outputs in reset and in a build without capture, and bready out of reset
  function automatic void check_axi_ports();
    bit idle;
    if (!powered) return;
    // reset asserted at this falling edge: the outputs may change in this time step
    if (!rst_n && high_run >= 2) return;
    idle = m_axi_awvalid === 1'b0 && m_axi_wvalid === 1'b0 && m_axi_bready === 1'b0 &&
           m_axi_awid === '0 && m_axi_awaddr === '0 && m_axi_awlen === '0 && m_axi_awsize === '0 &&
           m_axi_awburst === '0 && m_axi_awlock === 1'b0 && m_axi_awcache === '0 &&
           m_axi_awprot === '0 && m_axi_wdata === '0 && m_axi_wstrb === '0 && m_axi_wlast === 1'b0;
    checks++;
    if (high_run < 2 || !CAPTURE_EN) begin
      if (!idle) begin
        axi_fault($sformatf("AXI outputs not idle (%s): awvalid %0b wvalid %0b bready %0b awaddr %0h wstrb %04h",
                            (high_run < 2) ? "in reset" : "capture not built", m_axi_awvalid,
                            m_axi_wvalid, m_axi_bready, m_axi_awaddr, m_axi_wstrb));
      end
    end else if (high_run >= 3 && m_axi_bready !== 1'b1) begin
      axi_fault("m_axi_bready low out of reset");
    end
  endfunction

  // lane down flags of each reference cycle, once the model has stepped it
  always @(negedge clk) begin
    if (model != null && high_run >= 3) begin
      logic [MAX_LANES-1:0] down;
      for (int l = 0; l < MAX_LANES; l++) down[l] = model.align.lane_down[l];
      plan_down_log[model.cycle] = down;
    end
  end

  initial begin
    errors        = 0;
    checks        = 0;
    triggers_seen = 0;
    latency_min   = 1 << 30;
    latency_max   = -(1 << 30);
    edge_count    = 0;
    high_run      = 0;
    reset_edge    = -1;
    apb_waits     = 0;
    reset_count   = 0;
    apb_phase     = APB_IDLE;
    apb_request.valid = 1'b0;
    apb_request.done  = 1'b0;
    apb_request.follow = 1'b0;
    apb_start_edge    = 0;
    last_commit_edge = -1;
    commit_holds  = 0;
    record_seen   = 1'b0;
    rst_n         = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    phy_rx_data   = '0;
    phy_rx_valid  = '0;
    xtrig_in      = '0;
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_density[i] = 0;
    for (int g = 0; g < NUM_GROUPS; g++) group_word[g] = '0;
    group_counters      = 1'b0;
    injections_checked  = 0;
    injections_over_gap = 0;
    deliveries_lost     = 0;
    prbs_marks_checked  = 0;
    commits_on_group_hits = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 40000;
    apb_trace = $test$plusargs("apb_trace");
    apb_random_pprot = 1'b0;
    phy   = new();
    model = new(phy, NUM_LANES);
    model.set_build(DICT_EN, CAPTURE_EN);
    model.align.verbose = $test$plusargs("align_trace");

    // reset falls just after time 0, so that random start values meet a falling edge
    // A flop whose reset net starts low sees no falling edge and takes its reset
    // only at the first clock edge, so the checkers wait for that edge.
    powered = 1'b0;
    $assertoff(0, u_dut);
    #0.5 rst_n = 1'b0;
    @(negedge clk);
    $asserton(0, u_dut);
    begin
      process test_process;
      int unsigned test_seed;
      bit found;
      // the tests draw from their own generator too, so that the edge processes cannot shift them
      test_process = process::self();
      if (!$value$plusargs("seed=%d", test_seed)) $fatal(1, "no +seed, so the test cannot reseed its generator");
      test_process.srandom(test_seed);
      tests.run_drop_test(test_name, found);
      if (!found) tests.run_test(test_name);
    end

    if (errors == 0 && checks != 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end


  // verilator coverage_on
  `include "tb_top_cover.svh"
  // verilator coverage_off
endmodule

// the 4-lane build under the same testbench
module tb_top_lanes4;
  timeunit 1ns;
  timeprecision 100ps;

  tb_top #(
    .NUM_LANES(4)
  ) u_bench ();
endmodule

// the trigger-only build under the same testbench
module tb_top_trig_only;
  timeunit 1ns;
  timeprecision 100ps;

  tb_top #(
    .DICT_EN   (1'b0),
    .CAPTURE_EN(1'b0)
  ) u_bench ();
endmodule
