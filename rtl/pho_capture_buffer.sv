module pho_capture_buffer
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES,
    parameter int unsigned ADDR_W    = 40,
    parameter int unsigned ENTRY_W   = $bits(pho_capture_meta_t) + NUM_LANES * (WORD_W + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  pho_capture_cfg_t                         regs_capture_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // the armed level and the commit are not needed here
    input  pho_ctrl_t                                regs_capture_ctrl_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pho_aligned_word_t  [      NUM_LANES-1:0] deskew_capture_word_s3,
    input  pho_group_align_t   [     NUM_GROUPS-1:0] deskew_capture_align_s3,
    input  logic                                     seq_capture_trigger_s16,
    /* verilator lint_off UNUSEDSIGNAL */
    // the complete bit comes on its own port
    input  pho_level_report_t                        seq_capture_report_s16,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     dma_buffer_done,
    output logic                                     buffer_ram_write_s4,
    output logic               [  CAPTURE_IDX_W-1:0] buffer_ram_index_s4,
    output logic               [        ENTRY_W-1:0] buffer_ram_entry_s4,
    output logic                                     buffer_dma_start,
    output logic               [CAPTURE_COUNT_W-1:0] buffer_dma_count,
    output logic               [CAPTURE_COUNT_W-1:0] buffer_dma_room,
    output logic               [  CAPTURE_IDX_W-1:0] buffer_dma_offset_mask,
    output logic               [SEGMENT_COUNT_W-1:0] buffer_dma_segments,
    input  logic               [  SEGMENT_IDX_W-1:0] dma_buffer_row_index,
    output logic               [  CAPTURE_IDX_W-1:0] buffer_dma_row_oldest,
    output logic               [CAPTURE_COUNT_W-1:0] buffer_dma_row_held,
    output logic               [         ADDR_W-1:0] buffer_dma_base,
    output pho_capture_state_e                       buffer_regs_state,
    output logic               [CAPTURE_COUNT_W-1:0] buffer_regs_count,
    output logic                                     buffer_regs_skipped,
    output logic                                     buffer_regs_segment_done,
    output logic               [SEGMENT_COUNT_W-1:0] buffer_regs_segments_ended,
    output logic               [      COUNTER_W-1:0] buffer_regs_not_captured,
    output pho_segment_row_t                         buffer_regs_row
);

  localparam int unsigned WRITE_STAGE = STAGE_ALIGNED + 1;
  localparam int unsigned TRIGGER_STAGE = STAGE_LEVEL_REPORT;
  localparam int unsigned TRIGGER_LAG = TRIGGER_STAGE - WRITE_STAGE;
  localparam int unsigned WRITES_W = CAPTURE_IDX_W + 1;
  localparam int unsigned CYCLE_PARTS = 3;
  localparam int unsigned CYCLE_PART_W = TIMESTAMP_W / CYCLE_PARTS;
  localparam int unsigned BURST_ALIGN_W = 8;

  // write position of the next entry, as seen by a trigger of the same reference cycle
  typedef struct packed {
    logic                     open;
    logic [SEGMENT_IDX_W-1:0] segment;
    logic                     full;
    logic [WRITES_W-1:0]      writes;
  } write_mark_t;

  typedef struct packed {
    logic                       enable;
    logic [SEGMENT_SHIFT_W-1:0] segment_shift;
    logic [CAPTURE_IDX_W-1:0]   depth;
    logic [ADDR_W-1:0]          base;
  } arm_setup_t;

  typedef struct packed {
    logic [OFFSET_W-1:0]    offset;
    logic [GROUP_IDX_W-1:0] group;
    logic [TIMESTAMP_W-1:0] timestamp;
  } trigger_report_t;

  // commands, delayed to the write stage
  logic                                                               arm_s0;
  logic                                                               disarm_s0;
  logic               [              WRITE_STAGE:1]                   arm_q;
  logic               [              WRITE_STAGE:1]                   disarm_q;
  arm_setup_t                                                         arm_setup_q;
  logic                                                               arm_s4;
  logic                                                               disarm_s4;
  logic                                                               cut_ready_s4;
  logic                                                               ended_s4;
  logic                                                               switch_s4;
  logic                                                               start_s4;
  logic                                                               cut_s4;
  logic                                                               stop_s4;
  logic               [TRIGGER_STAGE:WRITE_STAGE+1]                   start_q;

  // settings of the running capture, kept through its drain
  logic               [          CAPTURE_IDX_W-1:0]                   depth_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   room_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   entries_q;
  logic               [          CAPTURE_IDX_W-1:0]                   offset_mask_q;
  logic               [          SEGMENT_IDX_W-1:0]                   last_segment_q;
  logic               [                 ADDR_W-1:0]                   base_q;

  // state
  pho_capture_state_e                                                 state_q;
  pho_capture_state_e                                                 state_next;
  logic                                                               considered_q;
  logic                                                               skipped_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   count_status_q;

  // entry at the write stage
  logic                                                               entry_load_s3;
  logic                                                               entry_valid_s4;
  logic               [              NUM_LANES-1:0]                   lane_valid_s4;
  logic               [              NUM_LANES-1:0][      WORD_W-1:0] lane_data_s4;
  logic               [             NUM_GROUPS-1:0]                   group_valid_s4;
  logic               [             NUM_GROUPS-1:0]                   group_first_s4;
  logic               [             NUM_GROUPS-1:0]                   group_lost_s4;
  logic               [            CYCLE_PARTS-1:0][CYCLE_PART_W-1:0] cycle_q;
  logic                                                               cycle_wrap_q;
  logic                                                               cycle_count;
  pho_capture_meta_t                                                  meta_s4;

  // write position
  logic                                                               write_s4;
  logic               [               WRITES_W-1:0]                   writes_q;
  logic               [               WRITES_W-1:0]                   writes_next;
  logic                                                               full_q;
  logic               [          SEGMENT_IDX_W-1:0]                   segment_q;
  logic               [          CAPTURE_IDX_W-1:0]                   segment_base_q;
  logic               [          CAPTURE_IDX_W-1:0]                   segment_base_next_q;
  logic                                                               last_segment_now_q;
  write_mark_t        [              TRIGGER_LAG:1]                   mark_q;

  // trigger decision and the end of the segment
  logic                                                               beyond_s16;
  /* verilator lint_off UNUSEDSIGNAL */
  // the segments are compared before the select
  write_mark_t                                                        trigger_mark;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                               own_in_segment;
  logic                                                               next_in_segment;
  logic                                                               trigger_in_segment;
  logic                                                               considered_s16;
  logic                                                               accept_s16;
  logic                                                               refuse_s16;
  logic                                                               taken_q;
  logic                                                               trigger_s17;
  logic                                                               trigger_full_s17;
  logic               [               WRITES_W-1:0]                   trigger_writes_s17;
  trigger_report_t                                                    trigger_report_s17;
  logic               [        CAPTURE_COUNT_W-1:0]                   depth_wide;
  logic               [        CAPTURE_COUNT_W-1:0]                   before_available;
  logic                                                               depth_held;
  logic               [          CAPTURE_IDX_W-1:0]                   trigger_offset;
  logic               [          CAPTURE_IDX_W-1:0]                   oldest_deep;
  logic               [          CAPTURE_IDX_W-1:0]                   oldest_short;
  logic               [        CAPTURE_COUNT_W-1:0]                   count_short;
  logic               [        CAPTURE_COUNT_W-1:0]                   total_short;
  logic                                                               end_valid_q;
  logic                                                               end_valid_next;
  logic               [               WRITES_W-1:0]                   last_writes_q;
  logic               [               WRITES_W-1:0]                   last_writes_next;
  logic                                                               at_last_q;
  logic               [          CAPTURE_IDX_W-1:0]                   oldest_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   count_q;
  logic                                                               capture_open_s3;
  logic                                                               capture_open_s4;
  logic                                                               ending_s4;
  logic                                                               final_end_s4;

  // ended segments, the drain and the counts
  pho_segment_row_t   [           MAX_SEGMENTS-1:0]                   table_q;
  pho_segment_row_t                                                   row_shown_q;
  logic               [        SEGMENT_COUNT_W-1:0]                   ended_q;
  logic                                                               ended_any_q;
  logic                                                               ended_any_next;
  logic               [        CAPTURE_COUNT_W-1:0]                   ended_sum_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   room_plus_sum_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   entries_plus_sum_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   drain_count_q;
  logic                                                               segment_done_q;
  logic               [              COUNTER_W-1:0]                   not_captured_q;
  logic                                                               start_dma_q;
  logic               [                        2:1]                   cut_dma_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the drain reads the entry fields of a row
  pho_segment_row_t                                                   dma_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // commands
  // an arm, rearm or disarm of reference cycle W reaches the capture at the write stage of W, so
  // the entries of earlier cycles can still end the running capture, which is then drained; a
  // rearm of a segmented capture restarts the sequencer alone and is not a command here
  assign arm_s0 = regs_capture_ctrl_s0.arm ||
      (regs_capture_ctrl_s0.rearm && !regs_capture_ctrl_s0.segmented);
  assign disarm_s0 = regs_capture_ctrl_s0.disarm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q    <= '0;
      disarm_q <= '0;
    end else begin
      arm_q    <= {arm_q[WRITE_STAGE-1:1], arm_s0};
      disarm_q <= {disarm_q[WRITE_STAGE-1:1], disarm_s0};
    end
  end

  // commands reach here at least four cycles apart, so one copy of the settings serves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_setup_q <= '0;
    end else if (arm_s0) begin
      arm_setup_q.enable <= regs_capture_cfg.enable;
      arm_setup_q.segment_shift <= regs_capture_cfg.segment_shift;
      arm_setup_q.depth <= regs_capture_cfg.pretrigger_depth;
      arm_setup_q.base <= {regs_capture_cfg.dma_base[ADDR_W-1:BURST_ALIGN_W], BURST_ALIGN_W'(0)};
    end
  end

  // a running capture with an ended segment is cut by a command and drains what has ended
  assign arm_s4       = arm_q[WRITE_STAGE];
  assign disarm_s4    = disarm_q[WRITE_STAGE];
  assign cut_ready_s4 = (state_q == CAPTURE_RUNNING) && ended_any_q;
  assign ended_s4     = (state_q == CAPTURE_DRAINING) || cut_ready_s4;
  assign switch_s4    = arm_s4 && !ended_s4;
  assign start_s4     = switch_s4 && arm_setup_q.enable;
  assign cut_s4       = (arm_s4 || disarm_s4) && cut_ready_s4;
  assign stop_s4      = disarm_s4 && (state_q == CAPTURE_RUNNING) && !ended_any_q;

  // start of a capture, carried on to the trigger stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (arm_s0 || disarm_s0) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[TRIGGER_STAGE-1:WRITE_STAGE+1], start_s4};
    end
  end

  // the first entry of a capture is written in the cycle these load, at offset 0 of segment 0,
  // where a stale mask gives the same index and no wrap as long as the mask is never 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q        <= '0;
      room_q         <= '0;
      entries_q      <= '0;
      offset_mask_q  <= '1;
      last_segment_q <= '0;
      base_q         <= '0;
    end else if (start_s4) begin
      depth_q <= arm_setup_q.depth;
      room_q <= (CAPTURE_COUNT_W'(CAPTURE_ENTRIES) >> arm_setup_q.segment_shift) -
          CAPTURE_COUNT_W'(arm_setup_q.depth);
      entries_q <= CAPTURE_COUNT_W'(CAPTURE_ENTRIES) >> arm_setup_q.segment_shift;
      offset_mask_q <= CAPTURE_IDX_W'({CAPTURE_IDX_W{1'b1}} >> arm_setup_q.segment_shift);
      last_segment_q <= SEGMENT_IDX_W'((1 << arm_setup_q.segment_shift) - 1);
      base_q <= arm_setup_q.base;
    end
  end

  // entry register
  assign entry_load_s3 = (state_q == CAPTURE_RUNNING) || arm_q[WRITE_STAGE-1] || arm_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_s4 <= 1'b0;
    end else begin
      entry_valid_s4 <= 1'b0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (deskew_capture_align_s3[group].word_valid) begin
          entry_valid_s4 <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_load_s3) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_valid_s4[lane] <= deskew_capture_word_s3[lane].valid;
        lane_data_s4[lane]  <= deskew_capture_word_s3[lane].valid ?
            deskew_capture_word_s3[lane].data : '0;
      end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        group_valid_s4[group] <= deskew_capture_align_s3[group].word_valid;
        group_first_s4[group] <= deskew_capture_align_s3[group].first_word;
        group_lost_s4[group]  <= deskew_capture_align_s3[group].lost;
      end
    end
  end

  // reference cycle since arm, in three parts whose carries come from registers
  assign cycle_count = capture_open_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= '0;
      cycle_wrap_q <= 1'b0;
    end else if (arm_q[WRITE_STAGE-1]) begin
      cycle_q      <= '0;
      cycle_wrap_q <= 1'b0;
    end else if (cycle_count) begin
      cycle_q[0]   <= cycle_q[0] + 1'b1;
      cycle_wrap_q <= (cycle_q[0] == CYCLE_PART_W'({CYCLE_PART_W{1'b1}} - 1));
      if (cycle_wrap_q) begin
        cycle_q[1] <= cycle_q[1] + 1'b1;
      end
      if (cycle_wrap_q && (&cycle_q[1])) begin
        cycle_q[2] <= cycle_q[2] + 1'b1;
      end
    end
  end

  always_comb begin
    meta_s4       = '0;
    meta_s4.cycle = cycle_q;
    meta_s4.lost  = group_lost_s4;
    meta_s4.first = group_first_s4;
    meta_s4.valid = group_valid_s4;
  end

  // write; the entry of the command's own cycle already belongs to the new acquisition. The
  // capture is open in a cycle if it runs and meets no command there, or if a command starts it,
  // and the flag is registered from the next state to keep the state decode off the RAM enable
  assign ended_any_next = (state_next == CAPTURE_RUNNING) && !switch_s4 &&
      (ended_any_q || ending_s4);

  always_comb begin
    capture_open_s3 = (state_next == CAPTURE_RUNNING) && !disarm_q[WRITE_STAGE-1];
    if (arm_q[WRITE_STAGE-1]) begin
      capture_open_s3 = arm_setup_q.enable && (state_next != CAPTURE_DRAINING) && !ended_any_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_open_s4 <= 1'b0;
    end else begin
      capture_open_s4 <= capture_open_s3;
    end
  end

  // the last entry of a segment is known a cycle ahead, so its write meets no compare
  assign write_s4     = entry_valid_s4 && capture_open_s4;
  assign ending_s4    = write_s4 && at_last_q;
  assign final_end_s4 = ending_s4 && last_segment_now_q;

  always_comb begin
    writes_next = writes_q;
    if (arm_q[WRITE_STAGE-1] || (ending_s4 && !last_segment_now_q)) begin
      writes_next = '0;
    end else if (write_s4) begin
      writes_next = writes_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
      full_q   <= 1'b0;
    end else begin
      writes_q <= writes_next;
      if (arm_q[WRITE_STAGE-1] || (ending_s4 && !last_segment_now_q)) begin
        full_q <= 1'b0;
      end else if (write_s4 && ((writes_q[CAPTURE_IDX_W-1:0] & offset_mask_q) == offset_mask_q)) begin
        full_q <= 1'b1;
      end
    end
  end

  // segment being written, its first RAM entry and the next segment's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_q           <= '0;
      segment_base_q      <= '0;
      segment_base_next_q <= '0;
      last_segment_now_q  <= 1'b0;
    end else if (arm_q[WRITE_STAGE-1]) begin
      segment_q           <= '0;
      segment_base_q      <= '0;
      segment_base_next_q <= CAPTURE_IDX_W'(CAPTURE_ENTRIES >> arm_setup_q.segment_shift);
      last_segment_now_q  <= (arm_setup_q.segment_shift == '0);
    end else if (ending_s4 && !last_segment_now_q) begin
      segment_q           <= segment_q + 1'b1;
      segment_base_q      <= segment_base_next_q;
      segment_base_next_q <= segment_base_next_q + CAPTURE_IDX_W'(entries_q);
      last_segment_now_q  <= (segment_q + 1'b1 == last_segment_q);
    end
  end

  assign buffer_ram_write_s4 = write_s4;
  assign buffer_ram_index_s4 = segment_base_q | (writes_q[CAPTURE_IDX_W-1:0] & offset_mask_q);
  assign buffer_ram_entry_s4 = ENTRY_W'({meta_s4, lane_valid_s4, lane_data_s4});

  // write position of each reference cycle, carried to the trigger stage
  // a trigger is considered only after a start has passed the whole line, so no reset is needed
  always_ff @(posedge clk) begin
    mark_q[1].open    <= capture_open_s4;
    mark_q[1].segment <= segment_q;
    mark_q[1].full    <= full_q;
    mark_q[1].writes  <= writes_q;
    for (int stage = 2; stage <= TRIGGER_LAG; stage++) begin
      mark_q[stage] <= mark_q[stage-1];
    end
  end

  // a trigger beyond the word that its distance group popped in T lies in the next word of that
  // group, so it takes the first entry of T+1 or later. Both marks are compared with the segment
  // beforehand to leave the late beyond_word a select only
  assign beyond_s16 = seq_capture_report_s16.beyond_word;
  assign own_in_segment = (mark_q[TRIGGER_LAG].segment == segment_q);
  assign next_in_segment = (mark_q[TRIGGER_LAG-1].segment == segment_q);
  assign trigger_mark = beyond_s16 ? mark_q[TRIGGER_LAG-1] : mark_q[TRIGGER_LAG];
  assign trigger_in_segment = beyond_s16 ? next_in_segment : own_in_segment;

  // triggers of reference cycle Ta or later are considered until the next command; one whose
  // entry lies in the segment being written takes it if it has no trigger yet, and any other
  // whose entry lies in the capture is counted. A trigger of a cycle before W-15 can still end
  // a segment before a command of cycle W, so it is considered up to the command's own cycle
  assign considered_s16 = seq_capture_trigger_s16 && (considered_q || start_q[TRIGGER_STAGE]) &&
      trigger_mark.open;
  assign accept_s16 = considered_s16 && trigger_in_segment && !taken_q;
  assign refuse_s16 = considered_s16 && !accept_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      considered_q <= 1'b0;
    end else if (arm_s0 || disarm_s0) begin
      considered_q <= 1'b0;
    end else if (start_q[TRIGGER_STAGE]) begin
      considered_q <= 1'b1;
    end
  end

  // the last segment keeps its taken flag after it ends, so later triggers are only counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (arm_q[WRITE_STAGE-1] || (ending_s4 && !last_segment_now_q)) begin
      taken_q <= 1'b0;
    end else if (accept_s16) begin
      taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_captured_q <= '0;
    end else if (start_s4) begin
      not_captured_q <= '0;
    end else if (refuse_s16 && (not_captured_q != '1)) begin
      not_captured_q <= not_captured_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_s17 <= 1'b0;
    end else begin
      trigger_s17 <= accept_s16;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s16) begin
      trigger_full_s17             <= trigger_mark.full;
      trigger_writes_s17           <= trigger_mark.writes;
      trigger_report_s17.offset    <= seq_capture_report_s16.offset;
      trigger_report_s17.group     <= seq_capture_report_s16.group;
      trigger_report_s17.timestamp <= seq_capture_report_s16.timestamp;
    end
  end

  // entries kept before the trigger entry, and the last write after it; the depth and the
  // entries written are compared beside the sums, so the result is a select of the two. The
  // segment of an accepted trigger is the one being written until its end is known
  assign depth_wide = CAPTURE_COUNT_W'(depth_q);
  assign before_available = trigger_full_s17 ? entries_q : trigger_writes_s17;
  assign depth_held = (depth_wide < before_available);
  assign trigger_offset = trigger_writes_s17[CAPTURE_IDX_W-1:0] & offset_mask_q;
  assign oldest_deep = segment_base_q |
      ((trigger_writes_s17[CAPTURE_IDX_W-1:0] - depth_q) & offset_mask_q);
  assign oldest_short = trigger_full_s17 ? (segment_base_q | trigger_offset) : segment_base_q;
  assign count_short = before_available + room_q;
  assign total_short = before_available + room_plus_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q      <= '0;
      count_q       <= '0;
      drain_count_q <= '0;
    end else if (trigger_s17) begin
      oldest_q      <= depth_held ? oldest_deep : oldest_short;
      count_q       <= depth_held ? entries_q : count_short;
      drain_count_q <= depth_held ? entries_plus_sum_q : total_short;
    end else if (cut_s4) begin
      drain_count_q <= ended_sum_q;
    end
  end

  always_comb begin
    end_valid_next   = end_valid_q;
    last_writes_next = last_writes_q;
    if (arm_q[WRITE_STAGE-1] || ending_s4) begin
      end_valid_next = 1'b0;
    end else if (trigger_s17) begin
      end_valid_next   = 1'b1;
      last_writes_next = trigger_writes_s17 + room_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q   <= 1'b0;
      last_writes_q <= '0;
      at_last_q     <= 1'b0;
    end else begin
      end_valid_q   <= end_valid_next;
      last_writes_q <= last_writes_next;
      at_last_q     <= end_valid_next && (writes_next == last_writes_next);
    end
  end

  // segment table, written at each segment end; rows past the ended count read 0
  always_ff @(posedge clk) begin
    for (int row = 0; row < MAX_SEGMENTS; row++) begin
      if (ending_s4 && (segment_q == SEGMENT_IDX_W'(row))) begin
        table_q[row].entries_held <= count_q;
        table_q[row].oldest_entry <= oldest_q;
        table_q[row].offset       <= trigger_report_s17.offset;
        table_q[row].group        <= trigger_report_s17.group;
        table_q[row].timestamp    <= trigger_report_s17.timestamp;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q     <= '0;
      ended_any_q <= 1'b0;
      ended_sum_q <= '0;
    end else if (start_s4) begin
      ended_q     <= '0;
      ended_any_q <= 1'b0;
      ended_sum_q <= '0;
    end else begin
      ended_any_q <= ended_any_next;
      if (ending_s4) begin
        ended_q     <= ended_q + 1'b1;
        ended_sum_q <= ended_sum_q + count_q;
      end
    end
  end

  // sums for the drain count of the last segment, a cycle behind the ended sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_plus_sum_q    <= '0;
      entries_plus_sum_q <= '0;
    end else begin
      room_plus_sum_q    <= room_q + ended_sum_q;
      entries_plus_sum_q <= entries_q + ended_sum_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_done_q <= 1'b0;
    end else begin
      segment_done_q <= ending_s4;
    end
  end

  // the row shown to software is registered, to keep the table select off the read mux
  always_ff @(posedge clk) begin
    row_shown_q <= '0;
    if (SEGMENT_COUNT_W'(regs_capture_cfg.segment_index) < ended_q) begin
      row_shown_q <= table_q[regs_capture_cfg.segment_index];
    end
  end

  assign dma_row = table_q[dma_buffer_row_index];

  // capture state
  always_comb begin
    state_next = state_q;
    if (switch_s4) begin
      state_next = arm_setup_q.enable ? CAPTURE_RUNNING : CAPTURE_IDLE;
    end else if (cut_s4 || final_end_s4) begin
      state_next = CAPTURE_DRAINING;
    end else if (stop_s4) begin
      state_next = CAPTURE_IDLE;
    end else if ((state_q == CAPTURE_DRAINING) && dma_buffer_done) begin
      state_next = CAPTURE_DONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CAPTURE_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped_q <= 1'b0;
    end else if (arm_s4) begin
      skipped_q <= ended_s4;
    end
  end

  // a drain cut by a command starts once its count has reached the DMA's registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_dma_q <= 1'b0;
      cut_dma_q   <= '0;
    end else begin
      cut_dma_q   <= {cut_dma_q[1], cut_s4};
      start_dma_q <= final_end_s4 || cut_dma_q[2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_status_q <= '0;
    end else if (switch_s4) begin
      count_status_q <= '0;
    end else if (final_end_s4) begin
      count_status_q <= drain_count_q;
    end else if (cut_s4) begin
      count_status_q <= ended_sum_q;
    end
  end

  assign buffer_dma_start           = start_dma_q;
  assign buffer_dma_count           = drain_count_q;
  assign buffer_dma_room            = room_q;
  assign buffer_dma_offset_mask     = offset_mask_q;
  assign buffer_dma_segments        = ended_q;
  assign buffer_dma_row_oldest      = dma_row.oldest_entry;
  assign buffer_dma_row_held        = dma_row.entries_held;
  assign buffer_dma_base            = base_q;
  assign buffer_regs_state          = state_q;
  assign buffer_regs_count          = count_status_q;
  assign buffer_regs_skipped        = skipped_q;
  assign buffer_regs_segment_done   = segment_done_q;
  assign buffer_regs_segments_ended = ended_q;
  assign buffer_regs_not_captured   = not_captured_q;
  assign buffer_regs_row            = row_shown_q;

endmodule
