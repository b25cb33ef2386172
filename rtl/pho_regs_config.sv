module pho_regs_config
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_INDEX_W-1:0] apb_bank_read_index_p1,
    input  logic            [ BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                               apb_bank_read_enable_p1,
    output logic            [  APB_DATA_W-1:0] lane_apb_read_word_p2,
    output logic            [  APB_DATA_W-1:0] group_apb_read_word_p2,
    input  pho_regs_write_t                    apb_bank_write,

    // lane and group setup
    output pho_lane_cfg_t  [ NUM_LANES-1:0] regs_ingress_lane_cfg,
    output pho_group_cfg_t [NUM_GROUPS-1:0] regs_deskew_group_cfg,
    output logic           [NUM_GROUPS-1:0] regs_deskew_realign,

    // status
    input logic              [ NUM_LANES-1:0]                ingress_regs_down,
    input pho_group_status_t [NUM_GROUPS-1:0]                deskew_regs_status,
    input logic              [ NUM_LANES-1:0][   SKEW_W-1:0] deskew_regs_skew,
    input logic              [NUM_GROUPS-1:0][COUNTER_W-1:0] merge_regs_suppressed_count
);

  localparam int unsigned HALF_W = PATTERN_W / 2;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_lane_config_t                                                    lane_config_write;
  pho_regs_group_config_t                                                   group_config_write;
  /* verilator lint_on UNUSEDSIGNAL */
  pho_regs_group_events_t                                                   group_events_write;
  pho_regs_group_events_t [NUM_GROUPS-1:0]                                  group_events_q;
  pho_regs_group_events_t [NUM_GROUPS-1:0]                                  group_events_set;
  pho_regs_group_events_t [NUM_GROUPS-1:0]                                  group_events_clear;

  logic                   [ NUM_LANES-1:0]                                  lane_write_valid;
  logic                   [NUM_GROUPS-1:0]                                  group_write_valid;

  logic                   [ NUM_LANES-1:0][ LANE_WORDS-1:0][APB_DATA_W-1:0] lane_words;
  logic                   [NUM_GROUPS-1:0][GROUP_WORDS-1:0][APB_DATA_W-1:0] group_words;
  logic                   [APB_DATA_W-1:0]                                  lane_read_word;
  logic                   [APB_DATA_W-1:0]                                  group_read_word;

  assign lane_config_write  = pho_regs_lane_config_t'(apb_bank_write.data);
  assign group_config_write = pho_regs_group_config_t'(apb_bank_write.data);
  assign group_events_write = pho_regs_group_events_t'(apb_bank_write.data);

  // lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_write_valid[lane] = apb_bank_write.valid
                                  && (apb_bank_write.select.bank == BANK_LANE)
                                  && (apb_bank_write.select.index == BANK_INDEX_W'(lane))
                                  && (apb_bank_write.select.offset == LANE_CONFIG);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_ingress_lane_cfg[lane] <= '0;
      end else if (lane_write_valid[lane]) begin
        regs_ingress_lane_cfg[lane].invert     <= lane_config_write.invert;
        regs_ingress_lane_cfg[lane].msb_first  <= lane_config_write.msb_first;
        regs_ingress_lane_cfg[lane].down_limit <= lane_config_write.down_limit;
      end
    end

    always_comb begin
      pho_regs_lane_config_t lane_config_word;
      pho_regs_lane_status_t lane_status_word;

      lane_config_word              = '0;
      lane_config_word.invert       = regs_ingress_lane_cfg[lane].invert;
      lane_config_word.msb_first    = regs_ingress_lane_cfg[lane].msb_first;
      lane_config_word.down_limit   = regs_ingress_lane_cfg[lane].down_limit;

      lane_status_word              = '0;
      lane_status_word.down         = ingress_regs_down[lane];
      lane_status_word.skew         = deskew_regs_skew[lane];

      lane_words[lane][LANE_CONFIG] = lane_config_word;
      lane_words[lane][LANE_STATUS] = lane_status_word;
    end
  end

  // groups
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    logic                             group_enabled;
    logic                             setup_write_valid;
    logic           [BANK_WORD_W-1:0] write_word;
    pho_group_cfg_t                   cfg;

    assign group_write_valid[group] = apb_bank_write.valid
                                    && (apb_bank_write.select.bank == BANK_GROUP)
                                    && (apb_bank_write.select.index == BANK_INDEX_W'(group));
    assign write_word = apb_bank_write.select.offset;
    assign cfg = regs_deskew_group_cfg[group];
    assign group_enabled = cfg.enable;

    // an enabled group takes only its enable bit
    assign setup_write_valid = group_write_valid[group] && !group_enabled;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].enable <= 1'b0;
      end else if (group_write_valid[group] && (write_word == GROUP_CONFIG)) begin
        regs_deskew_group_cfg[group].enable <= group_config_write.enable;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].auto_realign <= 1'b0;
        regs_deskew_group_cfg[group].first_lane   <= '0;
        regs_deskew_group_cfg[group].lane_count   <= '0;
        regs_deskew_group_cfg[group].marker_len   <= '0;
      end else if (setup_write_valid && (write_word == GROUP_CONFIG)) begin
        regs_deskew_group_cfg[group].auto_realign <= group_config_write.auto_realign;
        regs_deskew_group_cfg[group].first_lane   <= group_config_write.first_lane;
        regs_deskew_group_cfg[group].lane_count   <= group_config_write.lane_count;
        regs_deskew_group_cfg[group].marker_len   <= group_config_write.marker_len;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].marker[HALF_W-1:0] <= '0;
      end else if (setup_write_valid && (write_word == GROUP_MARKER_LO)) begin
        regs_deskew_group_cfg[group].marker[HALF_W-1:0] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].marker[PATTERN_W-1:HALF_W] <= '0;
      end else if (setup_write_valid && (write_word == GROUP_MARKER_HI)) begin
        regs_deskew_group_cfg[group].marker[PATTERN_W-1:HALF_W] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].marker_mask[HALF_W-1:0] <= '0;
      end else if (setup_write_valid && (write_word == GROUP_MARKER_MASK_LO)) begin
        regs_deskew_group_cfg[group].marker_mask[HALF_W-1:0] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].marker_mask[PATTERN_W-1:HALF_W] <= '0;
      end else if (setup_write_valid && (write_word == GROUP_MARKER_MASK_HI)) begin
        regs_deskew_group_cfg[group].marker_mask[PATTERN_W-1:HALF_W] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_group_cfg[group].marker_period <= '0;
      end else if (setup_write_valid && (write_word == GROUP_MARKER_PERIOD)) begin
        regs_deskew_group_cfg[group].marker_period <= apb_bank_write.data[MARKER_PERIOD_W-1:0];
      end
    end

    // realign command
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_deskew_realign[group] <= 1'b0;
      end else begin
        regs_deskew_realign[group] <= group_write_valid[group]
                                   && (write_word == GROUP_REALIGN)
                                   && apb_bank_write.data[0];
      end
    end

    // sticky events, an event in the cycle of its clear keeps the bit set
    always_comb begin
      group_events_set[group]                 = '0;
      group_events_set[group].loss            = deskew_regs_status[group].loss_event;
      group_events_set[group].align_error     = deskew_regs_status[group].error_event;
      group_events_set[group].period_refused  = deskew_regs_status[group].period_refused;
      group_events_set[group].overlap_refused = deskew_regs_status[group].overlap_refused;

      group_events_clear[group]               = '0;
      if (group_write_valid[group] && (write_word == GROUP_EVENTS)) begin
        group_events_clear[group] = group_events_write;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_events_q[group] <= '0;
      end else begin
        group_events_q[group] <= (group_events_q[group] & ~group_events_clear[group])
                               | group_events_set[group];
      end
    end

    // read words
    always_comb begin
      pho_regs_group_config_t config_word;
      pho_regs_group_status_t status_word;

      config_word                                = '0;
      config_word.enable                         = cfg.enable;
      config_word.auto_realign                   = cfg.auto_realign;
      config_word.first_lane                     = cfg.first_lane;
      config_word.lane_count                     = cfg.lane_count;
      config_word.marker_len                     = cfg.marker_len;

      status_word                                = '0;
      status_word.state                          = deskew_regs_status[group].state;
      status_word.byte_phase                     = deskew_regs_status[group].byte_phase;
      status_word.ref_lane                       = deskew_regs_status[group].ref_lane;

      group_words[group]                         = '0;
      group_words[group][GROUP_CONFIG]           = config_word;
      group_words[group][GROUP_MARKER_LO]        = cfg.marker[HALF_W-1:0];
      group_words[group][GROUP_MARKER_HI]        = cfg.marker[PATTERN_W-1:HALF_W];
      group_words[group][GROUP_MARKER_MASK_LO]   = cfg.marker_mask[HALF_W-1:0];
      group_words[group][GROUP_MARKER_MASK_HI]   = cfg.marker_mask[PATTERN_W-1:HALF_W];
      group_words[group][GROUP_MARKER_PERIOD]    = APB_DATA_W'(cfg.marker_period);
      group_words[group][GROUP_STATUS]           = status_word;
      group_words[group][GROUP_EVENTS]           = group_events_q[group];
      group_words[group][GROUP_SUPPRESSED_COUNT] = merge_regs_suppressed_count[group];
    end
  end

  // read mux
  always_comb begin
    lane_read_word = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int word = 0; word < LANE_WORDS; word++) begin
        if ((apb_bank_read_index_p1 == BANK_INDEX_W'(lane))
            && (apb_bank_read_offset_p1 == BANK_WORD_W'(word))) begin
          lane_read_word = lane_read_word | lane_words[lane][word];
        end
      end
    end
  end

  always_comb begin
    group_read_word = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int word = 0; word < GROUP_WORDS; word++) begin
        if ((apb_bank_read_index_p1 == BANK_INDEX_W'(group))
            && (apb_bank_read_offset_p1 == BANK_WORD_W'(word))) begin
          group_read_word = group_read_word | group_words[group][word];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      lane_apb_read_word_p2  <= lane_read_word;
      group_apb_read_word_p2 <= group_read_word;
    end
  end

endmodule
