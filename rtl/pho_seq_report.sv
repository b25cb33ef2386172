module pho_seq_report
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pho_group_position_t [NUM_GROUPS-1:0] top_report_position_s12,
    input logic [NUM_LEVELS-1:0][GROUP_IDX_W-1:0] top_report_group_s12,
    input logic loop_report_valid_s15,
    input logic [LEVEL_IDX_W-1:0] loop_report_level_s15,
    input logic loop_report_first_s15,
    input logic [OFFSET_W-1:0] loop_report_first_offset_s15,
    input logic [SEQ_CHAIN_COUNT_W-1:0] loop_report_chain_count_s15,
    input logic [SEQ_CHAIN_MAX-1:0][OFFSET_W-1:0] loop_report_chain_offset_s15,
    input logic loop_report_trigger_s15,
    output logic [NUM_LEVELS-1:0] report_reduce_ahead_valid_s13,
    output logic [NUM_LEVELS-1:0] report_reduce_back_valid_s15,
    output pho_level_report_t [NUM_LEVELS-1:0] seq_io_report_s16,
    output logic seq_capture_trigger_s16
);

  localparam int unsigned UPPER_SPLIT = 28;

  // position of each level's distance group, for the loop and the reports
  pho_group_position_t [NUM_LEVELS-1:0]                            level_position_s13;
  pho_group_position_t [NUM_LEVELS-1:0]                            level_position_s14;
  pho_group_position_t [NUM_LEVELS-1:0]                            level_position_s15;
  logic                [NUM_LEVELS-1:0][          GROUP_IDX_W-1:0] group_s13;
  logic                [NUM_LEVELS-1:0][          GROUP_IDX_W-1:0] group_s14;
  logic                [NUM_LEVELS-1:0][          GROUP_IDX_W-1:0] group_s15;
  logic                [NUM_LEVELS-1:0][     UPPER_SPLIT:OFFSET_W] upper_low_next_s14;
  logic                [NUM_LEVELS-1:0][TIMESTAMP_W-1:UPPER_SPLIT] upper_high_next_s14;
  logic                [NUM_LEVELS-1:0][   TIMESTAMP_W-1:OFFSET_W] upper_next_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_position_s13  <= '0;
      level_position_s14  <= '0;
      level_position_s15  <= '0;
      group_s13           <= '0;
      group_s14           <= '0;
      group_s15           <= '0;
      upper_low_next_s14  <= '0;
      upper_high_next_s14 <= '0;
      upper_next_s15      <= '0;
    end else begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        level_position_s13[level] <= top_report_position_s12[top_report_group_s12[level]];
      end
      level_position_s14 <= level_position_s13;
      level_position_s15 <= level_position_s14;
      // the upper bits are incremented in two halves, and the carry of the lower one is applied a stage later
      for (int level = 0; level < NUM_LEVELS; level++) begin
        upper_low_next_s14[level]  <= {1'b0, level_position_s13[level].base_ui[UPPER_SPLIT-1:OFFSET_W]} + 1'b1;
        upper_high_next_s14[level] <= level_position_s13[level].base_ui[TIMESTAMP_W-1:UPPER_SPLIT] + 1'b1;
        upper_next_s15[level] <= {
          upper_low_next_s14[level][UPPER_SPLIT] ? upper_high_next_s14[level] :
                                      level_position_s14[level].base_ui[TIMESTAMP_W-1:UPPER_SPLIT],
          upper_low_next_s14[level][UPPER_SPLIT-1:OFFSET_W]
        };
      end
      group_s13 <= top_report_group_s12;
      group_s14 <= group_s13;
      group_s15 <= group_s14;
    end
  end

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      report_reduce_ahead_valid_s13[level] = level_position_s13[level].word_valid;
      report_reduce_back_valid_s15[level]  = level_position_s15[level].word_valid;
    end
  end

  // stage 16: one report per completed level, with its timestamp, and the trigger for capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_io_report_s16       <= '0;
      seq_capture_trigger_s16 <= 1'b0;
    end else begin
      seq_capture_trigger_s16 <= loop_report_trigger_s15;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        logic                [LEVEL_IDX_W-1:0] rank;
        logic                                  complete;
        logic                [   OFFSET_W-1:0] offset;
        pho_group_position_t                   where;
        logic                [     OFFSET_W:0] lower;

        rank = LEVEL_IDX_W'(level) - loop_report_level_s15;
        complete = loop_report_valid_s15 && loop_report_first_s15 &&
                   (rank == '0 || (LEVEL_IDX_W'(level) > loop_report_level_s15 &&
                                   rank <= LEVEL_IDX_W'(loop_report_chain_count_s15)));
        unique case (rank)
          LEVEL_IDX_W'(1): offset = loop_report_chain_offset_s15[0];
          LEVEL_IDX_W'(2): offset = loop_report_chain_offset_s15[1];
          LEVEL_IDX_W'(3): offset = loop_report_chain_offset_s15[2];
          default:         offset = loop_report_first_offset_s15;
        endcase
        where = level_position_s15[level];
        seq_io_report_s16[level].complete <= complete;
        seq_io_report_s16[level].offset   <= complete ? offset : '0;
        seq_io_report_s16[level].group    <= complete ? group_s15[level] : '0;
        // the timestamp adds the offset to the low bits and takes the upper bits ready incremented
        lower = {1'b0, where.base_ui[OFFSET_W-1:0]} + (where.word_valid ? {1'b0, offset} : '0);
        seq_io_report_s16[level].timestamp <= !complete ? '0 :
            {lower[OFFSET_W] ? upper_next_s15[level] : where.base_ui[TIMESTAMP_W-1:OFFSET_W], lower[OFFSET_W-1:0]};
      end
    end
  end

endmodule
