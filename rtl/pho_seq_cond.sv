module pho_seq_cond
  import pho_pkg::*;
(
    input  logic                                                       clk,
    input  pho_selector_cfg_t [NUM_LEVELS-1:0][     NUM_SELECTORS-1:0] cfg_cond_selector,
    input  logic              [NUM_LEVELS-1:0][(1<<NUM_SELECTORS)-1:0] cfg_cond_truth_table,
    // the group positions travel beside the conditions in the top
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_events_t                                                merge_seq_events_s8,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              [NUM_LEVELS-1:0][            WORD_W-1:0] cond_entry_cond_s9
);

  logic [NUM_LEVELS-1:0][NUM_SELECTORS-1:0][WORD_W-1:0] sel_value;
  logic [NUM_LEVELS-1:0][       WORD_W-1:0]             exact;
  logic [NUM_LEVELS-1:0][       WORD_W-1:0]             cond_vector;

  // selector vectors
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      exact[level] = '0;
      for (int sel = 0; sel < NUM_SELECTORS; sel++) begin
        pho_selector_cfg_t              selector;
        logic              [WORD_W-1:0] dict_value;
        selector   = cfg_cond_selector[level][sel];
        dict_value = '0;
        for (int port = 0; port < NUM_DICT_PORTS; port++) begin
          pho_dict_hit_t hit;
          hit = merge_seq_events_s8.dict_hit[port];
          if (hit.hit && ((hit.id ^ selector.dict_id) & selector.dict_id_mask) == '0) begin
            dict_value[hit.position] = 1'b1;
          end
        end

        sel_value[level][sel] = '0;
        unique case (selector.kind)
          SEL_LANE_MATCH: begin
            sel_value[level][sel] = merge_seq_events_s8.lane_hit[selector.index];
          end
          SEL_GROUP_MATCH: begin
            sel_value[level][sel] =
                merge_seq_events_s8.group_hit[selector.index[GROUP_MATCHER_IDX_W-1:0]];
          end
          SEL_DICT: begin
            sel_value[level][sel] = dict_value;
          end
          SEL_PRBS: begin
            sel_value[level][sel] = merge_seq_events_s8.prbs_error[selector.index[LANE_IDX_W-1:0]];
          end
          default: begin
            sel_value[level][sel] = {WORD_W{merge_seq_events_s8.xtrig[selector.index[1:0]]}};
          end
        endcase
        if (selector.kind != SEL_XTRIG) exact[level] = exact[level] | sel_value[level][sel];
      end
    end
  end

  // truth table per offset, row 0 never true
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        logic [NUM_SELECTORS-1:0] row;
        for (int sel = 0; sel < NUM_SELECTORS; sel++) row[sel] = sel_value[level][sel][offset];
        cond_vector[level][offset] = (row != '0) && cfg_cond_truth_table[level][row] &&
                                     (exact[level][offset] || offset == WORD_W - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    cond_entry_cond_s9 <= cond_vector;
  end

endmodule
