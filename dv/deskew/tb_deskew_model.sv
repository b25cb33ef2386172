package pho_deskew_model_tb_pkg;
  `include "pho_phy_lane.svh"
  `include "pho_ref_align.svh"
endpackage

module tb_deskew_model;
  import pho_pkg::*;
  import pho_deskew_model_tb_pkg::*;

  pho_phy       phy;
  pho_ref_align model;
  longint       cycle;
  int unsigned  checks;
  int unsigned  failures;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("model self-test: %s", what);
    end
  endfunction

  function automatic void start();
    phy   = new();
    model = new(phy);
    cycle = 0;
    for (int l = 0; l < 16; l++) phy.lanes[l].keep_tx_index = 1'b1;
  endfunction

  function automatic pho_group_cfg_t group_cfg(int unsigned first, int unsigned count, bit [63:0] marker,
                                               int unsigned period, bit auto_realign);
    pho_group_cfg_t c;
    c = '0;
    c.enable        = 1'b1;
    c.auto_realign  = auto_realign;
    c.first_lane    = first;
    c.lane_count    = count;
    c.marker_len    = 64;
    c.marker        = marker;
    c.marker_mask   = '1;
    c.marker_period = period;
    return c;
  endfunction

  // one reference cycle with the PHY's own gap schedule
  function automatic void tick();
    logic [15:0][31:0] data;
    logic [15:0] valid;
    cycle++;
    phy.drive(cycle, 1'b1, data, valid);
    model.step(cycle);
  endfunction

  // one reference cycle with the valid pattern given per lane
  function automatic void tick_valid(logic [15:0] valid);
    cycle++;
    for (int l = 0; l < 16; l++) begin
      if (valid[l]) void'(phy.lanes[l].deliver(cycle, 1'b1));
    end
    model.step(cycle);
  endfunction

  // latest sampling of the words that carry the tx UI of aligned bit 31
  function automatic longint pop_cycle_from_tx(int unsigned g, longint n);
    longint latest = -1;
    longint tx = phy.lanes[model.ref_lane[g]].rx_tx_index(32 * n + 31);
    for (int l = 0; l < 16; l++) begin
      if (!model.in_group(g, l)) continue;
      for (int w = phy.lanes[l].words() - 1; w >= 0; w--) begin
        longint found = -1;
        for (int k = 0; k < 32; k++) begin
          if (phy.lanes[l].rx_tx_index(32 * w + k) == tx) found = w;
        end
        if (found >= 0) begin
          if (phy.lanes[l].word_cycle[w] > latest) latest = phy.lanes[l].word_cycle[w];
          break;
        end
      end
    end
    return latest;
  endfunction

  // words that pop are aligned to the transmitter and pop at the latest sampling
  function automatic void check_words(int unsigned g);
    string why;
    bit aligned;
    if (model.word_index[g] < 0) return;
    aligned = model.aligned_to_tx(g, why);
    check(aligned, why);
    check(pop_cycle_from_tx(g, model.word_index[g]) == cycle,
          $sformatf("group %0d word %0d popped at %0d, tx view says %0d", g, model.word_index[g],
                    cycle, pop_cycle_from_tx(g, model.word_index[g])));
  endfunction

  task automatic skew_case(int unsigned lead_lane, int unsigned skew, int unsigned rate,
                           int unsigned jitter, int unsigned period, bit expect_lock);
    bit [63:0] marker = {$urandom(), $urandom()};
    bit seen_lock = 1'b0;
    start();
    phy.lanes[lead_lane].skew_ui = 0;
    phy.lanes[1 - lead_lane].skew_ui = skew;
    phy.set_marker(0, 2, marker, 64, period, 7 + $urandom_range(31));
    phy.set_domain(0, 2, 0, rate, jitter);
    repeat (5) tick();
    model.cfg_port[0] = group_cfg(0, 2, marker, period, 1'b1);
    repeat (400) begin
      tick();
      check_words(0);
      if (model.align[0].state == ALIGN_LOCKED && !seen_lock) begin
        int expected = (lead_lane == 0) ? int'(skew) : -int'(skew);
        seen_lock = 1'b1;
        check(model.ref_lane[0] == 1 - lead_lane, $sformatf("skew %0d: reference lane %0d", skew,
                                                           model.ref_lane[0]));
        check(model.lane_skew[1 - lead_lane] == 0, "reference lane skew not 0");
        if (jitter == 0) begin
          check(model.lane_skew[lead_lane] == int'(skew),
                $sformatf("skew %0d measured %0d", skew, model.lane_skew[lead_lane]));
        end else begin
          check(model.lane_skew[lead_lane] <= int'(skew) + 64 &&
                model.lane_skew[lead_lane] >= int'(skew) - 64,
                $sformatf("skew %0d measured %0d", skew, model.lane_skew[lead_lane]));
        end
        check(model.byte_phase[0] == ((phy.lanes[0].marker_start + phy.lanes[1 - lead_lane].skew_ui) & 31),
              $sformatf("byte phase %0d", model.byte_phase[0]));
      end
      check(!(model.align[0].state == ALIGN_LOCKED && model.align[0].lost), "unexpected loss");
    end
    check(seen_lock == expect_lock, $sformatf("skew %0d rate %0d jitter %0d: lock %0d", skew, rate,
                                              jitter, seen_lock));
    if (!expect_lock) check(model.error_count[0] > 0, "no error for a skew over the limit");
    $display("skew case lead %0d skew %0d rate %0d jitter %0d: locks %0d errors %0d words %0d",
             lead_lane, skew, rate, jitter, model.lock_count[0], model.error_count[0],
             model.word_count[0]);
  endtask

  // lane 0 lags one word for lag_cycles of the settle cycles
  task automatic scoring_case(int unsigned lag_cycles, int unsigned expected_ref);
    bit [63:0] marker = {$urandom(), $urandom()};
    longint lock;
    start();
    phy.lanes[0].skew_ui = 0;
    phy.lanes[1].skew_ui = 20;
    phy.set_marker(0, 2, marker, 64, 24, 100);
    model.cfg_port[0] = group_cfg(0, 2, marker, 24, 1'b0);
    while (model.state[0] != ALIGN_SETTLE && cycle < 200) tick_valid(16'h0003);
    check(model.state[0] == ALIGN_SETTLE, "scoring case did not reach settle");
    lock = model.lock_cycle[0];
    for (int c = 1; c <= 16; c++) begin
      if (c == 1 && lag_cycles > 0) tick_valid(16'h0002);
      else if (lag_cycles > 0 && c == lag_cycles + 1) tick_valid(16'h0001);
      else tick_valid(16'h0003);
    end
    check(cycle == lock + 16, "scoring case is off by a cycle");
    check(model.ref_lane[0] == expected_ref, $sformatf("lag %0d: reference lane %0d, expected %0d",
                                                       lag_cycles, model.ref_lane[0], expected_ref));
    check(model.state[0] == ALIGN_LOCKED, "scoring case not locked");
    $display("scoring case lag %0d: reference lane %0d skew %0d %0d", lag_cycles, model.ref_lane[0],
             model.lane_skew[0], model.lane_skew[1]);
    repeat (200) begin
      tick_valid(16'h0003);
      check_words(0);
    end
  endtask

  // a second group locks while the first one settles and must not touch its score
  task automatic scoring_two_groups();
    bit [63:0] marker = {$urandom(), $urandom()};
    bit other_locked = 1'b0;
    start();
    phy.lanes[0].skew_ui = 0;
    phy.lanes[1].skew_ui = 20;
    phy.set_marker(0, 2, marker, 64, 24, 100);
    phy.set_marker(2, 2, marker, 64, 24, 100 + 32 * 5);
    model.cfg_port[0] = group_cfg(0, 2, marker, 24, 1'b0);
    model.cfg_port[1] = group_cfg(2, 2, marker, 24, 1'b0);
    while (model.state[0] != ALIGN_SETTLE && cycle < 200) tick_valid(16'h000f);
    for (int c = 1; c <= 16; c++) begin
      tick_valid(c == 10 ? 16'h000e : 16'h000f);
      if (model.state[1] == ALIGN_SETTLE) other_locked = 1'b1;
    end
    check(other_locked, "two groups: the second group did not lock during the first one's settle");
    check(model.state[0] == ALIGN_LOCKED && model.ref_lane[0] == 1,
          $sformatf("two groups: reference lane %0d, expected 1", model.ref_lane[0]));
  endtask

  task automatic slip_case(bit repeat_bit, bit auto_realign);
    bit [63:0] marker = {$urandom(), $urandom()};
    longint slip_cycle = -1;
    longint loss_cycle = -1;
    start();
    for (int l = 0; l < 3; l++) phy.lanes[l].skew_ui = $urandom_range(200);
    phy.set_marker(0, 3, marker, 64, 20, 50);
    phy.set_domain(0, 3, 0, 90, 10);
    model.cfg_port[0] = group_cfg(0, 3, marker, 20, auto_realign);
    repeat (600) begin
      tick();
      if (slip_cycle < 0) check_words(0);
      if (slip_cycle < 0 && model.lock_count[0] > 0 && cycle > 200) begin
        phy.lanes[1].slip(repeat_bit);
        slip_cycle = cycle;
      end
      if (loss_cycle < 0 && model.loss_event[0]) loss_cycle = cycle;
    end
    check(loss_cycle > slip_cycle && loss_cycle < slip_cycle + 60,
          $sformatf("slip at %0d, loss at %0d", slip_cycle, loss_cycle));
    if (auto_realign) check(model.lock_count[0] >= 2, "no relock after slip");
    else check(model.lost[0] && model.state[0] == ALIGN_LOCKED, "lost flag not held");
    $display("slip case repeat %0d auto %0d: slip %0d loss %0d locks %0d", repeat_bit, auto_realign,
             slip_cycle, loss_cycle, model.lock_count[0]);
  endtask

  task automatic refuse_case();
    bit [63:0] marker = {$urandom(), $urandom()};
    start();
    phy.set_marker(0, 16, marker, 64, 20, 50);
    model.cfg_port[0] = group_cfg(0, 4, marker, 19, 1'b0);
    tick();
    check(model.period_refused[0] && model.state[0] == ALIGN_DISABLED, "period 19 accepted");
    model.cfg_port[1] = group_cfg(4, 4, marker, 20, 1'b0);
    tick();
    check(model.state[1] == ALIGN_SEARCH, "period 20 refused");
    model.cfg_port[2] = group_cfg(7, 2, marker, 0, 1'b0);
    tick();
    check(model.overlap_refused[2] && model.state[2] == ALIGN_DISABLED, "overlap accepted");
    model.cfg_port[3] = group_cfg(12, 5, marker, 0, 1'b0);
    tick();
    check(model.overlap_refused[3], "range over the lanes accepted");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks   = 0;
    failures = 0;

    skew_case(0, 256, 100, 0, 20, 1'b1);
    skew_case(1, 256, 100, 0, 20, 1'b1);
    skew_case(0, 256, 70, 30, 20, 1'b1);
    skew_case(1, 256, 70, 30, 20, 1'b1);
    skew_case(0, 320, 100, 0, 40, 1'b1);
    skew_case(0, 330, 100, 0, 40, 1'b0);
    skew_case(1, 340, 80, 0, 40, 1'b0);
    skew_case(0, 96, 60, 40, 20, 1'b1);
    scoring_case(0, 1);
    scoring_case(5, 1);
    scoring_case(8, 0);
    scoring_case(12, 0);
    scoring_case(16, 0);
    scoring_two_groups();
    slip_case(1'b0, 1'b1);
    slip_case(1'b1, 1'b0);
    refuse_case();

    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "model self-test: %0d of %0d checks failed", failures, checks);
    $finish;
  end

endmodule
