  // marker hits after a word dropped by a group held lost, for a realign that follows the last
  // dropped word d of lane 0 after `between` more lane 0 words

  localparam int unsigned DROP_MARGIN = 2;
  localparam int unsigned DROP_PLACEMENTS = 5;

  // placements of the forced marker: first bit in d, last bit in d, first bit in d+1, and first bit
  // in d+2 at offsets 0 and 1, whose hit words are d+3 (the last that the drop refuses) and d+4
  function automatic longint drop_marker_first(input int unsigned placement, input int unsigned between,
                                               input longint last);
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

  function automatic string drop_marker_name(input int unsigned placement);
    case (placement)
      0: return "beginning in d";
      1: return "ending in d";
      2: return "beginning in d+1";
      default: return "beginning in d+2";
    endcase
  endfunction

  // lane 1 held until lane 0 holds 16-margin unread words, then both held; returns lane 0's next
  // record word and its first transmitted UI
  task automatic drop_fill(input int unsigned margin, output longint next_word, output longint next_ui);
    int unsigned held = 0;
    phy.hold[1] = 1'b1;
    @(negedge clk);
    while (plan_next_unread() < int'(FIFO_DEPTH - margin) && held < 40) begin
      held++;
      @(negedge clk);
    end
    phy.hold[0] = 1'b1;
    next_word = phy.lanes[0].words();
    next_ui   = phy.lanes[0].tx_position();
  endtask

  task automatic test_drop_realign(input int unsigned between);
    int unsigned refused_rounds = 0;
    int unsigned counted_rounds = 0;
    plan_marker_setup(1'b0);
    plan_check_events(0, 4'b0000, "locked");
    for (int unsigned placement = 0; placement < DROP_PLACEMENTS; placement++) begin
      int unsigned drops = 1 + (between + placement) % 2;
      int unsigned losses;
      int unsigned errors;
      int unsigned dropped;
      int unsigned ignored;
      longint next_word;
      longint next_ui;
      longint last;
      longint first;
      longint hit_word;
      longint seen_between;
      bit in_search;
      bit refused;
      string outcome;
      string what;

      // counters cleared, so that a round that fails leaves the next one its own counts
      capture_arm(CMD_ARM);
      command(CMD_CLEAR_HITS | CMD_CLEAR_SUPPRESSED);
      wait_cycles(20 + $urandom_range(20));
      losses  = model.align.loss_count[0];
      errors  = model.align.error_count[0];
      dropped = model.align.dropped_count[0];
      ignored = model.align.ignored_hits[0];
      plan_wait_clear();

      // the forced marker placed around the last dropped word before it is sent
      drop_fill(DROP_MARGIN, next_word, next_ui);
      last      = next_word + DROP_MARGIN + drops - 1;
      first     = drop_marker_first(placement, between, last);
      hit_word  = pho_ref_align::floor_div(first + 63, 32);
      in_search = hit_word > last + between;
      refused   = in_search && hit_word <= last + 3;
      if (!in_search) outcome = "before the search";
      else if (refused) outcome = "refused";
      else outcome = "counted";
      what = $sformatf("%0d dropped, realign %0d words later, marker %s (bit %0d of d), hit word d+%0d %s",
                       drops, between, drop_marker_name(placement), first - 32 * last, hit_word - last, outcome);
      phy.force_range(0, 2, next_ui + first - 32 * next_word, MARKER, 64);

      // words up to 16 unread kept, then the drops, then lane 1 alone for a word and lane 0 again
      phy.hold[0] = 1'b0;
      repeat (DROP_MARGIN + drops) @(negedge clk);
      phy.hold[0] = 1'b1;
      phy.hold[1] = 1'b0;
      @(negedge clk);
      if (between != 0) begin
        phy.hold[0] = 1'b0;
        repeat (between) @(negedge clk);
        phy.hold[0] = 1'b1;
      end
      @(negedge clk);
      checks++;
      if (model.align.dropped_count[0] - dropped != drops || model.align.dropped_word[0] != last ||
          !model.align.lost[0]) begin
        fail($sformatf("test: %s: %0d words dropped, the last %0d, lost %0b, wanted %0d up to word %0d", what,
                       model.align.dropped_count[0] - dropped, model.align.dropped_word[0], model.align.lost[0],
                       drops, last));
      end

      // realign while lane 0 is held, then the skew restored
      realign_group(0);
      while (model.align.state[0] != ALIGN_SEARCH) @(negedge clk);
      seen_between = longint'(phy.lanes[0].words()) - 1 - last;
      checks++;
      if (seen_between != between) begin
        fail($sformatf("test: %s: %0d lane 0 words between the last drop and the realign", what, seen_between));
      end
      while (phy.lanes[0].words() > phy.lanes[1].words()) @(negedge clk);
      phy.hold[0] = 1'b0;

      wait_locked(0, 1500);
      checks++;
      if (model.align.ignored_hits[0] - ignored != int'(refused)) begin
        fail($sformatf("model: %s: %0d lane 0 hits ignored", what, model.align.ignored_hits[0] - ignored));
      end
      checks++;
      if ((model.align.lane_marker[0] == first) != (in_search && !refused)) begin
        fail($sformatf("model: %s: lane 0 locked on the marker at bit %0d, the forced one is at %0d", what,
                       model.align.lane_marker[0], first));
      end
      if (refused) refused_rounds++;
      if (in_search && !refused) counted_rounds++;
      $display("%0d: %s: last dropped word %0d, new lock on lane 0 marker bit %0d (word %0d), %0d errors",
               edge_count, what, last, model.align.lane_marker[0],
               pho_ref_align::floor_div(model.align.lane_marker[0], 32), model.align.error_count[0] - errors);
      plan_unread_close(what, losses, errors);
    end
    checks++;
    if (counted_rounds == 0 || (between < 3 && refused_rounds == 0)) begin
      fail($sformatf("test: %0d rounds with a refused hit and %0d with a counted one", refused_rounds,
                     counted_rounds));
    end
    capture_end_checks(DROP_PLACEMENTS, DROP_PLACEMENTS);
  endtask

  task automatic run_drop_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "drop_realign_0": test_drop_realign(0);
      "drop_realign_1": test_drop_realign(1);
      "drop_realign_2": test_drop_realign(2);
      "drop_realign_3": test_drop_realign(3);
      default: found = 1'b0;
    endcase
  endtask
