  // levels whose distance or timeout spans a relock of their distance group, group 0 on lanes 0
  // and 1 held lost after bits slipped on lane 0, so that its position steps at the relock by the
  // change of the first lane's lead

  localparam int unsigned RELOCK_PERIOD = 24;
  localparam longint RELOCK_MARKER_START = 1600;
  localparam int unsigned RELOCK_START_WORD = 2;
  localparam int unsigned RELOCK_ENTRY_DELAY = 3;
  localparam int unsigned RELOCK_SLIP_DELAY = 6;
  localparam int unsigned RELOCK_MARGIN = 4;
  localparam int unsigned RELOCK_AFTER_MAX = 12;
  localparam int unsigned RELOCK_SETTLE_MIN_UI = 16;
  localparam int unsigned RELOCK_SETTLE_MAX_UI = 24;
  localparam int unsigned RELOCK_DENSE = 8;
  localparam int unsigned RELOCK_EDGE = RELOCK_DENSE + 2;
  localparam int unsigned RELOCK_FORCED_WORDS = 100;
  // cross-trigger 0 together with either dense matcher (rows 3 and 5), or with the edge matcher
  localparam logic [15:0] RELOCK_ROWS = 16'h0028;
  localparam logic [15:0] RELOCK_EDGE_ROWS = 16'h0008;
  // lane 1 is the reference lane of group 0 and lane 0 its first lane
  localparam int unsigned RELOCK_REFERENCE = 1;

  typedef enum int {
    RELOCK_CALIBRATE,
    RELOCK_MIN,
    RELOCK_MAX,
    RELOCK_TIMEOUT,
    RELOCK_SETTLE_MIN,
    RELOCK_SETTLE_MAX
  } relock_kind_e;

  typedef struct {
    longint start;
    longint entry;
    longint loss;
    longint lock;
    longint first;
    longint entry_ui;
    longint before_ui;
    longint first_ui;
    longint step;
    int unsigned entry_offset;
    longint entry_stamp;
  } relock_round_t;

  // a search of group 0 and the lock it reaches, placed from the PHY records once its t_end has
  // passed: the first tx UI of the marker instance, its received bit on the first lane and the
  // skew of the first lane
  typedef struct {
    longint search;
    bit     placed;
    longint marker_ui;
    longint first_rx;
    longint skew;
    longint settle_end;
  } relock_lock_t;

  relock_lock_t relock_locks[$];
  longint       relock_anchor;

  function automatic longint relock_entry_cycle();
    return model.seq.entry_cycle + model.cycle - model.seq.cycle;
  endfunction

  // enable or realign of group 0 written at edge W, which starts its search in cycle W
  task automatic relock_search(input logic [15:0] offset, input logic [31:0] data);
    relock_lock_t lock = '{default: 0};
    write_timed(16'(pho_ref_top::REG_GROUP_BASE + offset), data, lock.search);
    relock_locks.push_back(lock);
  endtask

  // Each lane counts its first marker hit of the search cycle or later, in the cycle that samples
  // the marker's last bit. A lane that has not hit the first instance within 10 cycles of the first
  // hit ends the attempt, and the next search starts 11 cycles after that hit. The lock is placed
  // only once its t_end has been recorded.
  function automatic bit relock_place(input int index);
    longint period = 32 * longint'(RELOCK_PERIOD);
    longint search = relock_locks[index].search;
    longint marker[2];
    longint hit[2];
    longint settle_end;
    longint bits[2];
    if (relock_locks[index].placed) return 1'b1;
    forever begin
      for (int unsigned l = 0; l < 2; l++) begin
        longint seen = phy_words_by(l, search - 1);
        longint k = 0;
        if (seen > 0) k = (phy.forced_lanes[l].word_tx_high[seen - 1] - RELOCK_MARKER_START) / period - 1;
        if (k < 0) k = 0;
        forever begin
          int w = phy_word_of(l, RELOCK_MARKER_START + k * period + 63);
          if (w < 0) return 1'b0;
          if (phy.lanes[l].word_cycle[w] >= search) begin
            marker[l] = RELOCK_MARKER_START + k * period;
            hit[l]    = phy.lanes[l].word_cycle[w];
            break;
          end
          k++;
        end
      end
      if (marker[0] == marker[1] && hit[0] <= hit[1] + 10 && hit[1] <= hit[0] + 10) break;
      search = ((hit[0] < hit[1]) ? hit[0] : hit[1]) + 11;
    end
    settle_end = ((hit[0] > hit[1]) ? hit[0] : hit[1]) + 16;
    if (settle_end > edge_count) return 1'b0;
    for (int unsigned l = 0; l < 2; l++) bits[l] = 32 * phy_words_by(l, settle_end) - phy.forced_lanes[l].rx_of(marker[l]);
    relock_locks[index].placed     = 1'b1;
    relock_locks[index].marker_ui  = marker[0];
    relock_locks[index].first_rx   = phy.forced_lanes[0].rx_of(marker[0]);
    relock_locks[index].skew       = bits[0] - bits[RELOCK_REFERENCE];
    relock_locks[index].settle_end = settle_end;
    return 1'b1;
  endfunction

  // First-lane UI of group 0 in cycle t. LOCKED from t_end+1 of the last search, it is the first
  // lane's bit of the marker instance plus the reference lane's bits from there to bit 0 of the
  // first word not delivered before t. In any other state it counts the first lane's sampled words
  // less its skew at the last t_end.
  function automatic longint relock_first_lane_ui(input longint t, output bit locked);
    int current = -1;
    longint skew = 0;
    foreach (relock_locks[i]) if (relock_locks[i].search <= t) current = i;
    locked = 1'b0;
    for (int i = 0; i <= current; i++) begin
      if (relock_place(i) && relock_locks[i].settle_end < t) begin
        skew   = relock_locks[i].skew;
        locked = (i == current);
      end
    end
    if (locked) begin
      longint last = phy_front(0, t - 1);
      longint boundary = phy.lanes[RELOCK_REFERENCE].word_tx_first[phy.lanes[RELOCK_REFERENCE].words() - 1];
      longint base = last - ((last - boundary) % 32 + 32) % 32;
      return relock_locks[current].first_rx + base - relock_locks[current].marker_ui;
    end
    return 32 * phy_words_by(0, t) - skew;
  endfunction

  // the first-lane UI and state of the current cycle, which the model must show too
  function automatic longint relock_ui_locked(output bit locked);
    longint ui = relock_first_lane_ui(edge_count, locked);
    checks++;
    if (locked != (model.align.align[0].state == ALIGN_LOCKED) ||
        TIMESTAMP_W'(ui) != TIMESTAMP_W'(model.align.align[0].first_lane_ui)) begin
      fail($sformatf("model: group 0 in cycle %0d is %0s at first-lane UI %0d, the PHY gives %0s at %0d", edge_count,
                     model.align.align[0].state.name(), model.align.align[0].first_lane_ui,
                     locked ? "LOCKED" : "not LOCKED", ui));
    end
    return ui;
  endfunction

  function automatic longint relock_ui();
    bit locked;
    return relock_ui_locked(locked);
  endfunction

  // the anchor of an arm written at edge W, the first-lane UI of cycle W
  task automatic relock_arm(input logic [31:0] bits);
    longint arm_edge;
    bit locked;
    write_timed(pho_ref_top::REG_CONTROL, bits, arm_edge);
    relock_anchor = relock_first_lane_ui(arm_edge, locked);
  endtask

  // Offset and timestamp of a completion at window position 31 of group 0 in the current cycle.
  // Outside LOCKED the start is 32 and the phase and word offset 0. A locked group takes its
  // frontier from the PHY records, and its word offset is the phase of the cycle before.
  function automatic void relock_report(output int unsigned offset, output longint stamp);
    longint t = edge_count;
    bit locked;
    longint ui = relock_ui_locked(locked) - relock_anchor;
    int unsigned start = 32;
    int unsigned phase = 0;
    int unsigned word_offset = 0;
    if (locked) begin
      longint boundary = phy.lanes[RELOCK_REFERENCE].word_tx_first[phy.lanes[RELOCK_REFERENCE].words() - 1];
      longint front = phy_front(0, t);
      longint last = phy_front(0, t - 1);
      start       = 32 - int'(front - last);
      phase       = int'(((front - boundary) % 32 + 32) % 32);
      word_offset = int'(((last - boundary) % 32 + 32) % 32);
    end
    offset = (phase + ((start > 31) ? start : 31)) % 32;
    stamp  = ui + word_offset + ((start < 31) ? 31 - start : 0);
  endfunction

  // word of the marker period that lane 1, which never slips, is transmitting
  function automatic longint relock_word_in_period();
    longint period = 32 * longint'(RELOCK_PERIOD);
    longint position = phy.lanes[1].tx_position() - RELOCK_MARKER_START;
    return ((position % period + period) % period) / 32;
  endfunction

  task automatic relock_at(input longint cycle);
    while (edge_count < cycle) @(negedge clk);
    checks++;
    if (edge_count != cycle) fail($sformatf("test: cycle %0d passed before its step", cycle));
  endtask

  // The edge matcher hits where its own aligned bit is 1, so lane 2 carries words whose offsets
  // below `low` are 0 and the others 1. Forced bits replace the marker of group 1 too, which
  // is why that group runs without the monitor.
  function automatic void relock_force_edge(input int unsigned low);
    longint start = phy.lanes[2].tx_position();
    int unsigned phase = model.align.byte_phase[1];
    for (longint ui = start; ui < start + 32 * RELOCK_FORCED_WORDS; ui++) begin
      longint offset = ((longint'(phase) + ui - phy.lanes[2].marker_start) % 32 + 32) % 32;
      phy.forced_lanes[2].force_bits(ui, 64'(offset >= low), 1);
    end
  endfunction

  // lane 1 is late and the reference lane of group 0, lane 0 leads it by 12 UI, or by 40 UI when
  // it repeats bits; group 1 stays locked without a marker monitor and carries the dense matchers
  // and the edge matcher on lane 2
  task automatic relock_setup(input bit slip_repeat);
    int unsigned skews0[] = '{0, 12};
    int unsigned skews1[] = '{5, 0};
    logic [31:0] select[4];
    if (slip_repeat) skews0[1] = 40;
    phy_group(0, 2, skews0, 100, 0, RELOCK_MARKER_START, RELOCK_PERIOD);
    phy_group(2, 2, skews1, 100, 0, 1650, 20);
    apply_reset(4);
    for (int l = 0; l < 4; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, RELOCK_PERIOD, 1'b0);
    set_group(1, 2, 2, 64, 0, 1'b1);
    relock_locks.delete();
    relock_anchor = 0;
    group_word[0][0] = 1'b1;
    relock_search(0, group_word[0]);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(RELOCK_DENSE, 64'h0, 64'h1, 8, 1'b0);
    set_matcher(RELOCK_DENSE + 1, 64'h1, 64'h1, 8, 1'b0);
    set_matcher(RELOCK_EDGE, 64'h80, 64'h80, 8, 1'b0);
    set_xtrig(0, 1'b1, 1'b0, 1'b0);
    set_xtrig(1, 1'b1, 1'b0, 1'b0);
    select[0] = select_xtrig(1);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(0, select, 16'h0002, 1, 0, 0, 0, 0, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);
    wait_cycles(40);
  endtask

  // Level 1 is entered before the loss at offset 31 of cycle `entry`, or in the last settle cycle
  // for the settle kinds, and the calibration round gives its distance at offset 0 of the first
  // word after the relock and the step there. Every round starts at the same word of the marker
  // period, so its timeline is the calibration's.
  task automatic relock_levels(input relock_kind_e kind, input relock_round_t plan, input bit continuous);
    logic [31:0] select[4];
    longint distance = plan.first_ui - plan.entry_ui;
    int unsigned size = int'((plan.step < 0) ? -plan.step : plan.step);
    int unsigned offset = size + RELOCK_MARGIN;
    select[0] = select_xtrig(0);
    select[1] = select_lane(RELOCK_DENSE);
    select[2] = select_lane(RELOCK_DENSE + 1);
    select[3] = select_lane(NEVER);
    case (kind)
      RELOCK_MIN: set_level(1, select, RELOCK_ROWS, 1, 32'(distance + offset), 0, 0, 0, 0);
      RELOCK_MAX: begin
        set_level(1, select, RELOCK_ROWS, (plan.step < 0) ? offset : offset + 1, 0,
                  32'(distance + offset - 1), 0, 1, 0);
      end
      RELOCK_SETTLE_MIN, RELOCK_SETTLE_MAX: begin
        select[1] = select_lane(RELOCK_EDGE);
        select[2] = select_lane(NEVER);
        if (kind == RELOCK_SETTLE_MIN) set_level(1, select, RELOCK_EDGE_ROWS, 1, RELOCK_SETTLE_MIN_UI, 0, 0, 0, 0);
        else set_level(1, select, RELOCK_EDGE_ROWS, RELOCK_SETTLE_MAX_UI - 7, 0, RELOCK_SETTLE_MAX_UI, 0, 1, 0);
      end
      default: begin
        set_level(1, select, RELOCK_ROWS, 1, 0, 0, 32'(plan.first - 1 - plan.entry), 2, 0);
        set_level(2, select, RELOCK_ROWS, RELOCK_AFTER_MAX + 2 - size, 0, RELOCK_AFTER_MAX, 0, 2, 0);
      end
    endcase
    set_seq((kind == RELOCK_TIMEOUT) ? 2 : 1, continuous);
    set_trig(0, 1'b1, (kind == RELOCK_TIMEOUT) ? 2 : 1);
    set_trig(1, 1'b1, 0);
    set_trig(2, 1'b1, 1);
  endtask

  task automatic relock_round(input relock_kind_e kind, input bit slip_repeat, input int unsigned slip,
                              input relock_round_t plan, output relock_round_t seen);
    bit window = (kind != RELOCK_CALIBRATE);
    bit settle = (kind == RELOCK_SETTLE_MIN || kind == RELOCK_SETTLE_MAX);
    string what = kind.name();
    longint want_step = slip_repeat ? longint'(slip) : -longint'(slip);
    longint from = 0;
    longint to = 0;
    longint stop;
    longint previous_ui;
    int unsigned previous_level;
    int unsigned previous_offset;
    longint previous_stamp;
    bit previous_boundary;
    longint previous_entry;
    pho_align_state_e previous_state;

    // two words after a marker instance on lane 1
    @(negedge clk);
    while (relock_word_in_period() != RELOCK_START_WORD) @(negedge clk);
    seen.start = edge_count;
    seen.entry = seen.start + RELOCK_ENTRY_DELAY;
    if (settle) relock_force_edge(int'((plan.step < 0) ? -plan.step : plan.step));

    // level 0 on cross-trigger 1
    relock_at(seen.entry - 2);
    if (!settle) xtrig_density[1] = 100;
    @(negedge clk);
    xtrig_density[1] = 0;
    relock_at(seen.entry);
    seen.entry_ui = relock_ui() + 31;
    relock_report(seen.entry_offset, seen.entry_stamp);
    checks++;
    if (!settle && (model.align.align[0].state != ALIGN_LOCKED || !model.align.align[0].word_valid ||
                    model.align.align[0].lost)) begin
      fail($sformatf("test: %s: group 0 delivers no locked word in the entry cycle %0d", what, seen.entry));
    end
    if (window && !settle) begin
      checks++;
      if (model.seq.level != 1 || model.seq.boundary_entry || relock_entry_cycle() != seen.entry ||
          model.seq.entry_ui != TIMESTAMP_W'(model.position_base[0] + 31)) begin
        fail($sformatf("model: %s: level %0d entered in %0d, wanted level 1 at offset 31 of %0d", what,
                       model.seq.level, relock_entry_cycle(), seen.entry));
      end
    end

    // slipped bits, one a word
    relock_at(seen.start + RELOCK_SLIP_DELAY);
    for (int unsigned i = 0; i < slip; i++) begin
      phy.lanes[0].slip(slip_repeat);
      @(negedge clk);
    end

    // held lost at the next marker, then realigned
    while (!model.align.lost[0] && edge_count < seen.start + 3 * RELOCK_PERIOD) @(negedge clk);
    checks++;
    if (!model.align.lost[0]) begin
      fail($sformatf("test: %s: no loss of group 0 after the slip", what));
      return;
    end
    seen.loss = model.align.last_loss_cycle[0];
    relock_search('h20, 32'h1);
    @(negedge clk);
    while (model.align.state[0] != ALIGN_SETTLE && edge_count < seen.loss + 3 * RELOCK_PERIOD) @(negedge clk);
    checks++;
    if (model.align.state[0] != ALIGN_SETTLE) begin
      fail($sformatf("test: %s: group 0 found no marker after the realign", what));
      return;
    end
    seen.lock = model.align.lock_cycle[0];

    // cross-trigger 0 around the first word after the relock, and cross-trigger 1 in the cycle
    // before it for the settle kinds
    if (window) begin
      longint first = seen.lock + (plan.first - plan.lock);
      if (settle) seen.entry = first - 1;
      from = (kind == RELOCK_MIN) ? first - 2 : first;
      to   = first + 1;
      stop = to + 2;
    end else begin
      stop = seen.lock + 2 * pho_pkg::SETTLE_CYCLES;
    end
    seen.first = -1;
    previous_ui = relock_ui();
    previous_level = model.seq.level;
    previous_boundary = model.seq.boundary_entry;
    previous_entry = relock_entry_cycle();
    previous_state = model.align.align[0].state;
    relock_report(previous_offset, previous_stamp);
    forever begin
      @(negedge clk);
      if (window && edge_count == from - 2) xtrig_density[0] = 100;
      if (window && edge_count == to - 1) xtrig_density[0] = 0;
      if (settle) xtrig_density[1] = (edge_count == seen.entry - 2) ? 100 : 0;
      if (seen.first < 0 && model.align.align[0].first_word) begin
        seen.first     = edge_count;
        seen.first_ui  = relock_ui();
        seen.before_ui = previous_ui;
        if (settle) begin
          seen.entry_ui     = previous_ui;
          seen.entry_offset = previous_offset;
          seen.entry_stamp  = previous_stamp;
        end
        checks++;
        if (previous_state == ALIGN_LOCKED) fail($sformatf("test: %s: group 0 locked before its first word", what));
        if (window) begin
          bit spans = (kind == RELOCK_TIMEOUT) ?
                      (previous_level == 2 && previous_boundary && previous_entry == seen.first - 1) :
                      (previous_level == 1 && !previous_boundary && previous_entry == seen.entry);
          checks++;
          if (!spans) begin
            fail($sformatf("model: %s: level %0d (boundary %0b) entered in %0d before the first word %0d",
                           what, previous_level, previous_boundary, previous_entry, seen.first));
          end
        end
      end
      if (settle && seen.first >= 0 && edge_count <= seen.first + 1) begin
        int unsigned low = int'((plan.step < 0) ? -plan.step : plan.step);
        checks++;
        if (model.lane_hit[RELOCK_EDGE] != ('1 << low)) begin
          fail($sformatf("test: %s: edge matcher hits %08h in cycle %0d, wanted offsets %0d and up", what,
                         model.lane_hit[RELOCK_EDGE], edge_count, low));
        end
      end
      previous_ui = relock_ui();
      previous_level = model.seq.level;
      previous_boundary = model.seq.boundary_entry;
      previous_entry = relock_entry_cycle();
      previous_state = model.align.align[0].state;
      relock_report(previous_offset, previous_stamp);
      if (edge_count >= stop || (!window && seen.first >= 0)) break;
    end
    xtrig_density[0] = 0;
    xtrig_density[1] = 0;
    checks++;
    if (seen.first < 0) begin
      fail($sformatf("test: %s: no first word after the lock of cycle %0d", what, seen.lock));
      return;
    end

    // the step must be the one the slip gives, and the round must follow the calibration
    seen.step = seen.first_ui - seen.before_ui;
    checks++;
    if (model.align.ref_lane[0] != 1) fail($sformatf("test: %s: group 0 relocked on reference lane %0d", what,
                                                     model.align.ref_lane[0]));
    checks++;
    if (seen.step != want_step) begin
      fail($sformatf("test: %s: position stepped by %0d UI at the relock, the slip should give %0d", what,
                     seen.step, want_step));
    end
    if (window) begin
      checks++;
      if (seen.lock - seen.start != plan.lock - plan.start || seen.first - seen.start != plan.first - plan.start ||
          seen.step != plan.step ||
          (!settle && seen.first_ui - seen.entry_ui != plan.first_ui - plan.entry_ui)) begin
        fail($sformatf({"test: %s: lock %0d, first word %0d and distance %0d after the start, ",
                        "calibration %0d, %0d and %0d"}, what, seen.lock - seen.start,
                       seen.first - seen.start, seen.first_ui - seen.entry_ui, plan.lock - plan.start,
                       plan.first - plan.start, plan.first_ui - plan.entry_ui));
      end
    end
    $display("%s", $sformatf({"%0d: relock %s: entry %0d, loss %0d, lock %0d, first word %0d, UI %0d before ",
                              "it and %0d with it (step %0d), distance %0d from the entry"}, edge_count, what,
                             seen.entry, seen.loss, seen.lock, seen.first, seen.before_ui, seen.first_ui,
                             seen.step, seen.first_ui - seen.entry_ui));
  endtask

  // completions of the round in the model, cycles after the first word, against the plan; returns
  // the trigger pulses they give
  task automatic relock_check_completions(input relock_kind_e kind, input bit continuous,
                                          input relock_round_t seen, output int unsigned pulses);
    int unsigned size = int'((seen.step < 0) ? -seen.step : seen.step);
    int unsigned offset = size + RELOCK_MARGIN;
    string expected;
    string found = "";
    bit stamp_checked = 1'b0;
    relock_at(seen.first + 4);
    expected = $sformatf(" 0@%0d/%0d", seen.entry - seen.first, seen.entry_offset);
    case (kind)
      RELOCK_MIN: expected = {expected, $sformatf(" 1@0/%0d", offset)};
      RELOCK_MAX: begin
        if (seen.step > 0) expected = {expected, $sformatf(" 1@1/%0d", offset)};
        else if (continuous) expected = {expected, $sformatf(" 1@0/%0d 1@1/%0d", offset - 1, offset - 1)};
        else expected = {expected, $sformatf(" 1@0/%0d", offset - 1)};
      end
      RELOCK_SETTLE_MIN: begin
        expected = {expected, $sformatf(" 1@0/%0d", (seen.step < 0) ? RELOCK_SETTLE_MIN_UI + size :
                                                                     RELOCK_SETTLE_MIN_UI - size)};
      end
      RELOCK_SETTLE_MAX: begin
        if (seen.step < 0) expected = {expected, $sformatf(" 1@1/%0d", size + RELOCK_SETTLE_MAX_UI - 8)};
        else if (continuous) expected = {expected, $sformatf(" 1@0/%0d 1@1/%0d", RELOCK_SETTLE_MAX_UI - size,
                                                             size + RELOCK_SETTLE_MAX_UI - 8)};
        else expected = {expected, $sformatf(" 1@0/%0d", RELOCK_SETTLE_MAX_UI - size)};
      end
      default: expected = {expected, $sformatf(" 2@1/%0d", RELOCK_AFTER_MAX + 1 - size)};
    endcase
    // output 1 names level 0, outputs 0 and 2 name level 1, and output 0 names level 2
    pulses = 1 + ((kind == RELOCK_TIMEOUT) ? 1 : 2) *
             (((kind == RELOCK_MAX && seen.step < 0 || kind == RELOCK_SETTLE_MAX && seen.step > 0) && continuous) ? 2 : 1);
    foreach (model.completion_log[i]) begin
      if (model.completion_log[i].cycle < seen.start) continue;
      found = {found, $sformatf(" %0d@%0d/%0d", model.completion_log[i].level,
                                model.completion_log[i].cycle - seen.first, model.completion_log[i].offset)};
      if (model.completion_log[i].level == 0 && model.completion_log[i].cycle == seen.entry) begin
        stamp_checked = 1'b1;
        checks++;
        if (TIMESTAMP_W'(model.completion_log[i].timestamp) != TIMESTAMP_W'(seen.entry_stamp)) begin
          fail($sformatf("model: %s: level 0 completes at timestamp %0d, position 31 of group 0 is %0d",
                         kind.name(), model.completion_log[i].timestamp, TIMESTAMP_W'(seen.entry_stamp)));
        end
      end
    end
    checks++;
    if (found != expected) begin
      fail($sformatf("model: %s: completions (level@cycle/offset from the first word)%s, the case needs%s",
                     kind.name(), found, expected));
    end
    checks++;
    if (!stamp_checked) fail($sformatf("model: %s: no completion of level 0 in cycle %0d", kind.name(), seen.entry));
    $display("%0d: relock %s: completions%s", edge_count, kind.name(), found);
  endtask

  task automatic test_relock(input bit slip_repeat, input bit continuous);
    relock_kind_e kinds[5] = '{RELOCK_MIN, RELOCK_MAX, RELOCK_TIMEOUT, RELOCK_SETTLE_MIN, RELOCK_SETTLE_MAX};
    relock_round_t none;
    relock_round_t plan;
    relock_round_t seen;
    int unsigned slip;
    int unsigned pulses;
    int unsigned planned = 0;
    if (!$value$plusargs("slip=%d", slip)) slip = 1;
    if (slip == 0 || slip > RELOCK_AFTER_MAX - RELOCK_MARGIN) $fatal(1, "slip of %0d bits out of range", slip);
    relock_setup(slip_repeat);
    none = '{default: 0};
    relock_round(RELOCK_CALIBRATE, slip_repeat, slip, none, plan);
    foreach (kinds[i]) begin
      relock_levels(kinds[i], plan, continuous);
      if (continuous && i != 0) command(CMD_COMMIT);
      else relock_arm(CMD_COMMIT | CMD_ARM);
      relock_round(kinds[i], slip_repeat, slip, plan, seen);
      relock_check_completions(kinds[i], continuous, seen, pulses);
      planned += pulses;
    end
    checks++;
    if (model.align.loss_count[0] != 6 || model.align.lock_count[0] != 7 || model.align.loss_count[1] != 0) begin
      fail($sformatf("test: group 0 lost %0d and locked %0d times, group 1 lost %0d times",
                     model.align.loss_count[0], model.align.lock_count[0], model.align.loss_count[1]));
    end
    final_checks(planned);
  endtask

  task automatic run_relock_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "relock_back_single": test_relock(1'b0, 1'b0);
      "relock_back_continuous": test_relock(1'b0, 1'b1);
      "relock_forward_single": test_relock(1'b1, 1'b0);
      "relock_forward_continuous": test_relock(1'b1, 1'b1);
      default: found = 1'b0;
    endcase
  endtask
