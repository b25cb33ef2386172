  // cross-trigger link ports: the transmit port looped back to the receive links through one
  // delay model per link, and the sync input driven by the tests
  pho_link_delay             link_delay[NUM_LINKS];
  bit                        link_loop[NUM_LINKS];
  logic [NUM_LINKS-1:0]                   link_direct;
  logic [NUM_LINKS-1:0]                   link_rx_valid_driven;
  logic [NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] link_rx_mask_driven;
  logic [NUM_LINKS-1:0][LINK_TIME_W-1:0]  link_rx_tag_driven;
  bit                        sync_level;
  longint                    link_edge;
  int unsigned               link_tx_checked;
  int unsigned               link_tx_sent;

  assign sync_in = sync_level;

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link_loop
    assign xlink_rx_valid[i] = link_direct[i] ? xlink_tx_valid : link_rx_valid_driven[i];
    assign xlink_rx_mask[i]  = link_direct[i] ? xlink_tx_mask : link_rx_mask_driven[i];
    assign xlink_rx_tag[i]   = link_direct[i] ? xlink_tx_tag : link_rx_tag_driven[i];
  end

  initial begin
    sync_level           = 1'b0;
    link_edge            = 0;
    link_tx_checked      = 0;
    link_tx_sent         = 0;
    link_rx_valid_driven = '0;
    link_direct          = '0;
    link_rx_mask_driven  = '0;
    link_rx_tag_driven   = '0;
    for (int i = 0; i < NUM_LINKS; i++) begin
      link_delay[i] = new(1, 1);
      link_loop[i]  = 1'b0;
    end
  end

  // The delay models draw from their own generator, like the AXI memory. Verilator drops a
  // nonblocking write to an element of an array in this process, so whole packed values are
  // written.
  initial begin
    process                  link_process;
    int unsigned             link_seed;
    logic [NUM_LINKS-1:0]                   valid_next;
    logic [NUM_LINKS-1:0]                   direct_next;
    logic [NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] mask_next;
    logic [NUM_LINKS-1:0][LINK_TIME_W-1:0]  tag_next;
    logic [NUM_TRIG_OUT-1:0] predicted;
    link_process = process::self();
    if (!$value$plusargs("seed=%d", link_seed)) $fatal(1, "no +seed, so the link delays cannot reseed their generator");
    link_process.srandom(link_seed ^ 32'h4C49_4E4B);
    forever begin
      @(posedge clk);
      link_edge++;
      predicted = (model == null) ? '0 : model.outputs_at(link_edge);
      for (int i = 0; i < NUM_LINKS; i++) begin
        link_delay[i].step(link_edge, xlink_tx_valid === 1'b1, xlink_tx_mask, xlink_tx_tag, predicted);
        direct_next[i] = link_loop[i] && link_delay[i].direct;
        valid_next[i]  = link_loop[i] && link_delay[i].rx_valid;
        mask_next[i]   = link_delay[i].rx_mask;
        tag_next[i]    = link_delay[i].rx_tag;
      end
      link_direct          <= direct_next;
      link_rx_valid_driven <= valid_next;
      link_rx_mask_driven  <= mask_next;
      link_rx_tag_driven   <= tag_next;
    end
  end

  // link inputs of the reference cycle stepped at this edge
  function automatic void link_sample();
    model.link_sync_in  = sync_in;
    model.link_rx_valid = xlink_rx_valid;
    model.link_rx_mask  = xlink_rx_mask;
    model.link_rx_tag   = xlink_rx_tag;
  endfunction

  // transmit port registered at edge at_edge, against the model's step of that edge
  function automatic void check_link_outputs(longint at_edge, bit in_reset);
    checks++;
    if (in_reset) begin
      if (xlink_tx_valid !== 1'b0 || xlink_tx_mask !== '0 || xlink_tx_tag !== '0) begin
        fail($sformatf("link transmit port not 0 in reset: valid %b mask %b tag %0h", xlink_tx_valid,
                       xlink_tx_mask, xlink_tx_tag));
      end
      return;
    end
    if (model.cycle != at_edge) return;
    link_tx_checked++;
    if (xlink_tx_valid !== model.link_tx_valid ||
        (model.link_tx_valid && (xlink_tx_mask !== model.link_tx_mask || xlink_tx_tag !== model.link_tx_tag))) begin
      fail($sformatf("link message of edge %0d: valid %b mask %b tag %0d, expected valid %0b mask %b tag %0d",
                     at_edge, xlink_tx_valid, xlink_tx_mask, xlink_tx_tag, model.link_tx_valid,
                     model.link_tx_mask, model.link_tx_tag));
    end else if (model.link_tx_valid) begin
      link_tx_sent++;
    end
  endfunction

  // verilator coverage_on
  covergroup cg_xlink_age with function sample (int unsigned age_class);
    cp_class: coverpoint age_class {
      bins well_on_time = {0};
      bins at_limit = {1};
      bins one_over = {2};
    }
  endgroup

  covergroup cg_xlink_drop with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins late = {pho_ref_xlink::DROP_LATE};
      bins unsynced = {pho_ref_xlink::DROP_UNSYNCED};
      bins cleared_by_load = {pho_ref_xlink::DROP_CLEARED};
    }
  endgroup

  covergroup cg_xlink_sync with function sample (bit continuous);
    cp_mode: coverpoint continuous {
      bins one_shot = {0};
      bins continuous = {1};
    }
  endgroup

  covergroup cg_xlink_commit with function sample (bit source_changed);
    cp_release: coverpoint source_changed {
      bins same_source = {0};
      bins source_changed = {1};
    }
  endgroup
  // verilator coverage_off

  cg_xlink_age    cover_xlink_age;
  cg_xlink_drop   cover_xlink_drop;
  cg_xlink_sync   cover_xlink_sync;
  cg_xlink_commit cover_xlink_commit;

  always @(negedge clk) begin
    if (cover_xlink_age == null) begin
      cover_xlink_age    = new();
      cover_xlink_drop   = new();
      cover_xlink_sync   = new();
      cover_xlink_commit = new();
    end
    if (model != null && high_run >= 3 && model.cycle == edge_count) begin
      for (int i = 0; i < NUM_LINKS; i++) begin
        if (model.link_age_class_now[i] >= 0 && model.link_age_class_now[i] <= 2) begin
          cover_xlink_age.sample(model.link_age_class_now[i]);
        end
        for (int c = 0; c < pho_ref_xlink::CAUSES; c++) begin
          if (model.link.drops_now[i][c] != 0) cover_xlink_drop.sample(c);
        end
      end
      if (model.link_align_mode_now >= 0) cover_xlink_sync.sample(model.link_align_mode_now[0]);
      if (model.link_commit_meet_now) cover_xlink_commit.sample(model.link_commit_source_now);
    end
  end
