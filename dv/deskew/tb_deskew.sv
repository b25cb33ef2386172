package pho_deskew_tb_pkg;
  `include "pho_phy_lane.svh"
  `include "pho_ref_align.svh"
endpackage

module tb_deskew #(
    parameter int unsigned LANES = pho_pkg::MAX_LANES
);
  import pho_pkg::*;
  import pho_deskew_tb_pkg::*;

  localparam int unsigned GROUPS = NUM_GROUPS;
  localparam int unsigned STATUS_SLACK = 6;
  localparam int unsigned MAX_REPORTS = 40;

  typedef struct packed {
    pho_aligned_word_t [LANES-1:0] word;
    pho_lane_window_t [LANES-1:0]  window;
    pho_group_align_t [GROUPS-1:0] align;
  } expect_t;

  logic clk;
  logic rst_n;

  pho_lane_cfg_t [LANES-1:0]         lane_cfg;
  logic [LANES-1:0][WORD_W-1:0]      phy_data;
  logic [LANES-1:0]                  phy_valid;
  pho_word_t [LANES-1:0]             ingress_word_s0;
  logic [LANES-1:0]                  ingress_down_s0;
  pho_group_cfg_t [GROUPS-1:0]       group_cfg;
  logic [GROUPS-1:0]                 realign;
  pho_aligned_word_t [LANES-1:0]     aligned_word_s3;
  pho_group_align_t [GROUPS-1:0]     align_s3;
  pho_group_status_t [GROUPS-1:0]    status;
  logic [LANES-1:0][SKEW_W-1:0]      skew;
  logic [LANES-1:0][WORD_W-1:0]      prbs_error_s1;
  pho_lane_window_t [LANES-1:0]      window_s3;
  logic [LANES-1:0][WORD_W-1:0]      window_error_s4;

  // error vectors as the complement of their words, and noise between valid words
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      prbs_error_s1[lane] <= ingress_word_s0[lane].valid ? ~ingress_word_s0[lane].data : $urandom();
    end
  end

  // units under test
  for (genvar lane = 0; lane < LANES; lane++) begin : g_ingress
    pho_lane_ingress u_lane_ingress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_ingress_cfg      (lane_cfg[lane]),
      .phy_ingress_data      (phy_data[lane]),
      .phy_ingress_valid     (phy_valid[lane]),
      .ingress_deskew_word_s0(ingress_word_s0[lane]),
      .ingress_deskew_down_s0(ingress_down_s0[lane])
    );
  end

  pho_deskew_top #(
    .NUM_LANES(LANES)
  ) u_deskew (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_deskew_group_cfg (group_cfg),
    .regs_deskew_realign   (realign),
    .ingress_deskew_word_s0(ingress_word_s0),
    .ingress_deskew_down_s0(ingress_down_s0),
    .prbs_deskew_error_s1  (prbs_error_s1),
    .deskew_match_word_s3  (aligned_word_s3),
    .deskew_match_window_s3(window_s3),
    .deskew_merge_error_s4 (window_error_s4),
    .deskew_merge_align_s3 (align_s3),
    .deskew_regs_status    (status),
    .deskew_regs_skew      (skew)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pho_phy       phy;
  pho_ref_align model;

  string       test_name;
  longint      cycle;
  longint      record_from;
  longint      watchdog;
  int unsigned checks;
  int unsigned failures;
  int unsigned error_words;
  int unsigned window_cycles;
  int unsigned partial_windows;
  int unsigned inner_frontiers;
  int unsigned gap_windows;
  int unsigned first_windows;
  int unsigned rewinds;

  // frontier of each locked group at the cycle before, from the lane records: aligned bit b of
  // lane l is kept bit b + lane_delta, so the bits complete on every lane are those below the
  // least 32 kept words - lane_delta; -1 when the group was not locked (or settling to lock)
  longint      frontier_last[GROUPS];
  bit          frontier_fresh[GROUPS];
  pho_lane_window_t [LANES-1:0] window_last;
  bit          window_last_valid;
  bit          slipped[GROUPS];
  bit          spurious[GROUPS];

  // a group whose loss time the rules leave open is checked by bounds only
  bit          loose[GROUPS];
  longint      loose_start[GROUPS];
  longint      loose_end[GROUPS];
  longint      loose_skew_end[GROUPS];
  longint      loose_loss_seen[GROUPS];
  longint      loose_lost_seen[GROUPS];
  bit          running;

  expect_t                   expected[longint];
  pho_align_state_e          state_seen[GROUPS][longint];
  int unsigned               phase_seen[GROUPS][longint];
  int unsigned               ref_seen[GROUPS][longint];
  int                        skew_seen[LANES][longint];
  longint                    event_due[4][GROUPS][$];

  function automatic void fail(string what);
    failures++;
    if (failures <= MAX_REPORTS) $error("%s cycle %0d: %s", test_name, cycle, what);
    if (failures == MAX_REPORTS) $fatal(1, "%s: too many failures", test_name);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic bit group_loose(int unsigned g, longint t);
    return (loose[g] && t >= loose_start[g]) || t < loose_end[g];
  endfunction

  // unread words of the group's fullest lane in a LOCKED cycle, by the rule of the specification:
  // words holding a bit of the first aligned word not delivered before the cycle, or of a later one
  int          unread_max[GROUPS];

  function automatic int group_unread(int unsigned g);
    longint n;
    int     most = 0;
    n = (model.word_index[g] >= 0) ? model.word_index[g] : model.next_word[g];
    for (int l = 0; l < LANES; l++) begin
      longint unread;
      if (!model.in_group(g, l)) continue;
      unread = longint'(model.kept_words(l)) - pho_ref_align::floor_div(32 * n + model.lane_delta[l], 32);
      if (unread > most) most = int'(unread);
    end
    return most;
  endfunction

  function automatic longint group_frontier(int unsigned g);
    longint low = 0;
    bit     first = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      longint f;
      if (!model.in_group(g, l)) continue;
      f = 32 * longint'(model.kept_words(l)) - model.lane_delta[l];
      if (first || f < low) low = f;
      first = 1'b0;
    end
    return low;
  endfunction

  function automatic bit [WORD_W-1:0] start_mask(int unsigned start);
    bit [WORD_W-1:0] mask;
    for (int i = 0; i < WORD_W; i++) mask[i] = i >= start;
    return mask;
  endfunction

  // the frontier window of the cycle just stepped: group fields and each member lane's 32 bits
  // ending at the frontier, the bits before the last cycle's frontier zero
  function automatic void expect_window(ref expect_t e, input pho_align_state_e seen[GROUPS]);
    for (int l = 0; l < LANES; l++) begin
      e.window[l] = '0;
      e.window[l].start = WINDOW_START_W'(WORD_W);
    end
    for (int g = 0; g < GROUPS; g++) begin
      e.align[g].start = WINDOW_START_W'(WORD_W);
      e.align[g].phase = '0;
      e.align[g].word_offset = '0;
      e.align[g].stream_first = 1'b0;
      e.align[g].frontier_ui = e.align[g].first_lane_ui;
      if (seen[g] == ALIGN_LOCKED && frontier_last[g] >= 0) begin
        longint n = (model.word_index[g] >= 0) ? model.word_index[g] : model.next_word[g];
        longint f = group_frontier(g);
        longint r = f - 32 * n;
        longint offset = frontier_last[g] - 32 * n;
        longint advance = f - frontier_last[g];
        int unsigned start;
        if (offset < 0 || offset > 31 || advance < 0 || advance > 32 || r < 0 || r > 63 ||
            ((r >= 32) != e.align[g].word_valid)) begin
          // a held group past an overflow is checked by bounds only
          if (!group_loose(g, cycle)) begin
            $fatal(1, "%s: group %0d cycle %0d frontier %0d last %0d word %0d outside the rule",
                   test_name, g, cycle, f, frontier_last[g], n);
          end
          frontier_last[g] = -1;
          continue;
        end
        start = 32 - int'(advance);
        e.align[g].start = WINDOW_START_W'(start);
        e.align[g].phase = OFFSET_W'(f & 31);
        e.align[g].word_offset = OFFSET_W'(offset);
        e.align[g].stream_first = frontier_fresh[g];
        e.align[g].frontier_ui = TIMESTAMP_W'(e.align[g].first_lane_ui + TIMESTAMP_W'(offset));
        if (advance > 0 && advance < 32) partial_windows++;
        if ((f & 31) != 0) inner_frontiers++;
        if (advance == 0) gap_windows++;
        if (frontier_fresh[g]) first_windows++;
        window_cycles++;
        for (int l = 0; l < LANES; l++) begin
          if (!model.in_group(g, l)) continue;
          e.window[l].start = WINDOW_START_W'(start);
          e.window[l].first = frontier_fresh[g];
          for (int i = int'(start); i < WORD_W; i++) begin
            e.window[l].data[i] = model.kept_bit(l, f - 32 + i + model.lane_delta[l]);
          end
        end
        frontier_last[g] = f;
        frontier_fresh[g] = 1'b0;
      end else if (seen[g] == ALIGN_SETTLE && model.state[g] == ALIGN_LOCKED) begin
        // t_end: the stream begins at the frontier of this cycle
        frontier_last[g] = group_frontier(g);
        frontier_fresh[g] = 1'b1;
      end else begin
        frontier_last[g] = -1;
      end
      // a locked group that leaves LOCKED after this cycle starts afresh at its next lock
      if (model.state[g] != ALIGN_LOCKED) frontier_last[g] = -1;
    end
  endfunction

  // a held group drops the word of a 17th unread word; the model takes its aligned words from
  // the words each lane keeps, and the drops are counted here per group
  bit          drop_check[GROUPS];
  bit          overflow_expected[GROUPS];
  int          drop_total[GROUPS];

  function automatic void count_drops();
    for (int g = 0; g < GROUPS; g++) begin
      int total = 0;
      for (int l = 0; l < LANES; l++) if (model.in_group(g, l)) total += int'(model.dropped_count[l]);
      drop_total[g] = total;
    end
  endfunction

  function automatic bit lane_loose(int unsigned l, longint t);
    for (int g = 0; g < GROUPS; g++) begin
      if (model.in_group(g, l) && group_loose(g, t) && !drop_check[g]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // checks of the words and the group flags at stage 3
  function automatic void check_aligned(longint t);
    expect_t e;
    if (!expected.exists(t)) return;
    e = expected[t];
    expected.delete(t);
    for (int l = 0; l < LANES; l++) begin
      if (lane_loose(l, t)) continue;
      check(aligned_word_s3[l].valid == e.word[l].valid,
            $sformatf("ref cycle %0d lane %0d valid %0b, expected %0b", t, l, aligned_word_s3[l].valid,
                      e.word[l].valid));
      check(window_s3[l] == e.window[l],
            $sformatf("ref cycle %0d lane %0d window start %0d first %0b data %08h, expected %0d %0b %08h",
                      t, l, window_s3[l].start, window_s3[l].first, window_s3[l].data,
                      e.window[l].start, e.window[l].first, e.window[l].data));
      if (e.word[l].valid && aligned_word_s3[l].valid) begin
        check(aligned_word_s3[l].first == e.word[l].first,
              $sformatf("ref cycle %0d lane %0d first %0b, expected %0b", t, l, aligned_word_s3[l].first,
                        e.word[l].first));
        check(aligned_word_s3[l].data == e.word[l].data,
              $sformatf("ref cycle %0d lane %0d data %08h, expected %08h", t, l, aligned_word_s3[l].data,
                        e.word[l].data));
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      pho_group_align_t a = align_s3[g];
      pho_group_align_t x = e.align[g];
      if (group_loose(g, t)) begin
        if (a.lost && loose_lost_seen[g] < 0) loose_lost_seen[g] = t;
        // a group held lost after an overflow still counts the UI of its first lane
        if (a.state == ALIGN_LOCKED && a.lost && x.state == ALIGN_LOCKED && !x.lost) begin
          check(a.first_lane_ui == x.first_lane_ui,
                $sformatf("ref cycle %0d group %0d held lost: first_lane_ui %0d, expected %0d", t, g,
                          a.first_lane_ui, x.first_lane_ui));
        end
        continue;
      end
      check(a.state == x.state, $sformatf("ref cycle %0d group %0d state %s, expected %s", t, g,
                                          a.state.name(), x.state.name()));
      check(a.word_valid == x.word_valid && a.first_word == x.first_word && a.lost == x.lost,
            $sformatf("ref cycle %0d group %0d word_valid/first/lost %0b%0b%0b, expected %0b%0b%0b", t, g,
                      a.word_valid, a.first_word, a.lost, x.word_valid, x.first_word, x.lost));
      if (x.state == ALIGN_LOCKED) begin
        check(a.byte_phase == x.byte_phase && a.ref_lane == x.ref_lane,
              $sformatf("ref cycle %0d group %0d phase %0d ref lane %0d, expected %0d and %0d", t, g,
                        a.byte_phase, a.ref_lane, x.byte_phase, x.ref_lane));
      end
      check(a.first_lane_ui == x.first_lane_ui,
            $sformatf("ref cycle %0d group %0d first_lane_ui %0d, expected %0d (%s)", t, g,
                      a.first_lane_ui, x.first_lane_ui, x.state.name()));
      check(a.start == x.start && a.phase == x.phase && a.word_offset == x.word_offset &&
            a.stream_first == x.stream_first,
            $sformatf("ref cycle %0d group %0d start %0d phase %0d e %0d stream_first %0b, expected %0d %0d %0d %0b (%s)",
                      t, g, a.start, a.phase, a.word_offset, a.stream_first, x.start, x.phase,
                      x.word_offset, x.stream_first, x.state.name()));
      check(a.frontier_ui == x.frontier_ui,
            $sformatf("ref cycle %0d group %0d frontier_ui %0d, expected %0d (%s)", t, g,
                      a.frontier_ui, x.frontier_ui, x.state.name()));
    end
  endfunction

  // every error bit leaves a stage after its data bit at the same window position, and nothing
  // leaves below the window's start; the error vectors are the complements of their words
  function automatic void check_error();
    for (int l = 0; l < LANES; l++) begin
      if (window_last_valid) begin
        bit [WORD_W-1:0] expected = ~window_last[l].data & start_mask(window_last[l].start);
        if (window_last[l].start < WORD_W) error_words++;
        check(window_error_s4[l] == expected,
              $sformatf("lane %0d error window %08h after data window %08h from %0d, expected %08h", l,
                        window_error_s4[l], window_last[l].data, window_last[l].start, expected));
      end
    end
    window_last = window_s3;
    window_last_valid = 1'b1;
  endfunction

  function automatic bit skew_loose(int unsigned l, longint now);
    for (int g = 0; g < GROUPS; g++) begin
      if (!model.in_group(g, l)) continue;
      if (group_loose(g, now) || loose_skew_end[g] < 0 || now < loose_skew_end[g]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // status and skew registers follow within a few cycles
  function automatic void check_status(longint now);
    for (int g = 0; g < GROUPS; g++) begin
      bit found = 1'b0;
      for (longint t = now - STATUS_SLACK; t <= now; t++) begin
        if (t < record_from || !state_seen[g].exists(t)) continue;
        if (status[g].state != state_seen[g][t]) continue;
        if (status[g].state == ALIGN_LOCKED &&
            (status[g].byte_phase != phase_seen[g][t] || status[g].ref_lane != ref_seen[g][t])) continue;
        found = 1'b1;
      end
      if (now - STATUS_SLACK >= record_from && !group_loose(g, now - STATUS_SLACK)) begin
        check(found, $sformatf("group %0d status %s phase %0d ref lane %0d matches no cycle of the last %0d",
                               g, status[g].state.name(), status[g].byte_phase, status[g].ref_lane,
                               STATUS_SLACK));
      end
      if (state_seen[g].exists(now - 4 * STATUS_SLACK)) begin
        state_seen[g].delete(now - 4 * STATUS_SLACK);
        phase_seen[g].delete(now - 4 * STATUS_SLACK);
        ref_seen[g].delete(now - 4 * STATUS_SLACK);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      bit found = 1'b0;
      for (longint t = now - STATUS_SLACK; t <= now; t++) begin
        if (skew_seen[l].exists(t) && $signed(skew[l]) == skew_seen[l][t]) found = 1'b1;
      end
      if (now - STATUS_SLACK >= record_from && !skew_loose(l, now)) begin
        check(found, $sformatf("lane %0d skew report %0d matches no cycle of the last %0d", l,
                               $signed(skew[l]), STATUS_SLACK));
      end
      if (skew_seen[l].exists(now - 4 * STATUS_SLACK)) skew_seen[l].delete(now - 4 * STATUS_SLACK);
    end
  endfunction

  // every event pulse meets one model event of the same kind within the slack
  function automatic void check_events(longint now);
    string names[4] = '{"loss_event", "error_event", "period_refused", "overlap_refused"};
    for (int g = 0; g < GROUPS; g++) begin
      bit pulse[4];
      pulse[0] = status[g].loss_event;
      pulse[1] = status[g].error_event;
      pulse[2] = status[g].period_refused;
      pulse[3] = status[g].overlap_refused;
      for (int k = 0; k < 4; k++) begin
        while (event_due[k][g].size() > 0 && event_due[k][g][0] + STATUS_SLACK < now) begin
          fail($sformatf("group %0d %s of ref cycle %0d never seen", g, names[k], event_due[k][g][0]));
          void'(event_due[k][g].pop_front());
        end
        if (group_loose(g, now - STATUS_SLACK) || group_loose(g, now)) begin
          event_due[k][g].delete();
          if (k == 0 && pulse[k] && loose_loss_seen[g] < 0) loose_loss_seen[g] = now;
          continue;
        end
        if (!pulse[k] || now < record_from) continue;
        checks++;
        if (event_due[k][g].size() > 0 && event_due[k][g][0] <= now) begin
          void'(event_due[k][g].pop_front());
        end else if (!(k == 0 && model.lost[g])) begin
          fail($sformatf("group %0d %s without a cause", g, names[k]));
        end
      end
    end
  endfunction

  function automatic void check_ingress(longint t);
    for (int l = 0; l < LANES; l++) begin
      bit valid = model.lane_valid[l];
      check(ingress_word_s0[l].valid == valid,
            $sformatf("lane %0d ingress valid %0b, expected %0b", l, ingress_word_s0[l].valid, valid));
      if (valid && ingress_word_s0[l].valid) begin
        bit [31:0] data = phy.lanes[l].word_data[model.lane_words[l] - 1];
        check(ingress_word_s0[l].data == data,
              $sformatf("lane %0d ingress data %08h, expected %08h", l, ingress_word_s0[l].data, data));
      end
      check(ingress_down_s0[l] == model.lane_down[l],
            $sformatf("lane %0d down %0b, expected %0b", l, ingress_down_s0[l], model.lane_down[l]));
    end
  endfunction

  // model of reference cycle `cycle`, then the checks of this cycle
  function automatic void evaluate();
    expect_t e;
    string why;
    if (rst_n && cycle >= record_from) begin
      for (int g = 0; g < GROUPS; g++) begin
        model.cfg_port[g] = group_cfg[g];
        model.realign[g]  = realign[g];
      end
      for (int l = 0; l < LANES; l++) model.down_limit[l] = lane_cfg[l].down_limit;
      model.step(cycle);
      for (int l = 0; l < LANES; l++) e.word[l] = model.word[l];
      count_drops();
      for (int g = 0; g < GROUPS; g++) e.align[g] = model.align[g];
      begin
        pho_align_state_e seen[GROUPS];
        for (int g = 0; g < GROUPS; g++) seen[g] = model.align[g].state;
        expect_window(e, seen);
      end
      for (int g = 0; g < GROUPS; g++) begin
        state_seen[g][cycle] = model.align[g].state;
        phase_seen[g][cycle] = model.byte_phase[g];
        ref_seen[g][cycle]   = model.ref_lane[g];
        if (model.loss_event[g]) event_due[0][g].push_back(cycle);
        if (model.error_event[g]) event_due[1][g].push_back(cycle);
        if (model.period_refused[g]) event_due[2][g].push_back(cycle);
        if (model.overlap_refused[g]) event_due[3][g].push_back(cycle);
        unread_max[g] = (model.align[g].state == ALIGN_LOCKED) ? group_unread(g) : 0;
        if (unread_max[g] > FIFO_DEPTH && !model.lost[g] && !group_loose(g, cycle) &&
            !overflow_expected[g]) begin
          $fatal(1, "%s: group %0d overflows a FIFO in cycle %0d, which the model does not cover",
                 test_name, g, cycle);
        end
        if (model.skew_measured[g]) slipped[g] = 1'b0;
        if (model.skew_measured[g] && !loose[g] && cycle >= loose_end[g] && loose_skew_end[g] < 0) begin
          loose_skew_end[g] = cycle + STATUS_SLACK + 1;
        end
        if (model.word_index[g] >= 0 && !slipped[g] && !spurious[g] && !model.aligned_to_tx(g, why)) begin
          $fatal(1, "%s: the model delivers words that the transmitter did not align: %s", test_name, why);
        end
      end
      for (int l = 0; l < LANES; l++) skew_seen[l][cycle] = model.skew_reg[l];
      expected[cycle] = e;
      check_ingress(cycle);
      check_aligned(cycle - STAGE_ALIGNED);
      check_status(cycle);
      check_events(cycle);
    end
  endfunction

  // the cycle sampled at the last rising edge is evaluated at the falling edge,
  // after the test program has set the inputs that belong to it
  // rewinds after settle, which move the window's words by one, are counted for the report
  always @(posedge clk) begin
    if (rst_n) rewinds += $countones(u_deskew.group_fifo_rewind_s2);
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
  end

  always @(negedge clk) begin
    logic [MAX_LANES-1:0][31:0] data;
    logic [MAX_LANES-1:0] valid;
    if (running) begin
      evaluate();
      if (rst_n) check_error();
      phy.drive(cycle + 1, rst_n, data, valid);
      phy_data  <= data[LANES-1:0];
      phy_valid <= valid[LANES-1:0];
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
    realign = '0;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic run_until_locked(int unsigned g, int unsigned limit);
    int unsigned count = 0;
    while (!(model.state[g] == ALIGN_LOCKED && !model.lost[g]) && count < limit) begin
      step();
      count++;
    end
    if (model.state[g] != ALIGN_LOCKED) begin
      $fatal(1, "%s: the model did not lock group %0d within %0d cycles, the stimulus is wrong",
             test_name, g, limit);
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n     = 1'b0;
    running   = 1'b1;
    group_cfg = '0;
    realign   = '0;
    model.reset();
    phy.restart_record();
    expected.delete();
    window_last_valid = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      frontier_last[g] = -1;
      frontier_fresh[g] = 1'b0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < 4; k++) event_due[k][g].delete();
      state_seen[g].delete();
      phase_seen[g].delete();
      ref_seen[g].delete();
    end
    for (int l = 0; l < LANES; l++) skew_seen[l].delete();
    repeat (cycles) step();
    rst_n = 1'b1;
    record_from = cycle + 1;
  endtask

  function automatic pho_group_cfg_t make_group(int unsigned first, int unsigned count, bit [63:0] marker,
                                                int unsigned len, int unsigned period,
                                                bit auto_realign);
    pho_group_cfg_t c;
    c = '0;
    c.auto_realign  = auto_realign;
    c.first_lane    = first;
    c.lane_count    = count;
    c.marker_len    = len;
    c.marker        = marker;
    c.marker_mask   = (len >= 64) ? '1 : ((64'd1 << len) - 1);
    c.marker_period = period;
    return c;
  endfunction

  function automatic bit [63:0] random_marker();
    return {$urandom(), $urandom()};
  endfunction

  // lanes of a group: markers at one transmitted UI, one gap domain
  function automatic void phy_group(int unsigned first, int unsigned count, bit [63:0] marker,
                                    int unsigned len, int unsigned period, int unsigned rate,
                                    int unsigned jitter);
    longint start = 0;
    for (int l = first; l < first + count; l++) begin
      if (phy.lanes[l].tx_position() > start) start = phy.lanes[l].tx_position();
    end
    phy.set_marker(first, count, marker, len, period, start + 2048 + $urandom_range(32 * period));
    phy.set_domain(first, count, first, rate, jitter);
  endfunction

  task automatic enable_group(int unsigned g, pho_group_cfg_t c);
    group_cfg[g] = c;
    group_cfg[g].enable = 1'b1;
  endtask

  task automatic disable_group(int unsigned g);
    group_cfg[g].enable = 1'b0;
  endtask

  // the next marker of lane first..first+count-1 starts far enough ahead to be
  // the same on every lane, with the given offset in the reference lane's words
  function automatic void phy_restart_markers(int unsigned first, int unsigned count, bit [63:0] marker,
                                              int unsigned len, int unsigned period,
                                              int unsigned ref_skew, int unsigned phase);
    longint start = 0;
    for (int l = first; l < first + count; l++) begin
      longint consumed = phy.lanes[l].tx_position() + 2048;
      if (consumed > start) start = consumed;
    end
    start = start + ((phase - ref_skew - start) & 31);
    phy.set_marker(first, count, marker, len, period, start);
  endfunction

  // tests

  `include "tb_deskew_cover.svh"

  // a stopped lane without down detection fills the FIFOs of the others
  localparam int stop_delay = 1;

  task automatic test_overflow();
    bit [63:0] marker[GROUPS];
    longint stop;
    int lead_words;
    int overflow;
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < 8; l++) phy.lanes[l].skew_ui = $urandom_range(256);
    phy_group(0, 4, marker[0], 64, 20, 100, 0);
    phy_group(4, 4, marker[1], 64, 20, 100, 0);
    apply_reset(4);
    run(3);
    enable_group(0, make_group(0, 4, marker[0], 64, 20, 1'b1));
    enable_group(1, make_group(4, 4, marker[1], 64, 20, 1'b0));
    run_until_locked(0, 600);
    run_until_locked(1, 600);
    run(50);

    for (int g = 0; g < 2; g++) begin
      // pops go on while the stopped lane has words buffered, then the FIFO of
      // the lane that leads most fills first, 16 - lead words later
      lead_words = 0;
      for (int l = 4 * g; l < 4 * g + 4; l++) begin
        if (l != 4 * g + 1 && model.lane_skew[l] / 32 > lead_words) lead_words = model.lane_skew[l] / 32;
      end
      overflow = stop_delay + 16 - lead_words + model.lane_skew[4 * g + 1] / 32;
      loose[g] = 1'b1;
      slipped[g] = 1'b1;
      loose_loss_seen[g] = -1;
      loose_lost_seen[g] = -1;
      phy.lanes[4 * g + 1].stopped = 1'b1;
      stop = cycle;
      run(40);
      phy.lanes[4 * g + 1].stopped = 1'b0;
      run(20);
      realign[g] = 1'b1;
      loose[g] = 1'b0;
      loose_end[g] = cycle;
      loose_skew_end[g] = -1;
      check(loose_loss_seen[g] >= stop + overflow - 3 &&
            loose_loss_seen[g] <= stop + overflow + 3 + STATUS_SLACK,
            $sformatf("group %0d lane %0d stopped at %0d, lead %0d words: loss_event seen at %0d", g,
                      4 * g + 1, stop, lead_words, loose_loss_seen[g]));
      $display("%s: group %0d lane %0d stopped at %0d, overflow due at %0d, loss_event at %0d, lost from %0d",
               test_name, g, 4 * g + 1, stop, stop + overflow, loose_loss_seen[g],
               loose_lost_seen[g]);
      check(loose_lost_seen[g] >= stop || g == 0,
            $sformatf("group %0d lost flag never set after the overflow", g));
      run_until_locked(g, 600);
      run(100);
    end
  endtask

  // a lane stopped without down detection, resumed so that the fullest lane of its group holds
  // exactly `target` unread words in the cycle of its first word back; the group keeps that many
  // from then on, because both lanes deliver a word in every cycle
  task automatic fifo_fill(int unsigned g, int unsigned target, output longint resume_cycle);
    int unsigned stopped_lane = model.ref_lane[g];
    int          peak = 0;
    phy.lanes[stopped_lane].stopped = 1'b1;
    slipped[g] = 1'b1;
    run(2);
    // after a step the model holds the cycle before; that cycle and the current one add a word
    // each to the fullest lane, and the resumed word arrives in the next one
    while (!(model.word_index[g] < 0 && unread_max[g] + 2 >= int'(target))) begin
      step();
      if (cycle > record_from + 4000) $fatal(1, "%s: group %0d never filled", test_name, g);
    end
    if (unread_max[g] + 2 != int'(target)) begin
      $fatal(1, "%s: group %0d holds %0d unread words, past the target %0d", test_name, g,
             unread_max[g] + 2, target);
    end
    phy.lanes[stopped_lane].stopped = 1'b0;
    resume_cycle = cycle + 1;
    if (target > FIFO_DEPTH) begin
      loose[g]           = 1'b1;
      loose_start[g]     = resume_cycle;
      loose_loss_seen[g] = -1;
      loose_lost_seen[g] = -1;
    end
    step();
    step();
    peak = unread_max[g];
    check(peak == int'(target) || target > FIFO_DEPTH,
          $sformatf("stimulus: group %0d peak of %0d unread words, expected %0d", g, peak, target));
    $display("%s: group %0d lane %0d stopped, resumed at %0d with %0d unread words", test_name, g,
             stopped_lane, resume_cycle, target);
  endtask

  // the limit of 16 unread words: 16 hold without a flag, and 17 are an overflow in the cycle of
  // the 17th word, which sets lost in the aligned word of that cycle
  task automatic test_fifo_limit(int unsigned target);
    bit [63:0] marker[GROUPS];
    longint resume;
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < 8; l++) phy.lanes[l].skew_ui = $urandom_range(256);
    for (int l = 0; l < 8; l++) begin
      phy.lanes[l].invert   = $urandom_range(1);
      lane_cfg[l].invert    = phy.lanes[l].invert;
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].msb_first = phy.lanes[l].msb_first;
    end
    // the monitor is off, because the stopped lane loses words and its markers move
    phy_group(0, 4, marker[0], 64, 20, 100, 0);
    phy_group(4, 3, marker[1], 48, 20, 100, 0);
    apply_reset(4);
    run(3);
    enable_group(0, make_group(0, 4, marker[0], 64, 0, 1'b0));
    enable_group(1, make_group(4, 3, marker[1], 48, 0, 1'b0));
    run_until_locked(0, 600);
    run_until_locked(1, 600);
    run(50);

    for (int g = 0; g < 2; g++) begin
      fifo_fill(g, target, resume);
      run(200);
      if (target <= FIFO_DEPTH) begin
        check(model.loss_count[g] == 0 && unread_max[g] == int'(target),
              $sformatf("stimulus: group %0d %0d losses, %0d unread words at the end", g,
                        model.loss_count[g], unread_max[g]));
      end else begin
        check(loose_lost_seen[g] == resume,
              $sformatf("group %0d: lost first set in the aligned word of cycle %0d, expected %0d", g,
                        loose_lost_seen[g], resume));
        check(loose_loss_seen[g] >= resume && loose_loss_seen[g] <= resume + STATUS_SLACK,
              $sformatf("group %0d: loss_event seen at %0d, overflow in cycle %0d", g,
                        loose_loss_seen[g], resume));
        $display("%s: group %0d overflow in cycle %0d, lost from %0d, loss_event at %0d", test_name, g,
                 resume, loose_lost_seen[g], loose_loss_seen[g]);
      end
      realign[g] = 1'b1;
      if (target > FIFO_DEPTH) begin
        loose[g] = 1'b0;
        loose_end[g] = cycle;
        loose_skew_end[g] = -1;
      end
      run_until_locked(g, 600);
      run(100);
    end
  endtask

  // unread words of the group's fullest lane in the cycle just evaluated, by the model's count in
  // every state; the stopped lane is held at the fewest
  function automatic int lane_unread_most(int unsigned g, output int fewest, output int unsigned low_lane);
    int most = 0;
    fewest = FIFO_DEPTH + 8;
    low_lane = 0;
    for (int l = 0; l < LANES; l++) begin
      if (!model.in_group(g, l)) continue;
      if (int'(model.lane_unread[l]) > most) most = int'(model.lane_unread[l]);
      if (int'(model.lane_unread[l]) < fewest) begin
        fewest = int'(model.lane_unread[l]);
        low_lane = l;
      end
    end
    return most;
  endfunction

  // 15 to 18 unread words in LOCKED (auto_realign 1), in a group held lost (auto_realign 0) and
  // in SETTLE, with the words of a held group checked against the words it keeps; 18 is the
  // word after a 17th, which finds the lane at 16 again when it is held
  task automatic test_fifo_state(string state);
    bit [63:0] marker[GROUPS];
    int unsigned targets[4] = '{15, 16, 17, 18};
    bit auto_realign = (state == "locked");
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < 8; l++) begin
      phy.lanes[l].skew_ui   = (l % 4 == 1) ? 0 : 160 + $urandom_range(96);
      phy.lanes[l].invert    = $urandom_range(1);
      lane_cfg[l].invert     = phy.lanes[l].invert;
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].msb_first  = phy.lanes[l].msb_first;
    end
    phy_group(0, 4, marker[0], 64, 20, 100, 0);
    phy_group(4, 4, marker[1], 64, 20, 100, 0);
    apply_reset(4);
    run(3);
    enable_group(0, make_group(0, 4, marker[0], 64, 0, auto_realign));
    enable_group(1, make_group(4, 4, marker[1], 64, 0, auto_realign));
    run_until_locked(0, 600);
    run_until_locked(1, 600);
    run(50);

    foreach (targets[k]) begin
      int unsigned g = k % 2;
      int unsigned target = targets[k];
      longint resume;
      int drops_before = drop_total[g];
      int overflows_before = model.overflow_count[g];
      int losses_before = model.loss_count[g];
      drop_check[g] = (state == "lost");
      overflow_expected[g] = target > FIFO_DEPTH;
      if (state == "settle") begin
        settle_fill(g, target, resume);
      end else begin
        fifo_fill(g, target, resume);
        if (target > FIFO_DEPTH && state == "locked") begin
          // the loss restarts the search, which the model follows exactly
          loose[g] = 1'b0;
          loose_end[g] = resume;
        end
      end
      run(200);
      if (state == "lost") begin
        check(drop_total[g] - drops_before == ((target > FIFO_DEPTH) ? target - FIFO_DEPTH : 0),
              $sformatf("stimulus: group %0d %0d words dropped at %0d unread words", g,
                        drop_total[g] - drops_before, target));
      end
      // one overflow that ends the attempt; a held group is counted by its drops above, because
      // the model keeps the word and overflows again in every later cycle
      begin
        int overflows = model.overflow_count[g] - overflows_before;
        int expected = (target <= FIFO_DEPTH) ? 0 : 1;
        if (state == "lost" && overflows > 1) overflows = 1;
        check(overflows == expected,
              $sformatf("stimulus: group %0d %0d overflows at %0d unread words, expected %0d", g,
                        overflows, target, expected));
        check(state == "settle" || model.loss_count[g] - losses_before == int'(target > FIFO_DEPTH),
              $sformatf("stimulus: group %0d %0d losses at %0d unread words", g,
                        model.loss_count[g] - losses_before, target));
      end
      $display("%s: group %0d at %0d unread words, resumed at %0d, %0d words dropped", test_name, g,
               target, resume, drop_total[g] - drops_before);
      realign[g] = 1'b1;
      overflow_expected[g] = 1'b0;
      if (loose[g]) begin
        loose[g] = 1'b0;
        loose_end[g] = cycle;
        loose_skew_end[g] = -1;
      end
      run_until_locked(g, 600);
      run(100);
    end
  endtask

  // received bit of lane l that carries transmitted bit tx, searched back over the last words
  function automatic longint received_at(int unsigned l, longint tx);
    longint last = longint'(phy.lanes[l].bit_tx.size()) - 1;
    for (longint r = last; r >= 0 && r > last - 64 * 32; r--) begin
      if (phy.lanes[l].bit_tx[r] == tx) return r;
    end
    return -1;
  endfunction

  // the marker's last bit lies in the lane's word `ahead` words after the next one it sends, or
  // before it for a negative count
  function automatic bit marker_end_ahead(int unsigned l, int ahead);
    int unsigned k;
    longint first = phy.lanes[l].tx_position() + 32 * ahead;
    for (longint i = first; i < first + 32; i++) begin
      if (phy.lanes[l].is_marker_ui(i, k) && k == phy.lanes[l].marker_len - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a delivered word of group 0 against the transmitter: the reference lane's word is one of its
  // received words, and every other lane holds the bits sent with it
  function automatic void check_tx_word(int unsigned lanes, ref longint ref_word);
    int unsigned ref_lane = align_s3[0].ref_lane;
    longint tx;
    if (ref_word < 0) begin
      for (longint w = longint'(phy.lanes[ref_lane].words()) - 1;
           w >= 0 && w >= longint'(phy.lanes[ref_lane].words()) - 24; w--) begin
        if (phy.lanes[ref_lane].word_data[w] == aligned_word_s3[ref_lane].data) begin
          ref_word = w;
          break;
        end
      end
      check(ref_word >= 0, $sformatf("reference lane %0d word %08h is none of its last received words",
                                     ref_lane, aligned_word_s3[ref_lane].data));
      if (ref_word < 0) return;
    end else begin
      ref_word++;
      check(aligned_word_s3[ref_lane].data == phy.lanes[ref_lane].word_data[ref_word],
            $sformatf("reference lane %0d data %08h, received word %0d is %08h", ref_lane,
                      aligned_word_s3[ref_lane].data, ref_word, phy.lanes[ref_lane].word_data[ref_word]));
    end
    tx = phy.lanes[ref_lane].bit_tx[32 * ref_word];
    for (int unsigned l = 0; l < lanes; l++) begin
      longint r = received_at(l, tx);
      bit [31:0] data;
      check(r >= 0, $sformatf("lane %0d never received transmitted bit %0d", l, tx));
      if (r < 0) continue;
      for (int k = 0; k < 32; k++) data[k] = phy.lanes[l].rx_data_bit(r + k);
      check(aligned_word_s3[l].valid && aligned_word_s3[l].data == data,
            $sformatf("lane %0d aligned data %08h, transmitted with reference word %0d: %08h", l,
                      aligned_word_s3[l].data, ref_word, data));
    end
  endfunction

  // a held group whose lanes drop a word in every cycle is realigned a few words before a marker
  // ends on a dropping lane, and a common gap follows the hit of the last lane, so that settle
  // discards few words; the FIFO of a dropping lane holds stale words before its hit word, which
  // must never reach an aligned word
  task automatic test_realign_drop();
    localparam int unsigned LANES_USED = 4;
    localparam int unsigned PERIOD = 40;
    bit [63:0] marker = random_marker();
    int unsigned early_skew = $urandom_range(31);
    phy.lanes[0].skew_ui = 200 + $urandom_range(56);
    for (int l = 1; l < LANES_USED; l++) phy.lanes[l].skew_ui = early_skew;
    phy_group(0, LANES_USED, marker, 64, PERIOD, 100, 0);
    apply_reset(4);
    run(3);
    enable_group(0, make_group(0, LANES_USED, marker, 64, 0, 1'b0));
    run_until_locked(0, 600);
    run(50);

    // the stopped lane loses words and its group drops words, which the bench's count of
    // unread words leaves out, so the group is checked against the transmitter alone
    loose[0]       = 1'b1;
    loose_start[0] = cycle;
    spurious[0]    = 1'b1;

    for (int trial = 0; trial < 18; trial++) begin
      int ahead = trial % 3 - 3;
      int gap_after = (trial / 3) % 3 + 3;
      int unsigned wait_cycles = 0;
      longint ref_word = -1;
      int words = 0;

      // lane 0 stops, the others fill to 16 unread words and then drop every word until the
      // realign, and lane 0 resumes right after it
      phy.lanes[0].stopped = 1'b1;
      run(40);
      check(align_s3[0].state == ALIGN_LOCKED && align_s3[0].lost,
            $sformatf("trial %0d: group 0 is not held lost before the realign", trial));
      while (!marker_end_ahead(1, ahead)) begin
        step();
        if (++wait_cycles > 2 * PERIOD) $fatal(1, "%s: no marker on lane 1", test_name);
      end
      realign[0] = 1'b1;
      step();
      phy.lanes[0].stopped = 1'b0;

      // all lanes pause once the marker of lane 0 is in
      wait_cycles = 0;
      while (!marker_end_ahead(0, -gap_after)) begin
        step();
        if (++wait_cycles > 2 * PERIOD) $fatal(1, "%s: no marker on lane 0", test_name);
      end
      phy.set_domain(0, LANES_USED, 0, 0, 0);
      run(30);
      phy.set_domain(0, LANES_USED, 0, 100, 0);

      wait_cycles = 0;
      while (words < 40) begin
        step();
        if (align_s3[0].state == ALIGN_LOCKED && align_s3[0].word_valid && !align_s3[0].lost) begin
          check_tx_word(LANES_USED, ref_word);
          words++;
        end
        if (++wait_cycles > 1000) begin
          fail($sformatf("trial %0d: group 0 did not lock again", trial));
          break;
        end
      end
      $display("%s: trial %0d realigned %0d words before a marker end, gap %0d words after it, %0d words checked",
               test_name, trial, -ahead, gap_after, words);
    end
  endtask

  // no marker instance between lane 1 and 1200 UI ahead of lane 0
  function automatic bit markers_clear();
    int unsigned k;
    for (longint i = phy.lanes[1].tx_position() - 64; i < phy.lanes[0].tx_position() + 1200; i++) begin
      if (phy.lanes[0].is_marker_ui(i, k)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // placements of the marker around the last dropped word d: first bit in d, last bit in d, first
  // bit in d+1, and first bit in d+2 at offsets 0 and 1, whose hit words are d+3 (the last that
  // the drop refuses) and d+4
  function automatic longint drop_marker_first(int unsigned placement, int unsigned between, longint last);
    int unsigned begins[4] = '{0, 11, 31, 20};
    int unsigned ends[4] = '{31, 0, 17, 9};
    int unsigned afters[4] = '{0, 6, 30, 1};
    case (placement)
      0: return 32 * last + begins[between];
      1: return 32 * last + ends[between] - 63;
      2: return 32 * (last + 1) + afters[between];
      3: return 32 * (last + 2);
      default: return 32 * (last + 2) + 1;
    endcase
  endfunction

  // a held group of lanes 0 and 1 drops lane 0 words, and a realign follows the last dropped word
  // d after `between` more lane 0 words, with a marker placed around d. Each lane is its own gap
  // domain, so that a rate of 0 holds a lane without losing its bits.
  task automatic test_drop_realign(int unsigned between);
    localparam int unsigned PERIOD = 100;
    localparam int unsigned PLACEMENTS = 5;
    bit [63:0] marker = random_marker();
    int unsigned refused_rounds = 0;
    int unsigned counted_rounds = 0;
    phy.lanes[0].skew_ui = 0;
    phy.lanes[1].skew_ui = 96 + $urandom_range(96);
    for (int l = 0; l < 2; l++) begin
      phy.lanes[l].invert    = $urandom_range(1);
      lane_cfg[l].invert     = phy.lanes[l].invert;
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].msb_first  = phy.lanes[l].msb_first;
      phy.set_domain(l, 1, l, 100, 0);
    end
    phy.set_marker(0, 2, marker, 64, PERIOD, 2048 + $urandom_range(32 * PERIOD));
    apply_reset(4);
    run(3);
    enable_group(0, make_group(0, 2, marker, 64, 0, 1'b0));
    run_until_locked(0, 600);
    run(50);

    for (int unsigned placement = 0; placement < PLACEMENTS; placement++) begin
      int unsigned drops = 1 + (between + placement) % 2;
      int unsigned dropped = model.dropped_count[0];
      int unsigned ignored = model.ignored_hits[0];
      int unsigned margin;
      int unsigned wait_count = 0;
      longint next_word;
      longint last;
      longint first;
      longint hit_word;
      bit in_search;
      bit refused;
      string outcome;
      string what;

      while (!markers_clear()) begin
        step();
        if (++wait_count > 8 * PERIOD) $fatal(1, "%s: the marker never clears", test_name);
      end

      // lane 1 held until lane 0 holds 13 or 14 unread words, then both held
      phy.domain_rate[1] = 0;
      slipped[0] = 1'b1;
      wait_count = 0;
      while (model.lane_unread[0] < FIFO_DEPTH - 3) begin
        step();
        if (++wait_count > 40) $fatal(1, "%s: lane 0 never fills", test_name);
      end
      phy.domain_rate[0] = 0;
      run(2);
      margin = FIFO_DEPTH - model.lane_unread[0];
      if (margin < 2 || margin > 4) $fatal(1, "%s: lane 0 held at %0d unread words", test_name, model.lane_unread[0]);

      // the marker placed before its words are sent
      next_word = phy.lanes[0].words();
      last      = next_word + margin + drops - 1;
      first     = drop_marker_first(placement, between, last);
      hit_word  = pho_ref_align::floor_div(first + 63, 32);
      in_search = hit_word > last + between;
      refused   = in_search && hit_word <= last + 3;
      if (!in_search) outcome = "before the search";
      else if (refused) outcome = "refused";
      else outcome = "counted";
      what = $sformatf("%0d dropped, realign %0d words later, marker at bit %0d of d, hit word d+%0d %s", drops,
                       between, first - 32 * last, hit_word - last, outcome);
      $display("%s: cycle %0d: %s, last dropped word %0d", test_name, cycle, what, last);
      phy.set_marker(0, 2, marker, 64, PERIOD, phy.lanes[0].tx_position() + first - 32 * next_word);

      // words up to 16 unread kept, then the drops, lane 1 alone for a word, then lane 0 again
      phy.domain_rate[0] = 100;
      run(margin + drops);
      phy.domain_rate[0] = 0;
      phy.domain_rate[1] = 100;
      step();
      if (between != 0) begin
        phy.domain_rate[0] = 100;
        run(between);
        phy.domain_rate[0] = 0;
      end
      step();
      check(model.dropped_count[0] - dropped == drops && model.dropped_word[0] == last && model.lost[0],
            $sformatf("stimulus: %s: %0d words dropped, the last %0d, lost %0b, wanted %0d up to word %0d", what,
                      model.dropped_count[0] - dropped, model.dropped_word[0], model.lost[0], drops, last));

      // realign while lane 0 is held, then the skew restored
      realign[0] = 1'b1;
      run(2);
      check(model.state[0] == ALIGN_SEARCH && longint'(phy.lanes[0].words()) - 1 - last == between,
            $sformatf("stimulus: %s: %0d lane 0 words between the last drop and the realign", what,
                      longint'(phy.lanes[0].words()) - 1 - last));
      while (phy.lanes[0].words() > phy.lanes[1].words()) step();
      phy.domain_rate[0] = 100;

      run_until_locked(0, 1500);
      check(model.ignored_hits[0] - ignored == int'(refused),
            $sformatf("%s: %0d lane 0 hits ignored", what, model.ignored_hits[0] - ignored));
      check((model.lane_marker[0] == first) == (in_search && !refused),
            $sformatf("%s: lane 0 locked on the marker at bit %0d, the placed one is at %0d", what,
                      model.lane_marker[0], first));
      if (refused) refused_rounds++;
      if (in_search && !refused) counted_rounds++;
      $display("%s: cycle %0d: lock on lane 0 marker bit %0d, %0d alignment errors so far", test_name, cycle,
               model.lane_marker[0], model.error_count[0]);
      run(100);
    end
    check(counted_rounds > 0 && (between == 3 || refused_rounds > 0),
          $sformatf("stimulus: %0d rounds with a refused hit and %0d with a counted one", refused_rounds,
                    counted_rounds));
  endtask

  // a restarted search whose last lane to hit stops right after its hit, so the others fill
  // during settle, where every cycle drains no word while the stopped lane holds one
  task automatic settle_fill(int unsigned g, int unsigned target, output longint resume_cycle);
    int most;
    int fewest;
    int unsigned stopped_lane;
    realign[g] = 1'b1;
    run_until_state(g, ALIGN_SETTLE, 800);
    void'(lane_unread_most(g, fewest, stopped_lane));
    phy.lanes[stopped_lane].stopped = 1'b1;
    slipped[g] = 1'b1;
    do begin
      step();
      most = lane_unread_most(g, fewest, stopped_lane);
      if (model.state[g] != ALIGN_SETTLE) $fatal(1, "%s: group %0d left settle at %0d unread words",
                                                  test_name, g, most);
    end while (!(fewest <= 1 && most + 2 >= int'(target)));
    if (most + 2 != int'(target)) begin
      $fatal(1, "%s: group %0d holds %0d unread words in settle, past the target %0d", test_name, g,
             most + 2, target);
    end
    phy.lanes[stopped_lane].stopped = 1'b0;
    resume_cycle = cycle + 1;
    step();
    step();
    most = lane_unread_most(g, fewest, stopped_lane);
    check(most == int'(target) || (target > FIFO_DEPTH && model.state[g] == ALIGN_SEARCH),
          $sformatf("stimulus: group %0d peak of %0d unread words in settle, expected %0d", g, most,
                    target));
  endtask

  // a lane stopped during a search keeps its group searching until the window closes, and the
  // lanes that hit stay within 14 unread words, so 15 to 18 unread words cannot occur there
  task automatic test_fifo_search();
    bit [63:0] marker = random_marker();
    int peak = 0;
    for (int l = 0; l < 4; l++) phy.lanes[l].skew_ui = (l == 3) ? 256 : $urandom_range(32);
    phy_group(0, 4, marker, 64, 20, 100, 0);
    apply_reset(4);
    run(3);
    phy.lanes[3].stopped = 1'b1;
    enable_group(0, make_group(0, 4, marker, 64, 0, 1'b1));
    for (int c = 0; c < 300; c++) begin
      int fewest;
      int unsigned low_lane;
      step();
      if (model.state[0] == ALIGN_SEARCH) begin
        int most = lane_unread_most(0, fewest, low_lane);
        if (most > peak) peak = most;
      end
    end
    phy.lanes[3].stopped = 1'b0;
    check(peak >= 12 && peak <= 14 && model.error_count[0] >= 3 && model.lock_count[0] == 0,
          $sformatf("stimulus: search peak of %0d unread words, %0d errors", peak, model.error_count[0]));
    $display("%s: peak of %0d unread words while searching, %0d window errors", test_name, peak,
             model.error_count[0]);
    run_until_locked(0, 600);
    run(100);
  endtask

  // idle runs past the saturation of the ingress gap count (511 cycles) with the largest down
  // limit, with down detection off and with a small limit, then resumed; the down flag of every
  // cycle is checked against the model
  task automatic test_ingress_gap();
    int unsigned idle[3] = '{600, 511, 1500};
    bit [63:0] marker = random_marker();
    phy_group(0, 4, marker, 64, 20, 100, 0);
    lane_cfg[0].down_limit = '1;
    lane_cfg[1].down_limit = 0;
    lane_cfg[2].down_limit = 1 + $urandom_range(20);
    lane_cfg[3].down_limit = '1;
    apply_reset(4);
    run(20);
    foreach (idle[k]) begin
      for (int l = 0; l < 3; l++) phy.lanes[l].stopped = 1'b1;
      run(idle[k]);
      check(model.lane_down[0] && !model.lane_down[1] && model.lane_down[2] && !model.lane_down[3],
            $sformatf("stimulus: down flags %0b%0b%0b%0b after %0d idle cycles", model.lane_down[3],
                      model.lane_down[2], model.lane_down[1], model.lane_down[0], idle[k]));
      for (int l = 0; l < 3; l++) phy.lanes[l].stopped = 1'b0;
      run(3);
      check(!model.lane_down[0] && !model.lane_down[2], "stimulus: down flag held after the resume");
      run(40);
    end
    $display("%s: idle runs of 600, 511 and 1500 cycles", test_name);
  endtask

  task automatic run_until_state(int unsigned g, pho_align_state_e state, int unsigned limit);
    int unsigned count = 0;
    while (model.state[g] != state && count < limit) begin
      step();
      count++;
    end
    if (model.state[g] != state) $fatal(1, "%s: group %0d never reached %s", test_name, g, state.name());
  endtask

  task automatic test_markers();
    bit [63:0] marker[GROUPS];
    pho_group_cfg_t c;
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < LANES; l++) begin
      phy.lanes[l].skew_ui   = $urandom_range(256);
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].msb_first  = phy.lanes[l].msb_first;
    end

    // one group of every lane, realign and disable while settling
    phy_group(0, 16, marker[0], 64, 20, 96, 10);
    apply_reset(4);
    run(3);
    c = make_group(0, 16, marker[0], 64, 20, 1'b1);
    enable_group(0, c);
    run_until_locked(0, 800);
    run(200);
    realign[0] = 1'b1;
    run_until_state(0, ALIGN_SETTLE, 800);
    run($urandom_range(15));
    realign[0] = 1'b1;
    run_until_state(0, ALIGN_SETTLE, 800);
    run($urandom_range(15));
    disable_group(0);
    run(3);
    enable_group(0, c);
    run_until_locked(0, 800);
    run(200);
    disable_group(0);
    run(2);

    // short, clamped and masked markers, and a group with the monitor off
    phy_group(0, 4, marker[0], 12, 20, 95, 10);
    phy_group(4, 4, marker[1], 8, 20, 100, 0);
    phy_group(8, 4, marker[2], 64, 20, 95, 10);
    phy_group(12, 4, marker[3], 40, 25, 95, 10);
    for (int g = 0; g < 2; g++) spurious[g] = 1'b1;
    enable_group(0, make_group(0, 4, marker[0], 12, 20, 1'b1));
    run(1);
    c = make_group(4, 4, marker[1], 8, 20, 1'b1);
    c.marker_len = 3;
    enable_group(1, c);
    c = make_group(8, 4, marker[2], 64, 20, 1'b0);
    c.marker_len = 100;
    c.marker_mask = {$urandom(), $urandom()} | {$urandom(), $urandom()};
    enable_group(2, c);
    enable_group(3, make_group(12, 4, marker[3], 40, 0, 1'b0));
    run_until_locked(2, 800);
    run_until_locked(3, 800);
    run(300);
    phy.lanes[14].slip(1'b0);
    slipped[3] = 1'b1;
    run(1200);
    check(model.loss_count[3] == 0 && model.lock_count[2] >= 1, "stimulus: monitor off or masked marker");
  endtask

  task automatic test_random();
    int unsigned first = 0;
    int unsigned sizes[GROUPS];
    int unsigned rates[GROUPS] = '{100, 95, 90, 85};
    pho_group_cfg_t c[GROUPS];

    // random partition of the lanes
    sizes[0] = 1 + $urandom_range(6);
    sizes[1] = 1 + $urandom_range(5);
    sizes[2] = 1 + $urandom_range(3);
    sizes[3] = LANES - sizes[0] - sizes[1] - sizes[2];
    for (int l = 0; l < LANES; l++) begin
      phy.lanes[l].skew_ui   = $urandom_range(256);
      phy.lanes[l].invert    = $urandom_range(1);
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].invert     = phy.lanes[l].invert;
      lane_cfg[l].msb_first  = phy.lanes[l].msb_first;
      lane_cfg[l].down_limit = $urandom_range(1) ? 0 : 40 + $urandom_range(200);
    end
    for (int g = 0; g < GROUPS; g++) begin
      bit [63:0] marker = random_marker();
      int unsigned len = 40 + $urandom_range(24);
      int unsigned period = 20 + $urandom_range(20);
      phy_group(first, sizes[g], marker, len, period, rates[g], 5 + $urandom_range(10));
      c[g] = make_group(first, sizes[g], marker, len, (g == 3) ? 0 : period, $urandom_range(1));
      first += sizes[g];
    end
    apply_reset(8);
    run(20);

    for (int g = 0; g < GROUPS; g++) begin
      enable_group(g, c[g]);
      run(1 + $urandom_range(40));
    end
    run(400);

    // a write to an enabled group is ignored
    group_cfg[0].marker = ~group_cfg[0].marker;
    group_cfg[1].first_lane = 0;
    run(300);

    // realign, then disable and enable again with a new marker
    realign[1] = 1'b1;
    run(200 + $urandom_range(100));
    disable_group(2);
    run(5);
    begin
      bit [63:0] marker = random_marker();
      int unsigned period = 24;
      phy_group(c[2].first_lane, c[2].lane_count, marker, 64, period, rates[2], 10);
      c[2] = make_group(c[2].first_lane, c[2].lane_count, marker, 64, period, 1'b1);
      group_cfg[2] = c[2];
    end
    run(3);
    enable_group(2, c[2]);
    run(900);

    for (int g = 0; g < GROUPS; g++) begin
      check(model.lock_count[g] >= 1 && model.word_count[g] >= 100,
            $sformatf("stimulus: group %0d locked %0d times, %0d words", g, model.lock_count[g],
                      model.word_count[g]));
    end
    check(model.lock_count[1] >= 2 && model.lock_count[2] >= 2, "stimulus: no lock after realign");
  endtask

  task automatic test_phases();
    bit [63:0] marker = random_marker();
    int unsigned period = 20 + $urandom_range(8);
    int unsigned ref_skew = 150 + $urandom_range(106);
    pho_group_cfg_t c;

    phy.lanes[0].skew_ui = $urandom_range(40);
    phy.lanes[1].skew_ui = ref_skew - 96;
    phy.lanes[2].skew_ui = $urandom_range(ref_skew - 64);
    phy.lanes[3].skew_ui = ref_skew;
    phy.set_domain(0, 4, 0, 92, 10);
    phy.set_domain(4, 12, 1, 100, 0);
    apply_reset(6);
    run(10);

    for (int p = 0; p < 32; p++) begin
      marker = random_marker();
      disable_group(0);
      phy_restart_markers(0, 4, marker, 64, period, ref_skew, p);
      c = make_group(0, 4, marker, 64, period, p[0]);
      group_cfg[0] = c;
      run(2);
      enable_group(0, c);
      run_until_locked(0, 1000);
      check(model.byte_phase[0] == p && model.ref_lane[0] == 3,
            $sformatf("stimulus: phase %0d gave byte phase %0d reference lane %0d", p, model.byte_phase[0],
                      model.ref_lane[0]));
      run(3 * period + $urandom_range(20));
    end
  endtask

  task automatic test_limits();
    // 0 and 1: 256 UI with the jitter on the late lane or on the early lane
    phy.lanes[0].skew_ui = 0;
    phy.lanes[1].skew_ui = 256;
    phy.lanes[2].skew_ui = 0;
    phy.lanes[3].skew_ui = 256;
    phy.set_domain(0, 2, 0, 96, 30);
    phy.set_domain(2, 2, 2, 96, 30);
    phy.lane_jitter[0] = 1'b0;
    phy.lane_jitter[3] = 1'b0;

    // 2: just over the limit plus the allowance, no gaps
    phy.lanes[4].skew_ui = 0;
    phy.lanes[5].skew_ui = 321;
    phy.set_domain(4, 2, 4, 100, 0);

    // 3: ten lanes up to 256 UI apart
    for (int l = 6; l < 16; l++) phy.lanes[l].skew_ui = $urandom_range(256);
    phy.lanes[6 + $urandom_range(4)].skew_ui = 0;
    phy.lanes[11 + $urandom_range(4)].skew_ui = 256;
    phy.set_domain(6, 10, 6, 97, 10);

    begin
      bit [63:0] marker[GROUPS];
      for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
      phy_group(0, 2, marker[0], 64, 20, 96, 30);
      phy_group(2, 2, marker[1], 64, 20, 96, 30);
      phy_group(4, 2, marker[2], 64, 40, 100, 0);
      phy_group(6, 10, marker[3], 64, 20, 97, 10);
      apply_reset(5);
      run(5);
      enable_group(0, make_group(0, 2, marker[0], 64, 20, 1'b1));
      enable_group(1, make_group(2, 2, marker[1], 64, 20, 1'b0));
      enable_group(2, make_group(4, 2, marker[2], 64, 40, 1'b1));
      enable_group(3, make_group(6, 10, marker[3], 64, 20, 1'b1));
    end
    run(2500);

    check(model.lock_count[0] >= 1 && model.lock_count[1] >= 1 && model.lock_count[3] >= 1,
          "stimulus: a group at 256 UI did not lock");
    check(model.loss_count[0] == 0 && model.loss_count[1] == 0 && model.loss_count[3] == 0,
          "stimulus: a group at 256 UI lost alignment");
    check(model.lock_count[2] == 0 && model.error_count[2] >= 3,
          $sformatf("stimulus: 321 UI gave %0d locks and %0d errors", model.lock_count[2],
                    model.error_count[2]));
    check(model.ref_lane[0] == 1 && model.lane_skew[0] >= 192 && model.lane_skew[0] <= 320,
          $sformatf("stimulus: group 0 reference lane %0d skew %0d", model.ref_lane[0], model.lane_skew[0]));
    check(model.ref_lane[1] == 3 && model.lane_skew[2] >= 192 && model.lane_skew[2] <= 320,
          $sformatf("stimulus: group 1 reference lane %0d skew %0d", model.ref_lane[1], model.lane_skew[2]));
  endtask

  task automatic test_pairing();
    bit [63:0] marker = random_marker();
    pho_group_cfg_t c;

    phy.lanes[0].skew_ui = 0;
    phy.lanes[1].skew_ui = 96;
    phy.lanes[2].skew_ui = 200;
    phy.set_domain(0, 3, 0, 100, 0);
    phy.set_domain(3, 13, 3, 100, 0);
    phy_group(0, 3, marker, 64, 20, 100, 0);
    phy_group(3, 13, random_marker(), 64, 20, 100, 0);
    apply_reset(4);
    run(7);

    // a start in every cycle of the marker period, no gaps
    c = make_group(0, 3, marker, 64, 20, 1'b0);
    for (int k = 0; k < 20; k++) begin
      enable_group(0, c);
      run(100);
      disable_group(0);
      run(1);
    end
    check(model.error_count[0] >= 2, "stimulus: no wrong pairing in the sweep");
    check(model.lock_count[0] == 20, $sformatf("stimulus: %0d locks in the sweep", model.lock_count[0]));

    // and with gaps, at random points
    phy.set_domain(0, 3, 0, 92, 10);
    for (int k = 0; k < 12; k++) begin
      enable_group(0, c);
      run(120 + $urandom_range(20));
      disable_group(0);
      run(1 + $urandom_range(20));
    end

    // short period, then the shortest legal one
    group_cfg[1] = make_group(4, 2, marker, 64, MIN_MARKER_PERIOD - 1, 1'b0);
    run(2);
    enable_group(1, group_cfg[1]);
    run(10);
    check(model.state[1] == ALIGN_DISABLED && model.refused_count[1] == 1, "stimulus: period 19 not refused");
    disable_group(1);
    run(2);
    group_cfg[1].marker_period = MIN_MARKER_PERIOD;
    enable_group(1, group_cfg[1]);
    run(5);
    check(model.state[1] != ALIGN_DISABLED, "stimulus: period 20 refused");

    // realign of a disabled group is ignored
    realign[2] = 1'b1;
    run(3);

    // overlap, range and empty group
    enable_group(0, c);
    run(3);
    enable_group(2, make_group(2, 2, marker, 64, 0, 1'b0));
    run(3);
    disable_group(2);
    run(2);
    enable_group(2, make_group(14, 3, marker, 64, 0, 1'b0));
    run(3);
    disable_group(2);
    run(2);
    enable_group(3, make_group(8, 0, marker, 64, 0, 1'b0));
    run(3);
    disable_group(3);
    run(2);
    enable_group(3, make_group(4, 3, marker, 64, 0, 1'b0));
    run(3);
    disable_group(3);
    run(2);
    check(model.refused_count[2] == 2 && model.refused_count[3] == 2, "stimulus: overlap not refused");
    enable_group(3, make_group(6, 10, phy.lanes[6].marker, 64, 20, 1'b0));
    run(200);
    check(model.lock_count[3] >= 1, "stimulus: group 3 did not lock");

    // two enables in one cycle, the new ranges clear of each other and of the
    // range that group 3 had before
    disable_group(3);
    run(3);
    enable_group(2, make_group(6, 6, phy.lanes[6].marker, 64, 20, 1'b0));
    enable_group(3, make_group(12, 4, phy.lanes[12].marker, 64, 20, 1'b0));
    run(200);
    check(model.lock_count[2] >= 1 && model.lock_count[3] >= 2, "stimulus: groups 2 and 3 did not lock");

    // and with the lower group moving onto the range the other one had
    disable_group(0);
    disable_group(1);
    run(3);
    phy_group(0, 6, marker, 64, 20, 100, 0);
    enable_group(0, make_group(3, 3, marker, 64, 20, 1'b0));
    enable_group(1, make_group(0, 3, marker, 64, 20, 1'b0));
    run(2);
    check(model.state[0] != ALIGN_DISABLED && model.state[1] != ALIGN_DISABLED, "stimulus: enable refused");
    run_until_locked(0, 800);
    run_until_locked(1, 800);
    run(100);
  endtask

  task automatic test_slip();
    bit [63:0] marker[GROUPS];
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < 12; l++) phy.lanes[l].skew_ui = $urandom_range(256);
    for (int l = 12; l < 16; l++) phy.lanes[l].skew_ui = $urandom_range(64);
    for (int l = 8; l < 16; l++) lane_cfg[l].down_limit = (l < 12) ? 4 : 6;
    phy_group(0, 4, marker[0], 64, 24, 92, 10);
    phy_group(4, 4, marker[1], 64, 20, 95, 10);
    phy_group(8, 4, marker[2], 48, 20, 100, 0);
    phy_group(12, 4, marker[3], 64, 20, 100, 0);
    apply_reset(6);
    run(3);
    enable_group(0, make_group(0, 4, marker[0], 64, 24, 1'b1));
    enable_group(1, make_group(4, 4, marker[1], 64, 20, 1'b0));
    enable_group(2, make_group(8, 4, marker[2], 48, 20, 1'b1));
    enable_group(3, make_group(12, 4, marker[3], 64, 20, 1'b0));
    for (int g = 0; g < GROUPS; g++) run_until_locked(g, 600);
    run(100);

    // drop a bit with auto-realign
    phy.lanes[2].slip(1'b0);
    slipped[0] = 1'b1;
    run(150);
    check(model.loss_count[0] == 1, "stimulus: no loss after the first slip");
    run_until_locked(0, 600);

    // repeat a bit without auto-realign, then the realign command
    phy.lanes[5].slip(1'b1);
    slipped[1] = 1'b1;
    run(150);
    check(model.loss_count[1] == 1 && model.lost[1], "stimulus: lost flag not held");
    run(60);
    realign[1] = 1'b1;
    run(1);
    run_until_locked(1, 600);

    // a stopped lane goes down
    phy.lanes[9].stopped = 1'b1;
    run(60);
    phy.lanes[9].stopped = 1'b0;
    check(model.loss_count[2] == 1, "stimulus: no loss for the stopped lane");
    run_until_locked(2, 600);

    // down without auto-realign, realign before the other lanes fill up
    phy.lanes[13].stopped = 1'b1;
    run(9);
    check(model.lost[3], "stimulus: stopped lane not lost");
    realign[3] = 1'b1;
    run(30);
    phy.lanes[13].stopped = 1'b0;
    run_until_locked(3, 600);

    // realign in the cycle in which the lane goes down
    phy.lanes[13].stopped = 1'b1;
    run(lane_cfg[13].down_limit + 1);
    realign[3] = 1'b1;
    run(30);
    phy.lanes[13].stopped = 1'b0;
    check(model.loss_count[3] == 2 && model.state[3] == ALIGN_SEARCH, "stimulus: realign in the loss cycle");
    run_until_locked(3, 600);

    // a slip on the reference lane
    phy.lanes[model.ref_lane[0]].slip($urandom_range(1));
    slipped[0] = 1'b1;
    run(150);
    check(model.loss_count[0] == 2, "stimulus: no loss after the slip on the reference lane");
    run(300);
  endtask

  task automatic test_reset();
    bit [63:0] marker[GROUPS];
    int unsigned first = 0;
    for (int l = 0; l < LANES; l++) begin
      phy.lanes[l].skew_ui = $urandom_range(256);
      phy.lanes[l].invert  = $urandom_range(1);
      lane_cfg[l].invert   = phy.lanes[l].invert;
    end
    for (int g = 0; g < GROUPS; g++) begin
      marker[g] = random_marker();
      phy_group(4 * g, 4, marker[g], 64, 20 + g, 94, 10);
    end
    apply_reset(5);
    run(4);
    for (int g = 0; g < GROUPS; g++) enable_group(g, make_group(4 * g, 4, marker[g], 64, 20 + g, 1'b1));
    for (int g = 0; g < GROUPS; g++) run_until_locked(g, 600);
    run(50 + $urandom_range(50));

    // reset in traffic, then align again with other lane settings
    for (int l = 0; l < LANES; l++) begin
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].msb_first  = phy.lanes[l].msb_first;
    end
    apply_reset(3 + $urandom_range(5));
    run($urandom_range(20));
    for (int g = 0; g < GROUPS; g++) enable_group(g, make_group(4 * g, 4, marker[g], 64, 20 + g, g[0]));
    for (int g = 0; g < GROUPS; g++) run_until_locked(g, 600);
    run(100);

    // reset while searching and settling
    for (int g = 0; g < GROUPS; g++) disable_group(g);
    run(2);
    for (int g = 0; g < GROUPS; g++) enable_group(g, make_group(4 * g, 4, marker[g], 64, 20 + g, 1'b1));
    run(15 + $urandom_range(20));
    apply_reset(2);
    for (int g = 0; g < GROUPS; g++) enable_group(g, make_group(4 * g, 4, marker[g], 64, 20 + g, 1'b0));
    for (int g = 0; g < GROUPS; g++) run_until_locked(g, 600);
    run(200);
    for (int g = 0; g < GROUPS; g++) begin
      check(model.lock_count[g] >= 3, "stimulus: group did not lock after reset");
    end
  endtask

  // frontier windows under differential wander and common gaps: lanes within about a word of
  // each other, so that the latest lane changes often and the frontier falls inside words, and
  // many locks, so that the settle drain is rewound after some of them; 16 lanes in four groups,
  // or 4 lanes in one with more locks
  task automatic test_frontier();
    int unsigned groups = (LANES >= 16) ? GROUPS : 1;
    int unsigned size = LANES / groups;
    int unsigned rates[GROUPS] = '{80, 88, 94, 85};
    int unsigned jitters[GROUPS] = '{40, 25, 15, 35};
    int unsigned rounds = (LANES >= 16) ? 14 : 40;
    pho_group_cfg_t c[GROUPS];
    for (int l = 0; l < LANES; l++) begin
      phy.lanes[l].skew_ui   = ((l % size) == 0) ? $urandom_range(200) : 0;
      phy.lanes[l].invert    = $urandom_range(1);
      phy.lanes[l].msb_first = $urandom_range(1);
      lane_cfg[l].invert     = phy.lanes[l].invert;
      lane_cfg[l].msb_first  = phy.lanes[l].msb_first;
    end
    // the other lanes of a group lie within a word of its first lane
    for (int l = 0; l < LANES; l++) begin
      if ((l % size) != 0) phy.lanes[l].skew_ui = phy.lanes[l - (l % size)].skew_ui + $urandom_range(40);
    end
    for (int g = 0; g < groups; g++) begin
      bit [63:0] marker = random_marker();
      int unsigned period = 20 + $urandom_range(12);
      phy_group(g * size, size, marker, 64, period, rates[g], jitters[g]);
      c[g] = make_group(g * size, size, marker, 64, (g == 1) ? 0 : period, g[0]);
    end
    apply_reset(6);
    run(10);
    for (int g = 0; g < groups; g++) begin
      enable_group(g, c[g]);
      run(1 + $urandom_range(10));
    end
    for (int k = 0; k < rounds; k++) begin
      for (int g = 0; g < groups; g++) run_until_locked(g, 1000);
      run(60 + $urandom_range(60));
      for (int g = 0; g < groups; g++) begin
        realign[g] = 1'b1;
        run(1 + $urandom_range(6));
      end
    end
    for (int g = 0; g < groups; g++) run_until_locked(g, 1000);
    run(200);
    for (int g = 0; g < groups; g++) begin
      check(model.lock_count[g] >= rounds,
            $sformatf("stimulus: group %0d locked %0d times", g, model.lock_count[g]));
    end
    check(partial_windows > 0 && inner_frontiers > 0 && gap_windows > 0,
          $sformatf("stimulus: %0d partial windows, %0d frontiers inside a word, %0d gaps",
                    partial_windows, inner_frontiers, gap_windows));
    check(rewinds > 0, "stimulus: no settle drain was rewound");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "deskew_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20000;

    phy   = new();
    model = new(phy, LANES);
    model.verbose = $test$plusargs("verbose");
    for (int l = 0; l < LANES; l++) phy.lanes[l].keep_tx_index = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      slipped[g]  = 1'b0;
      spurious[g] = 1'b0;
      loose[g]    = 1'b0;
      loose_start[g]     = 0;
      loose_end[g]       = 0;
      unread_max[g]      = 0;
      loose_skew_end[g]  = 0;
      loose_loss_seen[g] = -1;
      loose_lost_seen[g] = -1;
      drop_check[g]      = 1'b0;
      overflow_expected[g] = 1'b0;
      drop_total[g]      = 0;
    end
    running     = 1'b0;
    checks      = 0;
    failures    = 0;
    error_words = 0;
    window_cycles = 0;
    partial_windows = 0;
    inner_frontiers = 0;
    gap_windows = 0;
    first_windows = 0;
    rewinds = 0;
    window_last_valid = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      frontier_last[g]  = -1;
      frontier_fresh[g] = 1'b0;
    end
    cycle       = 0;
    record_from = 1;

    // random inputs while reset is held from time zero
    rst_n     = 1'b0;
    realign   = '0;
    group_cfg = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_cfg[l]  = '0;
      phy_data[l]  = $urandom();
      phy_valid[l] = $urandom_range(1);
    end
    step();

    case (test_name)
      "deskew_random":  test_random();
      "deskew_phases":  test_phases();
      "deskew_limits":  test_limits();
      "deskew_pairing": test_pairing();
      "deskew_slip":    test_slip();
      "deskew_reset":   test_reset();
      "deskew_markers": test_markers();
      "deskew_overflow": test_overflow();
      "deskew_drop_gap": test_drop_gap();
      "deskew_enable_pair": test_enable_pair();
      "deskew_lanes4": test_lanes4_outside();
      "deskew_frontier", "deskew_frontier_lanes4": test_frontier();
      "deskew_prbs_only": test_prbs_only();
      "deskew_fifo_16": test_fifo_limit(FIFO_DEPTH);
      "deskew_fifo_17": test_fifo_limit(FIFO_DEPTH + 1);
      "deskew_fifo_locked": test_fifo_state("locked");
      "deskew_fifo_lost": test_fifo_state("lost");
      "deskew_fifo_settle": test_fifo_state("settle");
      "deskew_fifo_search": test_fifo_search();
      "deskew_ingress_gap": test_ingress_gap();
      "deskew_realign_drop": test_realign_drop();
      "deskew_drop_realign_0": test_drop_realign(0);
      "deskew_drop_realign_1": test_drop_realign(1);
      "deskew_drop_realign_2": test_drop_realign(2);
      "deskew_drop_realign_3": test_drop_realign(3);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // drain the pipeline
    run(STAGE_ALIGNED + STATUS_SLACK + 2);

    $display("%s: %0d checks, %0d failures, locks %0d %0d %0d %0d, words %0d %0d %0d %0d", test_name, checks,
             failures, model.lock_count[0], model.lock_count[1], model.lock_count[2], model.lock_count[3],
             model.word_count[0], model.word_count[1], model.word_count[2], model.word_count[3]);
    $display("%s: %0d lane windows checked for their error windows", test_name, error_words);
    $display("%s: %0d group windows, %0d first, %0d with a frontier inside a word, %0d partial, %0d gaps, %0d rewinds",
             test_name, window_cycles, first_windows, inner_frontiers, partial_windows, gap_windows, rewinds);
    // a test that delivers aligned words must have checked their error vectors
    for (int g = 0; g < GROUPS; g++) begin
      if (model.word_count[g] > 0 && error_words == 0) fail("no error vector checked beside a word");
    end
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%s: %0d failures", test_name, failures);
    $finish;
  end

endmodule
