// verilator coverage_off
`include "pho_phy_lane.svh"
`include "pho_ref_align.svh"
`include "pho_ref_seq.svh"
`include "pho_ref_match.svh"
`include "pho_ref_group.svh"
`include "pho_ref_dict.svh"
`include "pho_ref_capture.svh"
`include "pho_ref_top.svh"
`include "pho_axi_mem.svh"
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
endinterface

// The handshake waits live in a class because Verilator inlines a module task at every call
// site and keeps a class method as one function. The task is static and takes the interface as
// an argument, because a constructed object would take a seed from the process that builds it
// and shift every test's random draws, and Verilator 5.052 reads a static interface member as null.
class pho_apb_host;
  static task transfer(virtual pho_apb_request_if bus, input bit write, input logic [15:0] addr,
                       input logic [31:0] data, input logic [3:0] strb, input bit after_reset);
    while (bus.valid) @(posedge bus.clk);
    bus.write       = write;
    bus.addr        = addr;
    bus.data        = data;
    bus.strb        = strb;
    bus.after_reset = after_reset;
    bus.done        = 1'b0;
    bus.valid       = 1'b1;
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
  localparam int unsigned NEVER = 63;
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

  // patterns placed in a group's byte stream, checked against the model when their word arrives
  typedef struct {
    int unsigned group;
    int unsigned matcher;
    longint      last_ui;
    int unsigned last_byte;
    int unsigned bytes;
    logic [63:0] bits;
    int unsigned offset;
    int unsigned words;
    bit          done;
    longint      cycle;
    bit          over_gap;
  } injection_t;

  injection_t      injections[$];
  int unsigned     injections_checked;
  int unsigned     injections_over_gap;
  int unsigned     commits_on_group_hits;
  longint          word_cycles[NUM_GROUPS][$];

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", edge_count, message);
  endfunction

  function automatic void note_latency(int latency);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endfunction

  // clock
  initial begin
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
      if (!rst_n) powered = 1'b1;
    end else begin
      check_outputs(edge_count - 1);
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
      model.step(edge_count, xtrig_in);
      check_injections(edge_count);
      count_commit_hits(edge_count);
    end

    phy.drive_forced(edge_count + 1, high_run >= 2, data, valid);
    phy_rx_data  <= data[NUM_LANES-1:0];
    phy_rx_valid <= valid[NUM_LANES-1:0];
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_next[i] = ($urandom_range(99) < xtrig_density[i]);
    xtrig_in <= xtrig_next;

    // APB host
    if (completed) begin
      apb_request.done  = 1'b1;
      apb_request.valid = 1'b0;
      apb_phase         = APB_IDLE;
      psel    <= 1'b0;
      penable <= 1'b0;
    end else if (apb_phase == APB_SETUP) begin
      apb_phase = APB_ACCESS;
      penable <= 1'b1;
    end
    if (apb_phase == APB_IDLE && apb_request.valid && !apb_request.done &&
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

  // APB host, one request at a time
  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                              output longint setup_edge, output longint done_edge,
                              input bit after_reset = 1'b0);
    pho_apb_host::transfer(apb_request, write, addr, data, strb, after_reset);
    rdata      = apb_rdata;
    err        = apb_err;
    setup_edge = apb_setup_edge;
    done_edge  = apb_done_edge;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    longint setup_edge;
    longint done_edge;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err, setup_edge, done_edge);
  endtask

  task automatic write_timed(input logic [15:0] addr, input logic [31:0] data,
                             output longint done_edge);
    logic [31:0] rdata;
    logic err;
    longint setup_edge;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err, setup_edge, done_edge);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data, output longint setup_edge,
                          output longint done_edge);
    logic err;
    apb_transfer(1'b0, addr, '0, 4'h0, data, err, setup_edge, done_edge);
    checks++;
    if (err !== 1'b0) fail($sformatf("read of %04h answered with pslverr", addr));
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic command(input logic [31:0] bits);
    write_reg(pho_ref_top::REG_CONTROL, bits);
  endtask

  // reset, released at a falling edge so that edge R is known
  task automatic apply_reset(input int unsigned cycles);
    int unsigned count;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    count = reset_count;
    rst_n = 1'b1;
    wait (reset_count != count);
  endtask

  task automatic check_id();
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(pho_ref_top::REG_ID, data, setup_edge, done_edge);
    checks++;
    if (data !== pho_ref_top::ID_VALUE) fail($sformatf("ID reads %08h", data));
  endtask

  // PHY setup, at time 0 for the skews to hold
  function automatic void phy_group(input int unsigned first, input int unsigned count,
                                    input int unsigned skews[], input int unsigned rate,
                                    input int unsigned jitter, input longint marker_start,
                                    input int unsigned period_words);
    for (int unsigned i = 0; i < count; i++) phy.lanes[first + i].skew_ui = skews[i];
    phy.set_domain(first, count, first, rate, jitter);
    phy.set_marker(first, count, MARKER, 64, period_words, marker_start);
  endfunction

  // register setup
  task automatic set_lane(input int unsigned lane, input bit invert, input bit msb_first,
                          input int unsigned down_limit);
    phy.lanes[lane].invert    = invert;
    phy.lanes[lane].msb_first = msb_first;
    write_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * lane),
              pho_ref_top::pack_lane(invert, msb_first, down_limit));
  endtask

  task automatic set_group(input int unsigned g, input int unsigned first, input int unsigned count,
                           input int unsigned marker_len, input int unsigned period,
                           input bit auto_realign);
    logic [15:0] base = 16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g);
    group_word[g] = pho_ref_top::pack_group(1'b0, auto_realign, first, count, marker_len);
    write_reg(base, group_word[g]);
    write_reg(base + 16'h04, MARKER[31:0]);
    write_reg(base + 16'h08, MARKER[63:32]);
    write_reg(base + 16'h0C, 32'hFFFF_FFFF);
    write_reg(base + 16'h10, 32'hFFFF_FFFF);
    write_reg(base + 16'h14, period);
  endtask

  task automatic enable_group(input int unsigned g, input bit enable);
    group_word[g][0] = enable;
    write_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g), group_word[g]);
  endtask

  task automatic realign_group(input int unsigned g);
    write_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h20), 32'h1);
  endtask

  task automatic set_matcher(input int unsigned m, input logic [63:0] pattern, input logic [63:0] mask,
                             input int unsigned length, input bit not_equal);
    logic [15:0] base = 16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * m);
    write_reg(base, pattern[31:0]);
    write_reg(base + 16'h04, pattern[63:32]);
    write_reg(base + 16'h08, mask[31:0]);
    write_reg(base + 16'h0C, mask[63:32]);
    write_reg(base + 16'h10, pho_ref_top::pack_match(length, not_equal));
  endtask

  function automatic logic [31:0] select_lane(input int unsigned m);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_LANE_MATCH;
    selector.index = 6'(m);
    return pho_ref_top::pack_selector(selector);
  endfunction

  function automatic logic [31:0] select_xtrig(input int unsigned i);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_XTRIG;
    selector.index = 6'(i);
    return pho_ref_top::pack_selector(selector);
  endfunction

  task automatic set_level(input int unsigned level, input logic [31:0] select[4],
                           input logic [15:0] truth, input int unsigned count,
                           input int unsigned min_distance, input int unsigned max_distance,
                           input int unsigned timeout, input int unsigned restart_level,
                           input int unsigned distance_group);
    logic [15:0] base = 16'(pho_ref_top::REG_LEVEL_BASE + pho_ref_top::LEVEL_STRIDE * level);
    for (int s = 0; s < 4; s++) write_reg(base + 16'(4 * s), select[s]);
    write_reg(base + 16'h10, {16'd0, truth});
    write_reg(base + 16'h14, count);
    write_reg(base + 16'h18, min_distance);
    write_reg(base + 16'h1C, max_distance);
    write_reg(base + 16'h20, timeout);
    write_reg(base + 16'h24, pho_ref_top::pack_level(restart_level, distance_group));
  endtask

  task automatic set_simple_level(input int unsigned level, input int unsigned m,
                                  input int unsigned count, input int unsigned min_distance,
                                  input int unsigned max_distance, input int unsigned restart_level,
                                  input int unsigned distance_group);
    logic [31:0] select[4];
    select[0] = select_lane(m);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(level, select, 16'hAAAA, count, min_distance, max_distance, 0, restart_level,
              distance_group);
  endtask

  task automatic set_seq(input int unsigned final_level, input bit continuous);
    write_reg(pho_ref_top::REG_SEQ_CONFIG, pho_ref_top::pack_seq(final_level, continuous));
  endtask

  task automatic set_trig(input int unsigned k, input bit enable, input int unsigned level);
    write_reg(16'(pho_ref_top::REG_TRIG_BASE + 4 * k), pho_ref_top::pack_trig(enable, level));
  endtask

  task automatic set_xtrig(input int unsigned i, input bit enable, input bit invert,
                           input bit edge_detect);
    write_reg(16'(pho_ref_top::REG_XTRIG_BASE + 4 * i),
              pho_ref_top::pack_xtrig(enable, invert, edge_detect));
  endtask

  task automatic wait_locked(input int unsigned g, input int unsigned limit);
    int unsigned waited = 0;
    while (model.align.state[g] != ALIGN_LOCKED) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("group %0d not locked after %0d cycles", g, limit));
        return;
      end
    end
  endtask

  // a pattern on the lanes of a locked group, its last bit at an aligned offset
  function automatic longint inject(input int unsigned g, input int unsigned lane,
                                    input int unsigned lanes, input logic [63:0] bits,
                                    input int unsigned length, input int unsigned end_offset,
                                    input int unsigned tail = 0);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned count = model.align.cfg[g].lane_count;
    longint last_ui = phy.future_ui(first, count, model.align.byte_phase[g], end_offset,
                                    96 + length, length, 1 + tail);
    phy.force_range(lane, lanes, last_ui - (length - 1), bits, length);
    return last_ui;
  endfunction

  // group matchers and their selectors
  task automatic set_group_matcher(input int unsigned m, input logic [63:0] pattern,
                                   input logic [63:0] mask, input int unsigned length,
                                   input bit not_equal, input int unsigned g);
    logic [15:0] base = 16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m);
    write_reg(base, pattern[31:0]);
    write_reg(base + 16'h04, pattern[63:32]);
    write_reg(base + 16'h08, mask[31:0]);
    write_reg(base + 16'h0C, mask[63:32]);
    write_reg(base + 16'h10, pho_ref_group::pack_config(length, not_equal, g));
  endtask

  function automatic logic [31:0] select_group(input int unsigned m);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_GROUP_MATCH;
    selector.index = 6'(m);
    return pho_ref_top::pack_selector(selector);
  endfunction

  // tx UI of the last bit of byte s of a group's stream, counting from byte 0 of
  // the word whose byte 0 ends at tx UI zero_ui
  function automatic longint stream_byte_ui(input int unsigned g, input int s, input longint zero_ui,
                                            output int unsigned lane);
    int unsigned count = model.align.cfg[g].lane_count;
    int word = (s >= 0) ? s / int'(4 * count) : -((-s + int'(4 * count) - 1) / int'(4 * count));
    int index = s - word * int'(4 * count);
    lane = model.align.cfg[g].first_lane + index % count;
    return zero_ui + 32 * longint'(word) + 8 * longint'(index / int'(count));
  endfunction

  // places `bytes` bytes of `bits` (earliest in bit 0) in the stream of group g so
  // that the last one is byte `last_byte` of a future word, and returns the tx UI
  // of byte 0 of that word; with matcher below 8 the model must show its hit there
  function automatic longint inject_stream(input int unsigned g, input logic [63:0] bits,
                                           input int unsigned bytes, input int unsigned last_byte,
                                           input int matcher = -1, input int unsigned ahead = 160);
    int unsigned count = model.align.cfg[g].lane_count;
    int unsigned phase = model.align.byte_phase[g];
    int unsigned first = model.align.cfg[g].first_lane;
    longint zero_ui;
    longint last_ui = 0;
    bit taken = 1'b1;

    // the next word whose bytes are free of earlier injections
    for (int unsigned tries = 0; taken && tries < 64; tries++) begin
      zero_ui = phy.future_ui(first, count, phase, (phase + 7) % 8, ahead + 32 * tries, 96, 40);
      taken = 1'b0;
      for (int unsigned b = 0; b < bytes; b++) begin
        int unsigned lane;
        longint end_ui = stream_byte_ui(g, int'(last_byte) - int'(bytes) + 1 + int'(b), zero_ui, lane);
        for (int k = 0; k < 8; k++) if (phy.forced_lanes[lane].is_forced(end_ui - k)) taken = 1'b1;
      end
    end
    for (int unsigned b = 0; b < bytes; b++) begin
      int unsigned lane;
      longint end_ui = stream_byte_ui(g, int'(last_byte) - int'(bytes) + 1 + int'(b), zero_ui, lane);
      phy.forced_lanes[lane].force_bits(end_ui - 7, 64'(bits[8 * b +: 8]), 8);
      last_ui = end_ui;
    end
    if (matcher >= 0) begin
      injection_t record;
      record.group    = g;
      record.matcher  = matcher;
      record.last_ui   = last_ui;
      record.last_byte = last_byte;
      record.bytes     = bytes;
      record.bits      = bits;
      record.offset   = (phase + 7) % 8 + 8 * (last_byte / count);
      record.words    = (bytes + (4 * count - 1 - last_byte) + 4 * count - 1) / (4 * count);
      record.done     = 1'b0;
      record.cycle    = -1;
      record.over_gap = 1'b0;
      injections.push_back(record);
    end
    return zero_ui;
  endfunction

  // an injected pattern hits in the model at the offset of its last byte, in the
  // word that carries that UI on the reference lane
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
      longint n;
      longint base;
      if (injections[i].done || !model.align.align[g].word_valid) continue;
      n = model.align.word_index[g];
      base = phy.lanes[model.align.ref_lane[g]].word_tx_first[n];
      if (injections[i].last_ui < base || injections[i].last_ui > base + 31) continue;
      injections[i].done  = 1'b1;
      injections[i].cycle = t;
      injections_checked++;
      if (word_cycles[g].size() >= injections[i].words &&
          t - word_cycles[g][word_cycles[g].size() - injections[i].words] >= injections[i].words) begin
        injections[i].over_gap = 1'b1;
        injections_over_gap++;
      end
      checks++;
      if (injections[i].last_ui - base != injections[i].offset) begin
        fail($sformatf("model: group %0d byte end at UI %0d lies at offset %0d, the stream places it at %0d",
                       g, injections[i].last_ui, injections[i].last_ui - base, injections[i].offset));
      end else if (!model.group.hit_raw[m][injections[i].offset]) begin
        bit valid;
        logic [63:0] seen = model.group.window(g, injections[i].last_byte, injections[i].bytes, valid);
        fail($sformatf({"model: group matcher %0d has no hit at offset %0d of cycle %0d, the window of ",
                        "byte %0d reads %016h (valid %0b) for %016h"}, m, injections[i].offset, t,
                       injections[i].last_byte, seen, valid, injections[i].bits & pho_ref_group::length_mask(8 * injections[i].bytes)));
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

  task automatic check_injections_done(input int unsigned min_checked);
    int unsigned open = 0;
    foreach (injections[i]) if (!injections[i].done) open++;
    checks++;
    if (injections_checked < min_checked) begin
      fail($sformatf("only %0d of %0d injected patterns reached the model (%0d wanted)",
                     injections_checked, injections.size(), min_checked));
    end
    $display("%0d injected patterns checked, %0d spanning a group gap, %0d not delivered",
             injections_checked, injections_over_gap, open);
  endtask

  // hit and suppressed counters against the model, within the read window
  task automatic check_counters(input string when);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    for (int m = 0; m < 4 * NUM_LANES; m++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * m + 'h14), data,
               setup_edge, done_edge);
      low  = model.hit_count_at(m, setup_edge - 12);
      high = model.hit_count_at(m, done_edge - 12);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: hit counter %0d reads %0d, model %0d to %0d", when, m, data, low, high));
      end
    end
    for (int m = 0; m < NUM_GROUP_MATCHERS && group_counters; m++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m + pho_ref_group::REG_HIT_COUNT),
               data, setup_edge, done_edge);
      low  = model.group.hit_count_at(m, setup_edge - 12);
      high = model.group.hit_count_at(m, done_edge - 12);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: group matcher hit counter %0d reads %0d, model %0d to %0d", when, m, data,
                       low, high));
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h24), data,
               setup_edge, done_edge);
      low  = model.suppressed_count_at(g, setup_edge - 12);
      high = model.suppressed_count_at(g, done_edge - 12);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: suppressed counter %0d reads %0d, model %0d to %0d", when, g, data, low, high));
      end
    end
  endtask

  // end of test: drain, counters, skews, summary
  task automatic final_checks(input int unsigned min_triggers);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    wait_cycles(40);

    // alignment status while the traffic runs
    for (int g = 0; g < NUM_GROUPS; g++) begin
      bit found = 1'b0;
      read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h18), data,
               setup_edge, done_edge);
      for (longint c = setup_edge - 16; c <= done_edge; c++) begin
        pho_align_state_e state;
        int unsigned ref_lane;
        int unsigned phase;
        model.status_at(g, c, state, ref_lane, phase);
        if (data[1:0] == state && (state != ALIGN_LOCKED ||
                                   (data[12:8] == phase && data[19:16] == ref_lane))) found = 1'b1;
      end
      checks++;
      if (!found) begin
        fail($sformatf("group %0d status reads state %0d phase %0d reference lane %0d, model %0s phase %0d lane %0d",
                       g, data[1:0], data[12:8], data[19:16], model.align.state[g].name(),
                       model.align.byte_phase[g], model.align.ref_lane[g]));
      end
    end

    check_counters("running");

    // counters read exactly once no group delivers words
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_word[g][0] = 1'b0;
      write_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g), group_word[g]);
    end
    wait_cycles(24);

    check_counters("stopped");

    for (int l = 0; l < NUM_LANES; l++) begin
      bit found = 1'b0;
      int seen;
      read_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * l + 'h4), data,
               setup_edge, done_edge);
      seen = pho_ref_top::lane_skew_field(data);
      for (longint c = setup_edge - 16; c <= done_edge; c++) begin
        if (model.skew_at(l, c) == seen) found = 1'b1;
      end
      checks++;
      if (!found) begin
        fail($sformatf("lane %0d skew reads %0d, model %0d", l, seen, model.skew_at(l, done_edge)));
      end
    end

    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[0] != model.seq.armed || (model.seq.armed && data[1] != model.seq.stopped)) begin
      fail($sformatf("status reads armed %0b stopped %0b, model %0b %0b", data[0], data[1],
                     model.seq.armed, model.seq.stopped));
    end
    if (model.seq.armed) begin
      bit found = 1'b0;
      for (longint c = setup_edge - 24; c <= done_edge; c++) begin
        if (model.level_at(c) == data[10:8]) found = 1'b1;
      end
      checks++;
      if (!found) fail($sformatf("status reads level %0d, model %0d", data[10:8], model.level_at(done_edge)));
    end

    wait_cycles(2);
    checks++;
    if (model.expected.size() != 0 && model.expected[0].out_edge < edge_count - 1) begin
      fail("expected triggers left unchecked");
    end
    if (model.model_errors != 0) fail($sformatf("%0d model consistency errors", model.model_errors));
    if (triggers_seen < min_triggers) begin
      fail($sformatf("only %0d triggers seen, the test needs %0d", triggers_seen, min_triggers));
    end
    if (triggers_seen != 0 && (latency_min != int'(TRIGGER_LATENCY) ||
                               latency_max != int'(TRIGGER_LATENCY))) begin
      fail($sformatf("trigger latency from %0d to %0d", latency_min, latency_max));
    end
    $display("%s: %0d triggers, latency %0d to %0d, %0d completions, %0d commits, %0d checks, %0d errors",
             test_name, triggers_seen, latency_min, latency_max, model.completion_log.size(),
             model.commit_log.size(), checks, errors);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      $display("  group %0d: %0d locks, %0d losses, %0d errors, %0d words, %0d suppressed",
               g, model.align.lock_count[g], model.align.loss_count[g], model.align.error_count[g],
               model.align.word_count[g], model.suppressed_count[g]);
    end
  endtask

  `include "tb_top_dict.svh"
  `include "tb_top_capture.svh"
  `include "tb_top_plan.svh"
  `include "tb_top_drop.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_cover_tests.svh"
  `include "tb_top_regress.svh"
  `include "tb_top_status.svh"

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
      bit found;
      run_drop_test(test_name, found);
      if (!found) run_test(test_name);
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
