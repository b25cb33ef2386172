`include "pho_phy_lane.svh"
`include "pho_ref_align.svh"
`include "pho_ref_capture.svh"

module tb_capture #(
    parameter int unsigned NUM_LANES = 16
);
  timeunit 1ns; timeprecision 100ps;

  import pho_pkg::*;

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ID_W = 4;
  localparam int unsigned LANES_PER_BEAT = 4;
  localparam int unsigned LANE_BEATS = (NUM_LANES + LANES_PER_BEAT - 1) / LANES_PER_BEAT;
  localparam int unsigned RECORD_BEATS = LANE_BEATS + 1;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned RING = 32;
  localparam int unsigned RESPONSE_LATENCY = 288;
  localparam int unsigned RESPONSE_SPREAD = 24;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned STATUS_LAG = 5;
  localparam int unsigned DRAIN_LIMIT = 400000;
  localparam longint unsigned WATCHDOG_CYCLES = 3000000;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam real RATE_TARGET = 0.90;
  localparam int unsigned COMMAND_SPACING = 4;

  typedef struct packed {
    logic [63:0]                cycle;
    logic [NUM_LANES-1:0]       lane_valid;
    logic [NUM_LANES-1:0][31:0] data;
    logic [NUM_GROUPS-1:0]      group_valid;
    logic [NUM_GROUPS-1:0]      group_first;
    logic [NUM_GROUPS-1:0]      group_lost;
  } entry_t;

  typedef struct packed {
    logic [63:0] addr;
    logic [7:0]  len;
  } burst_t;

  typedef struct packed {
    longint     due;
    logic [1:0] resp;
  } response_t;

  // design ports
  logic                                 clk = 1'b0;
  logic                                 rst_n;
  pho_capture_cfg_t                     cfg;
  pho_ctrl_t                            ctrl_s0;
  pho_aligned_word_t   [ NUM_LANES-1:0] word_s3;
  pho_group_align_t    [NUM_GROUPS-1:0] align_s3;
  logic                                 trigger_s16;
  pho_level_report_t                    report_s16;
  pho_capture_status_t                  status;
  logic                                 awvalid;
  logic                                 awready;
  logic                [      ID_W-1:0] awid;
  logic                [    ADDR_W-1:0] awaddr;
  logic                [           7:0] awlen;
  logic                [           2:0] awsize;
  logic                [           1:0] awburst;
  logic                                 awlock;
  logic                [           3:0] awcache;
  logic                [           2:0] awprot;
  logic                                 wvalid;
  logic                                 wready;
  logic                [         127:0] wdata;
  logic                [          15:0] wstrb;
  logic                                 wlast;
  logic                                 bvalid;
  logic                                 bready;
  logic                [      ID_W-1:0] bid;
  logic                [           1:0] bresp;

  always #1 clk = ~clk;

  pho_capture_top #(
      .NUM_LANES     (NUM_LANES),
      .AXI_ADDR_WIDTH(ADDR_W),
      .AXI_ID_WIDTH  (ID_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_capture_cfg       (cfg),
      .regs_capture_ctrl_s0   (ctrl_s0),
      .deskew_capture_word_s3 (word_s3),
      .deskew_capture_align_s3(align_s3),
      .seq_capture_trigger_s16(trigger_s16),
      .seq_capture_report_s16 (report_s16),
      .capture_regs_status    (status),
      .m_axi_awvalid          (awvalid),
      .m_axi_awready          (awready),
      .m_axi_awid             (awid),
      .m_axi_awaddr           (awaddr),
      .m_axi_awlen            (awlen),
      .m_axi_awsize           (awsize),
      .m_axi_awburst          (awburst),
      .m_axi_awlock           (awlock),
      .m_axi_awcache          (awcache),
      .m_axi_awprot           (awprot),
      .m_axi_wvalid           (wvalid),
      .m_axi_wready           (wready),
      .m_axi_wdata            (wdata),
      .m_axi_wstrb            (wstrb),
      .m_axi_wlast            (wlast),
      .m_axi_bvalid           (bvalid),
      .m_axi_bready           (bready),
      .m_axi_bid              (bid),
      .m_axi_bresp            (bresp)
  );

  // bookkeeping
  string                                    test_name;
  int unsigned                              errors;
  int unsigned                              checks;
  longint                                   edge_count;
  int unsigned                              drains_checked;

  // stimulus settings
  int unsigned                              deliver_percent;
  int unsigned                              first_percent;
  int unsigned                              lost_percent;
  int unsigned                              aw_ready_percent;
  int unsigned                              w_ready_percent;
  int unsigned                              error_percent;
  int unsigned                              spurious_permille;
  int unsigned                              beyond_percent;
  bit                                       check_rate;
  real                                      worst_rate;
  real                                      last_rate;

  // lane ranges of the groups
  int unsigned                              group_first_lane  [NUM_GROUPS];
  int unsigned                              group_lanes       [NUM_GROUPS];
  int                                       lane_group        [ NUM_LANES];

  // commands of the next reference cycle
  bit                                       arm_now;
  bit                                       rearm_now;
  bit                                       disarm_now;
  bit                                       trigger_now;
  bit                                       beyond_now;
  bit                                       armed;
  longint                                   last_command;

  // stimulus rings, indexed by reference cycle
  entry_t                                   ring_entry        [      RING];
  logic               [NUM_LANES-1:0][31:0] ring_noise        [      RING];
  bit                                       ring_trigger      [      RING];
  pho_capture_state_e                       ring_state        [      RING];
  bit                                       ring_skipped      [      RING];

  // reference model of the capture
  pho_capture_state_e                       model_state;
  longint                                   model_state_since;
  bit                                       model_skipped;
  int unsigned                              arms_skipped;
  longint                                   model_ta;
  int unsigned                              model_depth;
  longint                                   model_base;
  bit                                       model_triggered;
  int unsigned                              model_trigger_pos;
  entry_t                                   model_list        [         $];
  longint                                   model_entries;

  // segment model, run in every test, which gives the expected drain in segment mode
  pho_ref_capture                           capture_model;
  bit                                       segment_mode;
  bit                                       segmented;
  int unsigned                              model_drains;
  pho_level_report_t                        ring_report       [      RING];
  int unsigned                              row_index;
  int unsigned                              row_index_age;
  logic               [SEGMENT_IDX_W-1:0]   index_sampled;
  longint                                   index_since;
  int unsigned                              segment_done_seen;
  int unsigned                              rows_checked;
  int unsigned                              order_checked;

  // expected drain
  bit                                       expect_valid;
  entry_t                                   expect_records    [         $];
  int unsigned                              expect_marker;
  int unsigned                              expect_count;
  longint                                   expect_ta;
  longint                                   expect_base;
  longint                                   expect_end_cycle;
  bit                                       drain_seen;
  longint                                   drained_markers   [         $];

  // host memory and AXI slave
  logic               [        127:0]       host_memory       [longint];
  burst_t                                   aw_queue          [         $];
  int unsigned                              w_beat;
  response_t                                b_queue           [         $];
  int unsigned                              outstanding_model;
  bit                                       b_spurious;
  int unsigned                              errors_expected;
  int unsigned                              error_pulses;
  bit                                       done_pulse;
  int unsigned                              done_count_status;
  int unsigned                              done_error_status;
  int unsigned                              aw_bursts;
  bit                                       aw_waiting;
  logic               [    ADDR_W-1:0]       aw_last_addr;
  logic               [           7:0]       aw_last_len;

  // drain rate
  bit                                       measuring;
  longint                                   ready_cycles;
  longint                                   accepted_beats;
  longint                                   ready_at_last_b;
  longint                                   beats_at_last_b;
  longint                                   w_bubbles;
  longint                                   last_bubbles;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", edge_count, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  always @(posedge clk) edge_count <= edge_count + 1;

  // burst fields against the drain of the model, at each address handshake
  function automatic void check_burst();
    int unsigned total_beats;
    int unsigned left;
    logic [ADDR_W-1:0] want_addr;
    logic [7:0] want_len;
    check(expect_valid, $sformatf("burst at 0x%0h without a finished capture in the model", awaddr));
    total_beats = expect_count * RECORD_BEATS;
    left = (total_beats > AXI_BURST_BEATS * aw_bursts) ? total_beats - AXI_BURST_BEATS * aw_bursts : 0;
    want_addr = ADDR_W'(expect_base + longint'(aw_bursts) * AXI_BURST_BEATS * BEAT_BYTES);
    want_len = 8'(((left < AXI_BURST_BEATS) ? left : AXI_BURST_BEATS) - 1);
    check(left != 0, $sformatf("burst %0d beyond the %0d beats of the drain", aw_bursts, total_beats));
    check(awaddr == want_addr && awlen == want_len, $sformatf(
          "burst %0d at 0x%0h len %0d, expected 0x%0h len %0d", aw_bursts, awaddr, awlen, want_addr,
          want_len));
    check(awid == '0 && awsize == 3'd4 && awburst == 2'd1 && !awlock && awcache == 4'b0011 &&
              awprot == 3'd0, $sformatf(
          "burst %0d: id %0d size %0d burst %0d lock %0b cache %04b prot %03b", aw_bursts, awid,
          awsize, awburst, awlock, awcache, awprot));
    check(64'(awaddr) % 4096 + BEAT_BYTES * (64'(awlen) + 1) <= 4096, $sformatf(
          "burst %0d at 0x%0h of %0d beats crosses a 4 KB boundary", aw_bursts, awaddr, awlen + 1));
    aw_bursts++;
  endfunction

  // AXI memory
  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_waiting) begin
        check(awvalid && awaddr == aw_last_addr && awlen == aw_last_len,
              "awvalid dropped or the address changed before its handshake");
      end
      aw_waiting   = awvalid && !awready;
      aw_last_addr = awaddr;
      aw_last_len  = awlen;
      if (awvalid && awready) begin
        check_burst();
        aw_queue.push_back('{addr: 64'(awaddr), len: awlen});
        outstanding_model++;
        check(outstanding_model <= AXI_MAX_OUTSTANDING, $sformatf(
              "%0d bursts outstanding", outstanding_model));
        if (expect_valid && !measuring) begin
          measuring = 1'b1;
          ready_cycles = 0;
          accepted_beats = 0;
          w_bubbles = 0;
        end
      end
      if (measuring) begin
        if (wready) ready_cycles++;
        if (wready && !wvalid && accepted_beats != 0 && accepted_beats < expect_count * RECORD_BEATS) w_bubbles++;
        if (wvalid && wready) accepted_beats++;
      end
      // a beat may come with its burst's address handshake, never before it
      if (wvalid) begin
        check(aw_queue.size() != 0, "write beat presented before its burst's address handshake");
        check(wstrb == '1, $sformatf("write strobes %04h", wstrb));
      end
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          fail("write beat without an accepted burst address");
        end else begin
          longint address;
          address = longint'(aw_queue[0].addr) + longint'(w_beat) * BEAT_BYTES;
          if (host_memory.exists(address)) fail($sformatf("second write to 0x%0h", address));
          host_memory[address] = wdata;
          if (w_beat == int'(aw_queue[0].len)) begin
            check(wlast, "wlast missing on the last beat of a burst");
            schedule_response();
            void'(aw_queue.pop_front());
            w_beat = 0;
          end else begin
            check(!wlast, "wlast before the last beat of a burst");
            w_beat++;
          end
        end
      end
      if (bvalid && bready) begin
        if (!b_spurious) begin
          outstanding_model--;
          if (bresp[1]) errors_expected++;
          ready_at_last_b = ready_cycles;
          beats_at_last_b = accepted_beats;
        end
      end
      if (status.drain_error) error_pulses++;
      if (status.drain_done) begin
        done_pulse = 1'b1;
        done_count_status = int'(status.count);
        done_error_status = int'(status.error_count);
      end
      if (status.state == CAPTURE_DRAINING) begin
        if (!expect_valid) fail("drain without a finished capture in the model");
        drain_seen = 1'b1;
      end
    end
  end

  function automatic void schedule_response();
    response_t response;
    longint due;
    due = edge_count + RESPONSE_LATENCY - RESPONSE_SPREAD / 2 + $urandom_range(RESPONSE_SPREAD);
    if (b_queue.size() != 0 && b_queue[$].due >= due) due = b_queue[$].due + 1;
    response.due  = due;
    response.resp = RESP_OKAY;
    if ($urandom_range(99) < error_percent)
      response.resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    b_queue.push_back(response);
  endfunction

  always @(negedge clk) begin
    awready <= ($urandom_range(99) < aw_ready_percent);
    wready  <= ($urandom_range(99) < w_ready_percent);
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= '0;
    end else if (!bvalid || bready) begin
      bvalid <= 1'b0;
      b_spurious = 1'b0;
      if (b_queue.size() != 0 && b_queue[0].due <= edge_count) begin
        bvalid <= 1'b1;
        bid    <= '0;
        bresp  <= b_queue[0].resp;
        void'(b_queue.pop_front());
      end else if ($urandom_range(999) < spurious_permille) begin
        // no burst of ID 0 is open from the design's view, or the ID is foreign
        b_spurious = 1'b1;
        bvalid <= 1'b1;
        bid <= (outstanding_model == 0) ? ID_W'($urandom_range(
            (1 << ID_W) - 1
        )) : ID_W'($urandom_range(
            (1 << ID_W) - 1, 1
        ));
        bresp <= 2'($urandom_range(3));
      end
    end
  end

  // stimulus of one reference cycle
  function automatic entry_t make_entry(longint cycle);
    entry_t entry;
    entry = '0;
    entry.cycle = cycle;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (group_lanes[group] != 0 && $urandom_range(99) < deliver_percent) begin
        entry.group_valid[group] = 1'b1;
        entry.group_first[group] = ($urandom_range(99) < first_percent);
      end
      entry.group_lost[group] = ($urandom_range(99) < lost_percent);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_group[lane] >= 0 && entry.group_valid[lane_group[lane]]) begin
        entry.lane_valid[lane] = 1'b1;
        entry.data[lane] = $urandom;
      end
    end
    return entry;
  endfunction

  function automatic void set_model_state(pho_capture_state_e state);
    if (state != model_state) begin
      model_state = state;
      model_state_since = edge_count;
    end
  endfunction

  // the capture at reference-cycle level
  function automatic void model_cycle(longint cycle, entry_t entry, bit trigger, bit beyond);
    if (segment_mode) begin
      follow_segment_model(cycle, entry);
      return;
    end
    // a capture that ended before the arm drains, and the arm starts none
    if ((arm_now || rearm_now) && model_state == CAPTURE_DRAINING) begin
      model_skipped = 1'b1;
      arms_skipped++;
    end else if (arm_now || rearm_now) begin
      model_skipped = 1'b0;
      model_ta = cycle;
      model_depth = int'(cfg.pretrigger_depth);
      model_base = longint'(cfg.dma_base[ADDR_W-1:0]);
      model_triggered = 1'b0;
      model_list.delete();
      set_model_state(cfg.enable ? CAPTURE_RUNNING : CAPTURE_IDLE);
    end
    if (disarm_now && model_state == CAPTURE_RUNNING) set_model_state(CAPTURE_IDLE);
    if (model_state != CAPTURE_RUNNING) return;
    // a trigger beyond the word of its distance group takes the first entry after this cycle
    if (trigger && !beyond && !model_triggered) begin
      model_triggered   = 1'b1;
      model_trigger_pos = model_list.size();
    end
    if (entry.group_valid != '0) model_write(cycle, entry);
    if (trigger && beyond && !model_triggered && model_state == CAPTURE_RUNNING) begin
      model_triggered   = 1'b1;
      model_trigger_pos = model_list.size();
    end
  endfunction

  function automatic void model_write(longint cycle, entry_t entry);
    model_list.push_back(entry);
    model_entries++;
    if (!model_triggered && model_list.size() > CAPTURE_ENTRIES) void'(model_list.pop_front());
    if (model_triggered &&
        model_list.size() - model_trigger_pos == CAPTURE_ENTRIES - model_depth) begin
      int unsigned held;
      held = (model_trigger_pos < model_depth) ? model_trigger_pos : model_depth;
      expect_records.delete();
      for (int unsigned k = model_trigger_pos - held; k < model_list.size(); k++) begin
        expect_records.push_back(model_list[k]);
      end
      expect_marker = held;
      expect_count = held + CAPTURE_ENTRIES - model_depth;
      expect_ta = model_ta;
      expect_base = model_base;
      expect_end_cycle = cycle;
      expect_valid = 1'b1;
      aw_bursts = 0;
      drain_seen = 1'b0;
      measuring = 1'b0;
      errors_expected = 0;
      error_pulses = 0;
      done_pulse = 1'b0;
      set_model_state(CAPTURE_DRAINING);
    end
  endfunction

  // completion report of the final level; beyond_word needs a word of the distance group in
  // the trigger's own cycle
  function automatic pho_level_report_t make_report(bit trigger, entry_t entry, bit beyond);
    pho_level_report_t report;
    int unsigned       delivered[$];
    report = '0;
    if (!trigger) return report;
    report.complete  = 1'b1;
    report.offset    = OFFSET_W'($urandom);
    report.group     = GROUP_IDX_W'($urandom);
    report.timestamp = {$urandom, $urandom};
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (entry.group_valid[group]) delivered.push_back(group);
    end
    if (beyond && delivered.size() != 0) begin
      report.beyond_word = 1'b1;
      report.group = GROUP_IDX_W'(delivered[$urandom_range(delivered.size() - 1)]);
    end
    return report;
  endfunction

  function automatic pho_ref_capture::entry_t model_entry(entry_t entry);
    pho_ref_capture::entry_t converted;
    converted.data        = '0;
    converted.lane_valid  = '0;
    converted.group_valid = entry.group_valid;
    converted.group_first = entry.group_first;
    converted.group_lost  = entry.group_lost;
    converted.trigger     = 1'b0;
    converted.cycle       = entry.cycle;
    converted.index       = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      converted.lane_valid[lane] = entry.lane_valid[lane];
      converted.data[lane]       = entry.data[lane];
    end
    return converted;
  endfunction

  function automatic entry_t bench_entry(pho_ref_capture::entry_t held);
    entry_t entry;
    entry = '0;
    entry.cycle       = held.cycle;
    entry.group_valid = held.group_valid;
    entry.group_first = held.group_first;
    entry.group_lost  = held.group_lost;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      entry.lane_valid[lane] = held.lane_valid[lane];
      entry.data[lane]       = held.data[lane];
    end
    return entry;
  endfunction

  // the settings as the capture would read them at an arm of this cycle
  function automatic void step_segment_model(longint cycle, entry_t entry, pho_level_report_t report);
    capture_model.enable        = cfg.enable;
    capture_model.depth         = int'(cfg.pretrigger_depth);
    capture_model.dma_base      = 64'(cfg.dma_base[ADDR_W-1:0]);
    capture_model.segment_count = 1 << cfg.segment_shift;
    capture_model.step_entry(cycle, entry.group_valid != '0, model_entry(entry), arm_now, rearm_now,
                             disarm_now, report);
    if (!segment_mode) begin
      model_drains = capture_model.captures_ended;
      return;
    end
    if (capture_model.model_errors != 0) $fatal(1, "segment model error");
  endfunction

  // state, skip flag and drain of the reference cycle from the segment model
  function automatic void follow_segment_model(longint cycle, entry_t entry);
    model_skipped = capture_model.status_log[$].skipped;
    arms_skipped  = capture_model.arms_skipped;
    model_ta      = capture_model.arm_cycle;
    model_depth   = capture_model.active_depth;
    model_triggered = capture_model.triggered;
    if (capture_model.state == CAPTURE_RUNNING && entry.group_valid != '0) model_entries++;
    if (capture_model.captures_ended != model_drains) begin
      model_drains = capture_model.captures_ended;
      expect_records.delete();
      foreach (capture_model.held[k]) expect_records.push_back(bench_entry(capture_model.held[k]));
      expect_marker = 0;
      expect_count = capture_model.count;
      expect_ta = capture_model.image_arm_cycle;
      expect_base = longint'(capture_model.image_base[ADDR_W-1:0]);
      expect_end_cycle = cycle;
      expect_valid = 1'b1;
      aw_bursts = 0;
      drain_seen = 1'b0;
      measuring = 1'b0;
      errors_expected = 0;
      error_pulses = 0;
      done_pulse = 1'b0;
    end
    set_model_state(capture_model.state);
  endfunction

  // row index as the design sampled it, because a test that sets the settings between edges
  // changes it too
  always @(posedge clk) begin
    if (cfg.segment_index != index_sampled) index_since = edge_count + 1;
    index_sampled = cfg.segment_index;
  end

  // a new row index every few cycles, most often one of a stored row
  function automatic void drive_row_index();
    row_index_age++;
    if (row_index_age >= 4) begin
      row_index_age = 0;
      if ($urandom_range(3) != 0 && capture_model.rows.size() != 0) row_index = $urandom_range(capture_model.rows.size() - 1);
      else row_index = $urandom_range(pho_ref_capture::SEGMENTS_MAX - 1);
    end
    cfg.segment_index = SEGMENT_IDX_W'(row_index);
  endfunction

  // segment status after edge c
  function automatic void check_segment_status(longint cycle);
    pho_ref_capture::segment_row_t row;
    pho_ref_capture::segment_row_t earlier;
    bit present;
    bit earlier_present;
    bit stable;
    check(status.segments_ended == SEGMENT_COUNT_W'(capture_model.segments_ended_at(cycle)), $sformatf(
          "segments_ended %0d at edge %0d, model %0d", status.segments_ended, cycle,
          capture_model.segments_ended_at(cycle)));
    check(status.not_captured == COUNTER_W'(capture_model.not_captured_at(cycle)), $sformatf(
          "triggers not captured %0d at edge %0d, model %0d", status.not_captured, cycle,
          capture_model.not_captured_at(cycle)));
    check(status.segment_done == capture_model.segment_done_in(cycle), $sformatf(
          "segment_done %0b at edge %0d, model %0b", status.segment_done, cycle,
          capture_model.segment_done_in(cycle)));
    if (status.segment_done) segment_done_seen++;

    // the row is compared once its index and its value have held for three cycles, so that
    // the selection may take up to that many cycles
    if (index_sampled != SEGMENT_IDX_W'(row_index) || cycle < index_since + 3) return;
    row = capture_model.row_at(cycle, row_index, present);
    stable = 1'b1;
    for (int back = 1; back <= 3; back++) begin
      earlier = capture_model.row_at(cycle - back, row_index, earlier_present);
      if (earlier_present != present || present && earlier != row) stable = 1'b0;
    end
    if (!stable) return;
    rows_checked++;
    if (!present) begin
      check(status.row == '0, $sformatf("row %0d reads %0h before its segment ended", row_index, status.row));
      return;
    end
    check(status.row.entries_held == CAPTURE_COUNT_W'(row.entries) &&
              status.row.oldest_entry == CAPTURE_IDX_W'(row.oldest) && status.row.offset == row.offset &&
              status.row.group == row.group && status.row.timestamp == row.timestamp, $sformatf(
          "row %0d: %0d entries from %0d, offset %0d group %0d timestamp %0h; model %0d from %0d, %0d %0d %0h",
          row_index, status.row.entries_held, status.row.oldest_entry, status.row.offset, status.row.group,
          status.row.timestamp, row.entries, row.oldest, row.offset, row.group, row.timestamp));
  endfunction

  // drained records against a walk of the table rows in RAM order, kept apart from the model's
  // lists. Segment s is read from its oldest entry for its count within s E to s E + E - 1, and
  // its marker lies E - D records before its last.
  function automatic void check_drain_order();
    int unsigned span;
    int unsigned depth;
    int unsigned record;
    int unsigned mismatches;
    span = capture_model.shown_span;
    depth = capture_model.shown_depth;
    record = 0;
    mismatches = 0;
    foreach (capture_model.rows[s]) begin
      pho_ref_capture::segment_row_t row;
      row = capture_model.rows[s];
      check(row.oldest >= s * span && row.oldest < (s + 1) * span && row.entries >= span - depth &&
                row.entries <= span, $sformatf(
            "model row %0d: %0d entries from %0d in segments of %0d", s, row.entries, row.oldest, span));
      for (int unsigned k = 0; k < row.entries; k++) begin
        int unsigned index;
        bit marker;
        pho_ref_capture::entry_t stored;
        index = s * span + (row.oldest - s * span + k) % span;
        marker = (k == row.entries - (span - depth));
        stored = capture_model.ram[index];
        stored.trigger = marker;
        checks++;
        if (record >= capture_model.held.size() || capture_model.held[record].index != index ||
            capture_model.held[record].trigger != marker || !capture_model.ram_written[index] ||
            capture_model.ram[index].cycle != capture_model.held[record].cycle) begin
          mismatches++;
          if (mismatches <= 4) fail($sformatf("record %0d: the table walk gives entry %0d%s, the model's list another",
                                              record, index, marker ? " with the marker" : ""));
        end
        for (int unsigned beat = 0; beat < RECORD_BEATS; beat++) begin
          longint address;
          logic [127:0] expected;
          address = expect_base + longint'(record * RECORD_BEATS + beat) * BEAT_BYTES;
          expected = record_beat(bench_entry(stored), beat, marker, expect_ta);
          checks++;
          if (!host_memory.exists(address) || host_memory[address] !== expected) begin
            mismatches++;
            if (mismatches <= 4) fail($sformatf("record %0d beat %0d differs from RAM entry %0d of segment %0d",
                                                record, beat, index, s));
          end
        end
        record++;
      end
    end
    check(record == expect_count, $sformatf("the table rows hold %0d records, %0d drained", record, expect_count));
    order_checked++;
  endfunction

  function automatic logic [127:0] record_beat(entry_t entry, int unsigned beat, bit marker,
                                               longint ta);
    logic [127:0] value;
    logic [ 63:0] relative;
    value = '0;
    if (beat < LANE_BEATS) begin
      for (int q = 0; q < LANES_PER_BEAT; q++) begin
        if (beat * LANES_PER_BEAT + q < NUM_LANES) begin
          value[32*q+:32] = entry.data[beat*LANES_PER_BEAT+q];
        end
      end
    end else begin
      relative = entry.cycle - 64'(ta);
      value[NUM_LANES-1:0] = entry.lane_valid;
      value[19:16] = entry.group_valid;
      value[23:20] = entry.group_first;
      value[27:24] = entry.group_lost;
      value[31] = marker;
      value[79:32] = relative[47:0];
    end
    return value;
  endfunction

  // reference cycles of the drained records that carry the trigger marker, read from the host
  // memory alone
  function automatic void collect_markers();
    drained_markers.delete();
    for (int unsigned k = 0; k < expect_count; k++) begin
      longint address;
      logic [127:0] meta;
      address = expect_base + longint'(k * RECORD_BEATS + LANE_BEATS) * BEAT_BYTES;
      if (!host_memory.exists(address)) continue;
      meta = host_memory[address];
      if (meta[31]) drained_markers.push_back(expect_ta + longint'(meta[79:32]));
    end
  endfunction

  // host memory against the records, then the counts and the rate
  function automatic void check_drain();
    int unsigned mismatches;
    real rate;
    mismatches = 0;
    check(expect_valid, "drain done without a finished capture in the model");
    check(done_count_status == expect_count, $sformatf(
          "capture_count %0d, expected %0d", done_count_status, expect_count));
    check(expect_records.size() == expect_count, "model record count");
    check(aw_bursts == (expect_count * RECORD_BEATS + AXI_BURST_BEATS - 1) / AXI_BURST_BEATS,
          $sformatf("%0d bursts for %0d beats", aw_bursts, expect_count * RECORD_BEATS));
    for (int unsigned k = 0; k < expect_records.size(); k++) begin
      for (int unsigned beat = 0; beat < RECORD_BEATS; beat++) begin
        longint address;
        logic [127:0] expected;
        address  = expect_base + longint'(k * RECORD_BEATS + beat) * BEAT_BYTES;
        expected = record_beat(expect_records[k], beat,
                               segment_mode ? capture_model.held[k].trigger : k == expect_marker, expect_ta);
        checks++;
        if (!host_memory.exists(address)) begin
          mismatches++;
          if (mismatches <= 4) fail($sformatf("record %0d beat %0d never written", k, beat));
        end else if (host_memory[address] !== expected) begin
          mismatches++;
          if (mismatches <= 4) begin
            fail($sformatf(
                 "record %0d beat %0d: 0x%032h, expected 0x%032h",
                 k,
                 beat,
                 host_memory[address],
                 expected
                 ));
          end
        end
      end
    end
    if (mismatches > 4) fail($sformatf("%0d beats differ in all", mismatches));

    // segment model against the host memory
    check(capture_model.state == CAPTURE_DRAINING && capture_model.count == expect_count, $sformatf(
          "segment model %0s with %0d records at the end of a drain of %0d", capture_model.state.name(),
          capture_model.count, expect_count));
    mismatches = 0;
    foreach (capture_model.image[j]) begin
      longint address;
      address = expect_base + longint'(j) * BEAT_BYTES;
      checks++;
      if (!host_memory.exists(address) || host_memory[address] !== capture_model.image[j]) begin
        mismatches++;
        if (mismatches <= 4) fail($sformatf("segment model: beat %0d, %s", j, capture_model.describe(j)));
      end
    end
    check_drain_order();
    capture_model.drain_finished(edge_count);

    check(host_memory.size() == expect_count * RECORD_BEATS, $sformatf(
          "%0d beats written, expected %0d", host_memory.size(), expect_count * RECORD_BEATS));
    collect_markers();
    check(done_error_status == errors_expected, $sformatf(
          "dma_error_count %0d, expected %0d", done_error_status, errors_expected));
    check(error_pulses == errors_expected, $sformatf(
          "%0d drain_error pulses, expected %0d", error_pulses, errors_expected));
    rate = (ready_at_last_b == 0) ? 0.0 : real'(beats_at_last_b) / real'(ready_at_last_b);
    $display(
        "drain %0d: %0d records, %0d beats, %0d errors, rate %.4f (%0d beats over %0d ready cycles), %0d ready cycles without a beat inside the stream",
        drains_checked, expect_count, expect_count * RECORD_BEATS, errors_expected, rate,
        beats_at_last_b, ready_at_last_b, w_bubbles);
    last_bubbles = w_bubbles;
    last_rate = rate;
    if (check_rate && expect_count == CAPTURE_ENTRIES) begin
      check(rate >= RATE_TARGET, $sformatf("drain rate %.4f below %.2f", rate, RATE_TARGET));
      if (rate < worst_rate) worst_rate = rate;
    end
    host_memory.delete();
    expect_valid = 1'b0;
    drain_seen = 1'b0;
    measuring = 1'b0;
    drains_checked++;
    set_model_state(CAPTURE_DONE);
  endfunction

  // one clock: reference cycle edge_count takes its commands at stage 0, its entry goes out at
  // stage 3 and its trigger at stage 16. The work sits in one block so that the simulators keep
  // a single copy of it.
  event cycle_done;

  always @(negedge clk) begin
    if (rst_n) engine_cycle();
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  function automatic void engine_cycle();
    longint cycle;
    entry_t entry;
    int unsigned slot;
    cycle = edge_count;
    if (arm_now || rearm_now) armed = 1'b1;
    if (disarm_now) armed = 1'b0;
    if (arm_now || rearm_now || disarm_now) last_command = cycle;
    if (trigger_now && !armed) trigger_now = 1'b0;
    if (!trigger_now) beyond_now = 1'b0;
    entry = make_entry(cycle);
    slot = int'(cycle % RING);
    ring_entry[slot] = entry;
    for (int lane = 0; lane < NUM_LANES; lane++) ring_noise[slot][lane] = $urandom;
    ring_trigger[slot] = trigger_now;
    ring_report[slot] = make_report(trigger_now, entry, beyond_now ||
                                    (beyond_percent != 0 && $urandom_range(99) < beyond_percent));
    step_segment_model(cycle, entry, ring_report[slot]);
    model_cycle(cycle, entry, trigger_now, ring_report[slot].beyond_word);
    ring_state[slot]   = model_state;
    ring_skipped[slot] = model_skipped;

    // segmented is driven as the level before this cycle's command, which a rearm is judged by
    ctrl_s0 = '0;
    ctrl_s0.arm = arm_now;
    ctrl_s0.rearm = rearm_now;
    ctrl_s0.disarm = disarm_now;
    ctrl_s0.armed = armed;
    ctrl_s0.segmented = segmented;
    if (arm_now || (rearm_now && !segmented)) segmented = cfg.enable && cfg.segment_shift != 0;
    if (disarm_now) segmented = 1'b0;

    // the settings are read at arm only, so they change in every other cycle
    if (!arm_now && !rearm_now) begin
      cfg.enable = 1'($urandom);
      cfg.pretrigger_depth = CAPTURE_IDX_W'($urandom);
      cfg.dma_base = {$urandom, $urandom};
      cfg.segment_shift = SEGMENT_SHIFT_W'($urandom_range(5));
    end
    drive_row_index();
    drive_aligned(ring_entry[(cycle+RING-3)%RING], ring_noise[(cycle+RING-3)%RING]);
    trigger_s16 = ring_trigger[(cycle+RING-16)%RING];
    report_s16 = ring_report[(cycle+RING-16)%RING];
    arm_now = 1'b0;
    rearm_now = 1'b0;
    disarm_now = 1'b0;
    trigger_now = 1'b0;
    beyond_now = 1'b0;

    if (done_pulse) begin
      done_pulse = 1'b0;
      check_drain();
    end
    if (expect_valid && !drain_seen && cycle > expect_end_cycle + SETTLE_CYCLES) begin
      fail("capture ended in the model but no drain started");
      drain_seen = 1'b1;
    end
    if (expect_valid && cycle > expect_end_cycle + DRAIN_LIMIT) $fatal(1, "drain never finished");
    if (cycle > model_state_since + SETTLE_CYCLES) begin
      check(status.state == model_state, $sformatf(
            "state %0d, model %0d", int'(status.state), int'(model_state)));
    end
    check_status_edge(cycle);
    check_segment_status(cycle);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  endfunction

  // the status shows the model state of reference cycle T from edge T+5 on; only the end of a
  // drain comes from the memory side and may show earlier
  function automatic void check_status_edge(longint cycle);
    pho_capture_state_e expected;
    bit expected_skipped;
    if (cycle < STATUS_LAG) return;
    expected = ring_state[(cycle-STATUS_LAG)%RING];
    expected_skipped = ring_skipped[(cycle-STATUS_LAG)%RING];
    check(status.state == expected ||
          (expected == CAPTURE_DRAINING && status.state == CAPTURE_DONE), $sformatf(
          "state %0d at edge %0d, model %0d from reference cycle %0d", int'(status.state), cycle,
          int'(expected), cycle - STATUS_LAG));
    check(status.skipped == expected_skipped, $sformatf(
          "capture_skipped %0b at edge %0d, model %0b from reference cycle %0d", status.skipped,
          cycle, expected_skipped, cycle - STATUS_LAG));
  endfunction

  function automatic void drive_aligned(entry_t entry, logic [NUM_LANES-1:0][31:0] noise);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      word_s3[lane].valid = entry.lane_valid[lane];
      word_s3[lane].first = entry.lane_valid[lane] && entry.group_first[lane_group[lane]];
      word_s3[lane].data  = entry.lane_valid[lane] ? entry.data[lane] : noise[lane];
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      align_s3[group] = '0;
      align_s3[group].state = entry.group_valid[group] ? ALIGN_LOCKED : ALIGN_SEARCH;
      align_s3[group].word_valid = entry.group_valid[group];
      align_s3[group].first_word = entry.group_first[group];
      align_s3[group].lost = entry.group_lost[group];
      align_s3[group].first_lane_ui = {$urandom, $urandom};
    end
  endfunction

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic arm_capture(bit enable, int unsigned depth, longint base, bit trigger = 1'b0);
    cfg = '0;
    trigger_now = trigger;
    cfg.enable = enable;
    cfg.pretrigger_depth = CAPTURE_IDX_W'(depth);
    cfg.dma_base = HOST_ADDR_W'(base);
    if (armed && $urandom_range(1)) rearm_now = 1'b1;
    else arm_now = 1'b1;
    step();
  endtask

  task automatic run_entries(int unsigned entries);
    longint target;
    target = model_entries + entries;
    while (model_state == CAPTURE_RUNNING && model_entries < target) step();
  endtask

  task automatic wait_drain();
    while (model_state == CAPTURE_RUNNING || model_state == CAPTURE_DRAINING) begin
      if ($urandom_range(99) < 2) trigger_now = 1'b1;
      step();
    end
  endtask

  // one whole capture: arm, entries before the trigger, the trigger, and the drain
  task automatic capture(int unsigned depth, int unsigned ahead);
    longint base;
    base = {$urandom, $urandom} & ((64'd1 << ADDR_W) - 1) & ~64'hFF;
    arm_capture(1'b1, depth, base);
    run_entries(ahead);
    trigger_now = 1'b1;
    wait_drain();
    check(model_state == CAPTURE_DONE, "capture did not reach DONE");
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    #0.1;
    check(!awvalid && !wvalid && !bready, "AXI valid or bready high just after reset assertion");
    aw_queue.delete();
    b_queue.delete();
    w_beat = 0;
    aw_bursts = 0;
    aw_waiting = 1'b0;
    outstanding_model = 0;
    host_memory.delete();
    expect_valid = 1'b0;
    drain_seen = 1'b0;
    measuring = 1'b0;
    armed = 1'b0;
    model_list.delete();
    model_triggered = 1'b0;
    capture_model.reset();
    segmented = 1'b0;
    set_model_state(CAPTURE_IDLE);
    model_skipped = 1'b0;
    for (int slot = 0; slot < RING; slot++) begin
      ring_entry[slot]   = '0;
      ring_trigger[slot] = 1'b0;
      ring_report[slot]  = '0;
      ring_state[slot]   = CAPTURE_IDLE;
      ring_skipped[slot] = 1'b0;
    end
    repeat (cycles) begin
      @(negedge clk);
      check(!awvalid && !wvalid && !bready, "AXI valid or bready high in reset");
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // tests
  task automatic test_basic();
    capture(100, 2600);
    capture(PRETRIGGER_MAX, 3000);
    capture(0, 2100);
    capture(0, 5);
    capture(1, 4000);
  endtask

  task automatic test_short();
    int unsigned gaps[4] = '{0, 1, 7, 15};
    // fewer entries than the depth before the trigger
    capture(1500, 300);
    capture(PRETRIGGER_MAX, 10);
    capture(700, 0);
    capture(2047 - 16, 2031);
    // the trigger in the arm cycle itself
    arm_capture(1'b1, 64, 64'h100, 1'b1);
    wait_drain();
    // a trigger of the acquisition before a new arm is not taken, up to the cycle before it
    foreach (gaps[k]) begin
      arm_capture(1'b1, 500, 64'h7F_0000_0000);
      run_entries(900);
      trigger_now = 1'b1;
      run(gaps[k]);
      arm_capture(1'b1, 200, 64'h1000);
      run_entries(400);
      trigger_now = 1'b1;
      wait_drain();
    end
  endtask

  // the host memory holds exactly one marker, on the entry of the given cycle
  function automatic void check_marker(longint expected, string what);
    check(drained_markers.size() == 1 && drained_markers[0] == expected, $sformatf(
          "%s: %0d markers drained, the first at cycle %0d, expected one at %0d", what,
          drained_markers.size(), (drained_markers.size() != 0) ? drained_markers[0] : -1, expected));
  endfunction

  // a trigger beyond the word of its distance group takes the first entry after its own cycle
  task automatic test_beyond();
    longint trigger_cycle;
    for (int unsigned beyond = 0; beyond < 2; beyond++) begin
      deliver_percent = 100;
      arm_capture(1'b1, 100, 64'h9000);
      run_entries(300);
      trigger_now = 1'b1;
      beyond_now  = beyond;
      step();
      trigger_cycle = edge_count;
      check(ring_report[trigger_cycle%RING].beyond_word == beyond, "test: beyond_word not driven");
      wait_drain();
      check_marker(trigger_cycle + beyond, $sformatf("beyond_word %0d", beyond));
    end

    // no entry in the two cycles after the trigger
    deliver_percent = 100;
    arm_capture(1'b1, 40, 64'hA000);
    run_entries(100);
    trigger_now = 1'b1;
    beyond_now  = 1'b1;
    step();
    trigger_cycle = edge_count;
    deliver_percent = 0;
    run(2);
    deliver_percent = 100;
    wait_drain();
    check_marker(trigger_cycle + 3, "beyond_word before a gap");

    // in the arm cycle, the entry of the next cycle is the first of the capture after it
    deliver_percent = 100;
    beyond_now = 1'b1;
    arm_capture(1'b1, 64, 64'hB000, 1'b1);
    trigger_cycle = edge_count;
    wait_drain();
    check_marker(trigger_cycle + 1, "beyond_word in the arm cycle");

    // mixed with triggers at random, under the model
    beyond_percent = 50;
    deliver_percent = 60;
    for (int unsigned round = 0; round < 4; round++) capture($urandom_range(PRETRIGGER_MAX), $urandom_range(3000));
  endtask

  task automatic test_disarm();
    int unsigned left;
    // abandoned before the end
    arm_capture(1'b1, 300, 64'h2000);
    run_entries(1000);
    trigger_now = 1'b1;
    run_entries(500);
    disarm_now = 1'b1;
    run(3000);
    check(drain_seen == 1'b0 && model_state == CAPTURE_IDLE, "abandoned capture drained");
    // disarm in the reference cycle of the last entry, then one cycle after it
    for (int unsigned late = 0; late < 2; late++) begin
      deliver_percent = 100;
      arm_capture(1'b1, 1000, 64'h3000);
      run_entries(1200);
      trigger_now = 1'b1;
      step();
      left = CAPTURE_ENTRIES - 1000 - (model_list.size() - model_trigger_pos);
      run(left - 1 + late);
      disarm_now = 1'b1;
      step();
      deliver_percent = 60;
      run(40);
      check(model_state == (late ? CAPTURE_DRAINING : CAPTURE_IDLE), "disarm at the last entry");
      wait_drain();
    end
    // disarm during the drain: the drain completes
    arm_capture(1'b1, 10, 64'h4000);
    run_entries(50);
    trigger_now = 1'b1;
    while (model_state != CAPTURE_DRAINING) step();
    run(200);
    disarm_now = 1'b1;
    wait_drain();
    // capture disabled at arm
    arm_capture(1'b0, 10, 64'h5000);
    run(600);
    trigger_now = 1'b1;
    run(3000);
    check(model_state == CAPTURE_IDLE && !drain_seen, "capture ran although disabled");
  endtask

  // runs dense entries up to reference cycle Tl + offset of the next last entry; the trigger
  // must have been taken and every cycle must carry an entry
  task automatic run_to_end(int offset);
    int unsigned left;
    left = CAPTURE_ENTRIES - model_depth - (model_list.size() - model_trigger_pos);
    run(left - 1 + offset);
  endtask

  // arm and disarm in each cycle around the last entry of a capture
  task automatic test_end_commands();
    int unsigned skipped_before;
    string       place;
    for (int offset = -3; offset <= 8; offset++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        deliver_percent = 100;
        arm_capture(1'b1, 2000 - 4 * (offset + 3), 64'h3000);
        run_entries(40);
        trigger_now = 1'b1;
        step();
        check(model_triggered, "test: no trigger before the end");
        run_to_end(offset);
        skipped_before = arms_skipped;
        if (kind == 0) begin
          cfg = '0;
          cfg.enable = 1'b1;
          cfg.pretrigger_depth = CAPTURE_IDX_W'(100);
          cfg.dma_base = HOST_ADDR_W'(64'h7_0000);
          if ($urandom_range(1)) rearm_now = 1'b1;
          else arm_now = 1'b1;
        end else begin
          disarm_now = 1'b1;
        end
        step();
        deliver_percent = 70;
        run(STATUS_LAG + 2);
        place = (offset < 0) ? $sformatf("Tl-%0d", -offset) : $sformatf("Tl+%0d", offset);
        if (offset <= 0) begin
          check(model_state == (kind == 0 ? CAPTURE_RUNNING : CAPTURE_IDLE) && !drain_seen,
                $sformatf("command %0d at %s: the capture was not abandoned", kind, place));
        end else begin
          check(model_state == CAPTURE_DRAINING && drain_seen, $sformatf(
                "command %0d at %s: the ended capture did not drain", kind, place));
          check(status.skipped == (kind == 0) && arms_skipped == skipped_before + (kind == 0),
                $sformatf("command %0d at %s: capture_skipped %0b", kind, place,
                          status.skipped));
        end
        if (model_state == CAPTURE_RUNNING) begin
          run_entries(200);
          trigger_now = 1'b1;
        end
        wait_drain();
      end
    end
    check(arms_skipped == 8, $sformatf("%0d arms skipped, 8 expected", arms_skipped));
  endtask

  task automatic test_errors();
    error_percent = 30;
    spurious_permille = 40;
    capture(1000, 3000);
    capture(16, 40);
    error_percent = 100;
    capture(2032, 2200);
  endtask

  task automatic test_rate();
    int unsigned percents[3] = '{100, 80, 50};
    check_rate = 1'b1;
    worst_rate = 1.0;
    error_percent = 5;
    foreach (percents[k]) begin
      w_ready_percent  = percents[k];
      aw_ready_percent = percents[k];
      capture(1000, 3000);
    end
    $display("lowest drain rate %.4f", worst_rate);
  endtask

  task automatic test_reset();
    // reset in the middle of a drain, then a clean capture
    arm_capture(1'b1, 500, 64'h10000);
    run_entries(2500);
    trigger_now = 1'b1;
    while (model_state != CAPTURE_DRAINING) step();
    run($urandom_range(100, 3000));
    apply_reset(4);
    run(50);
    capture(800, 2500);
    // reset while capturing
    arm_capture(1'b1, 20, 64'h20000);
    run_entries(300);
    apply_reset(3);
    run(20);
    capture(20, 100);
  endtask

  task automatic test_long();
    // a gap without aligned words carries the reference cycle past 16 bits
    arm_capture(1'b1, 1200, 64'h40_0000);
    run_entries(700);
    deliver_percent = 0;
    run(70000);
    deliver_percent = 50;
    run_entries(300);
    trigger_now = 1'b1;
    deliver_percent = 0;
    run(70000);
    deliver_percent = 50;
    wait_drain();
  endtask

  `include "tb_capture_wrap.svh"
  `include "tb_capture_segment.svh"

  task automatic test_random(int unsigned rounds);
    check_rate = 1'b1;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned depth;
      int unsigned ahead;
      deliver_percent = $urandom_range(10, 100);
      aw_ready_percent = $urandom_range(20, 100);
      w_ready_percent = $urandom_range(20, 100);
      error_percent = $urandom_range(0, 20);
      spurious_permille = $urandom_range(0, 20);
      beyond_percent = $urandom_range(0, 60);
      depth = $urandom_range(3) == 0 ? PRETRIGGER_MAX : $urandom_range(PRETRIGGER_MAX);
      ahead = $urandom_range(3000);
      if ($urandom_range(3) == 0) begin
        arm_capture(1'b1, $urandom_range(PRETRIGGER_MAX), 64'h8000);
        run($urandom_range(200));
        if ($urandom_range(1)) trigger_now = 1'b1;
        run($urandom_range(20));
        if ($urandom_range(1)) disarm_now = 1'b1;
        run($urandom_range(30));
      end
      capture(depth, ahead);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    edge_count = 0;
    drains_checked = 0;
    deliver_percent = 60;
    first_percent = 3;
    lost_percent = 4;
    aw_ready_percent = 70;
    w_ready_percent = 75;
    error_percent = 3;
    spurious_permille = 5;
    beyond_percent = 0;
    check_rate = 1'b0;
    worst_rate = 1.0;
    arm_now = 1'b0;
    rearm_now = 1'b0;
    disarm_now = 1'b0;
    trigger_now = 1'b0;
    beyond_now = 1'b0;
    armed = 1'b0;
    last_command = -COMMAND_SPACING;
    model_state = CAPTURE_IDLE;
    model_state_since = 0;
    model_skipped = 1'b0;
    arms_skipped = 0;
    model_entries = 0;
    expect_valid = 1'b0;
    drain_seen = 1'b0;
    measuring = 1'b0;
    w_bubbles = 0;
    last_bubbles = 0;
    w_beat = 0;
    aw_bursts = 0;
    aw_waiting = 1'b0;
    outstanding_model = 0;
    b_spurious = 1'b0;
    done_pulse = 1'b0;
    cfg = '0;
    ctrl_s0 = '0;
    trigger_s16 = 1'b0;
    word_s3 = '0;
    align_s3 = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    capture_model = new(NUM_LANES);
    segment_mode = 1'b0;
    segmented = 1'b0;
    model_drains = 0;
    row_index = 0;
    row_index_age = 0;
    index_sampled = '0;
    index_since = 0;
    segment_done_seen = 0;
    rows_checked = 0;
    order_checked = 0;
    report_s16 = '0;
    for (int slot = 0; slot < RING; slot++) begin
      ring_report[slot]  = '0;
      ring_entry[slot]   = '0;
      ring_noise[slot]   = '0;
      ring_trigger[slot] = 1'b0;
      ring_state[slot]   = CAPTURE_IDLE;
      ring_skipped[slot] = 1'b0;
    end

    // four groups over the lanes, the last one empty when lanes are few
    for (int lane = 0; lane < NUM_LANES; lane++) lane_group[lane] = -1;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_first_lane[group] = (group * NUM_LANES) / NUM_GROUPS;
      group_lanes[group] = ((group + 1) * NUM_LANES) / NUM_GROUPS - group_first_lane[group];
      for (
          int unsigned lane = group_first_lane[group];
          lane < group_first_lane[group] + group_lanes[group];
          lane++
      ) begin
        lane_group[lane] = group;
      end
    end

    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";

    rst_n = 1'b1;
    $assertoff(0, tb_capture.u_dut);
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    $asserton(0, tb_capture.u_dut);
    run(20);

    case (test_name)
      "basic":  test_basic();
      "short":  test_short();
      "disarm": test_disarm();
      "beyond": test_beyond();
      "end_commands": test_end_commands();
      "errors": test_errors();
      "rate":   test_rate();
      "reset":  test_reset();
      "random": test_random(8);
      "long":   test_long();
      "cycle_wrap": test_cycle_wrap();
      "segment_counts": test_segment_counts();
      "segment_wrap": test_segment_wrap();
      "segment_short": test_segment_short();
      "segment_lag": test_segment_lag();
      "segment_commands": test_segment_commands();
      "segment_reset": test_segment_reset();
      "segment_random": test_segment_random(12);
      "segment_beyond": test_segment_beyond();
      "segment_rate": test_segment_rate();
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    run(50);

    check(drains_checked != 0, "no drain was checked");
    check(rows_checked != 0 && order_checked == drains_checked, $sformatf(
          "%0d row reads and %0d drain orders checked", rows_checked, order_checked));
    $display("%0d drains checked, %0d checks, %0d row reads, %0d segment_done pulses", drains_checked, checks,
             rows_checked, segment_done_seen);
    if (errors == 0 && checks != 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
