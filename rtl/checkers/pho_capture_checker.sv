module pho_capture_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input logic                                      clk,
    input logic                                      rst_n,
    // only some fields of the control, stream and status words are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_ctrl_t                                 regs_capture_ctrl_s0,
    input pho_aligned_word_t   [      NUM_LANES-1:0] deskew_capture_word_s3,
    input pho_group_align_t    [     NUM_GROUPS-1:0] deskew_capture_align_s3,
    input pho_capture_status_t                       capture_regs_status,
    input pho_level_report_t                         seq_capture_report_s16,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      seq_capture_trigger_s16,
    input logic                                      buffer_ram_write_s4,
    input logic                                      buffer_start,
    input logic                                      buffer_arm_s4,
    input logic                                      buffer_disarm_s4,
    input logic                                      dma_ram_read,
    input logic                                      buffer_dma_start,
    input logic                                      dma_buffer_done,
    input logic                [  CAPTURE_IDX_W-1:0] buffer_depth,
    input logic                [    CAPTURE_IDX_W:0] buffer_writes,
    input logic                                      buffer_open_s4,
    input logic                                      buffer_considered,
    input logic                                      buffer_considered_s16,
    input logic                                      buffer_accept_s16,
    input logic                                      buffer_taken,
    input logic                [    CAPTURE_IDX_W:0] buffer_entry_writes_s17,
    input logic                                      buffer_full,
    input logic                                      buffer_end_valid,
    input logic                [CAPTURE_COUNT_W-1:0] buffer_count,
    input logic                [CAPTURE_COUNT_W-1:0] buffer_room,
    input logic                [CAPTURE_COUNT_W-1:0] buffer_entries,
    input logic                [  CAPTURE_IDX_W-1:0] buffer_offset_mask,
    input logic                [  CAPTURE_IDX_W-1:0] buffer_ram_index_s4,
    input logic                [  SEGMENT_IDX_W-1:0] buffer_segment,
    input logic                [  SEGMENT_IDX_W-1:0] buffer_last_segment,
    input logic                [  CAPTURE_IDX_W-1:0] buffer_segment_base,
    input logic                                      buffer_ending_s4,
    input logic                                      buffer_ended_any,
    input logic                [SEGMENT_COUNT_W-1:0] buffer_ended,
    input logic                [                1:0] prefetch_level,
    input logic                                      prefetch_push,
    input logic                                      prefetch_pop,
    input logic                                      prefetch_take,
    input logic                [                5:0] dma_presented,
    input logic                [                5:0] dma_data_owed,

    // starts on their way to the trigger stage
    input logic [STAGE_LEVEL_REPORT:STAGE_ALIGNED+2] buffer_start_line
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned PREFETCH_DEPTH = 2;
  localparam int unsigned WRITE_STAGE = STAGE_ALIGNED + 1;
  localparam int unsigned TRIGGER_LAG = STAGE_LEVEL_REPORT - WRITE_STAGE;
  localparam int unsigned WORD_LAG = STAGE_LEVEL_REPORT - STAGE_ALIGNED;

  typedef struct packed {
    logic                     open;
    logic [SEGMENT_IDX_W-1:0] segment;
    logic [CAPTURE_IDX_W:0]   writes;
  } write_position_t;

  pho_capture_state_e                                 state;
  logic                                               any_lane_s3;
  logic                                               any_group_s3;
  logic                                               command_s0;
  write_position_t    [TRIGGER_LAG:1]                 position_history;
  logic               [   WORD_LAG:1][NUM_GROUPS-1:0] word_history;
  write_position_t                                    own_position;
  write_position_t                                    next_position;
  write_position_t                                    trigger_position;
  logic                                               window_s16;

  assign state = capture_regs_status.state;

  always_comb begin
    any_lane_s3  = 1'b0;
    any_group_s3 = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      any_lane_s3 = any_lane_s3 || deskew_capture_word_s3[lane].valid;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      any_group_s3 = any_group_s3 || deskew_capture_align_s3[group].word_valid;
    end
  end

  // the port is written while capturing and read while draining, never both
  a_write_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ram_write_s4 |-> ((state == CAPTURE_RUNNING) || buffer_start));

  a_read_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) dma_ram_read |-> (state == CAPTURE_DRAINING));

  a_one_port_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(buffer_ram_write_s4 && dma_ram_read));

  // an entry has a lane word exactly when some group delivers
  a_entry_has_group :
  assert property (@(posedge clk) disable iff (!rst_n) any_lane_s3 == any_group_s3);

  // the arm settings are held in one copy, so commands come at least four cycles apart
  assign command_s0 = regs_capture_ctrl_s0.arm || regs_capture_ctrl_s0.rearm ||
      regs_capture_ctrl_s0.disarm;

  a_command_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) command_s0 |=> !command_s0 [* 3]);

  // a capture that ends before a command of its cycle drains, and the arm starts none
  a_skipped_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_arm_s4 && (state == CAPTURE_DRAINING) |=>
      (state != CAPTURE_RUNNING) && capture_regs_status.skipped);

  a_disarm_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_disarm_s4 && !buffer_arm_s4 && (state == CAPTURE_RUNNING) |=>
      (state == ($past(
      buffer_ended_any
  ) ? CAPTURE_DRAINING : CAPTURE_IDLE)));

  // pointer and count bounds
  a_depth_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CAPTURE_RUNNING) |->
      (CAPTURE_COUNT_W'(buffer_depth) + CAPTURE_COUNT_W'(PRETRIGGER_MARGIN) <= buffer_entries));

  a_writes_before_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CAPTURE_RUNNING) && !buffer_full |-> (buffer_writes < buffer_entries));

  a_held_before_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_end_valid |-> ((buffer_count >= buffer_room) && (buffer_count <= buffer_entries) &&
                          (buffer_count - buffer_room <= CAPTURE_COUNT_W'(buffer_depth))));

  // segments: every write stays inside the segment being written, which follows the ended ones,
  // and each end stores one row and counts it once
  a_segment_base :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CAPTURE_RUNNING) |->
      (buffer_segment_base == CAPTURE_IDX_W'(buffer_segment * buffer_entries)));

  a_write_own_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ram_write_s4 && !buffer_start |->
      ((buffer_ram_index_s4 & ~buffer_offset_mask) == buffer_segment_base));

  a_no_ended_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ram_write_s4 && !buffer_start |-> (SEGMENT_COUNT_W'(buffer_segment) == buffer_ended));

  a_row_stored_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ending_s4 |->
      (SEGMENT_COUNT_W'(buffer_segment) == buffer_ended) && (buffer_segment <= buffer_last_segment)
      ##1 (buffer_ended == $past(
      buffer_ended
  ) + 1'b1));

  a_ended_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_ended <= SEGMENT_COUNT_W'(buffer_last_segment) + 1'b1);

  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state == CAPTURE_DRAINING) || (state == CAPTURE_DONE)) |->
      ((capture_regs_status.count >= CAPTURE_COUNT_W'(PRETRIGGER_MARGIN)) &&
       (capture_regs_status.count <= CAPTURE_COUNT_W'(CAPTURE_ENTRIES))));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state == CAPTURE_IDLE) || (state == CAPTURE_RUNNING)) |-> (capture_regs_status.count == '0));

  // trigger entry
  always_ff @(posedge clk) begin
    position_history[1].open    <= buffer_open_s4;
    position_history[1].segment <= buffer_segment;
    position_history[1].writes  <= buffer_writes;
    for (int stage = 2; stage <= TRIGGER_LAG; stage++) begin
      position_history[stage] <= position_history[stage-1];
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      word_history[1][group] <= deskew_capture_align_s3[group].word_valid;
    end
    for (int stage = 2; stage <= WORD_LAG; stage++) begin
      word_history[stage] <= word_history[stage-1];
    end
  end

  assign own_position     = position_history[TRIGGER_LAG];
  assign next_position    = position_history[TRIGGER_LAG-1];
  assign trigger_position = seq_capture_report_s16.beyond_word ? next_position : own_position;
  assign window_s16       = buffer_considered || buffer_start_line[STAGE_LEVEL_REPORT];

  // beyond_word names a completion after the word that its distance group popped in T
  a_beyond_popped_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_capture_trigger_s16 && seq_capture_report_s16.beyond_word |->
      word_history[WORD_LAG][seq_capture_report_s16.group]);

  // the entry is the first of T+1 or later only with beyond_word, and that of T otherwise
  a_trigger_considered :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_considered_s16 == (seq_capture_trigger_s16 && window_s16 && trigger_position.open));

  a_trigger_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_considered_s16 |->
      (buffer_accept_s16 == ((trigger_position.segment == buffer_segment) && !buffer_taken)));

  a_trigger_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_accept_s16 |=> (buffer_entry_writes_s17 == $past(
      trigger_position.writes
  )));

  // drain follows capture
  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_dma_start |-> ((state == CAPTURE_DRAINING) && (buffer_ended != '0)));

  a_drain_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_buffer_done |-> (state == CAPTURE_DRAINING));

  a_status_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    (capture_regs_status.drain_done || capture_regs_status.drain_error) |->
      (state == CAPTURE_DRAINING));

  a_segment_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) capture_regs_status.segment_done |-> $past(
      buffer_ending_s4
  ));

  // prefetch queue
  a_prefetch_level :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_level <= 2'(PREFETCH_DEPTH));

  a_prefetch_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_push |-> ((prefetch_level < 2'(PREFETCH_DEPTH)) || prefetch_pop));

  a_prefetch_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_take |-> (prefetch_level != '0));

  // burst window
  a_window_limit :
  assert property (@(posedge clk) disable iff (!rst_n) dma_presented <= 6'(AXI_MAX_OUTSTANDING));

  a_data_owed_limit :
  assert property (@(posedge clk) disable iff (!rst_n) dma_data_owed <= dma_presented);

  // an arm that meets a drain is dropped
  c_arm_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_arm_s4 && (state == CAPTURE_DRAINING));

  // a taken trigger whose own cycle wrote an entry, with the entry of the next cycle
  c_trigger_beyond_word :
  cover property (@(posedge clk) disable iff (!rst_n)
    buffer_accept_s16 && seq_capture_report_s16.beyond_word &&
      (own_position.writes != next_position.writes));

  // segments
  c_segment_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    buffer_ending_s4 && (buffer_segment != buffer_last_segment));

  c_last_segment_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    buffer_ending_s4 && (buffer_segment == buffer_last_segment) && (buffer_segment != '0));

  c_command_cuts_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
    (buffer_arm_s4 || buffer_disarm_s4) && (state == CAPTURE_RUNNING) && buffer_ended_any);

  c_trigger_not_captured :
  cover property (@(posedge clk) disable iff (!rst_n) capture_regs_status.not_captured != $past(
      capture_regs_status.not_captured
  ));

  c_arm_while_draining :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_capture_ctrl_s0.arm && (state == CAPTURE_DRAINING));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind pho_capture_top pho_capture_checker #(
    .NUM_LANES(NUM_LANES)
) u_capture_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_capture_ctrl_s0   (regs_capture_ctrl_s0),
    .deskew_capture_word_s3 (deskew_capture_word_s3),
    .deskew_capture_align_s3(deskew_capture_align_s3),
    .capture_regs_status    (capture_regs_status),
    .seq_capture_report_s16 (seq_capture_report_s16),
    .seq_capture_trigger_s16(seq_capture_trigger_s16),
    .buffer_ram_write_s4    (buffer_ram_write_s4),
    .buffer_start           (u_buffer.start_s4),
    .buffer_arm_s4          (u_buffer.arm_s4),
    .buffer_disarm_s4       (u_buffer.disarm_s4),
    .dma_ram_read           (dma_ram_read),
    .buffer_dma_start       (buffer_dma_start),
    .dma_buffer_done        (dma_buffer_done),
    .buffer_depth           (u_buffer.depth_q),
    .buffer_writes          (u_buffer.writes_q),
    .buffer_open_s4         (u_buffer.capture_open_s4),
    .buffer_considered      (u_buffer.considered_q),
    .buffer_start_line      (u_buffer.start_q),
    .buffer_considered_s16  (u_buffer.considered_s16),
    .buffer_accept_s16      (u_buffer.accept_s16),
    .buffer_taken           (u_buffer.taken_q),
    .buffer_entry_writes_s17(u_buffer.trigger_writes_s17),
    .buffer_full            (u_buffer.full_q),
    .buffer_end_valid       (u_buffer.end_valid_q),
    .buffer_count           (u_buffer.count_q),
    .buffer_room            (u_buffer.room_q),
    .buffer_entries         (u_buffer.entries_q),
    .buffer_offset_mask     (u_buffer.offset_mask_q),
    .buffer_ram_index_s4    (buffer_ram_index_s4),
    .buffer_segment         (u_buffer.segment_q),
    .buffer_last_segment    (u_buffer.last_segment_q),
    .buffer_segment_base    (u_buffer.segment_base_q),
    .buffer_ending_s4       (u_buffer.ending_s4),
    .buffer_ended_any       (u_buffer.ended_any_q),
    .buffer_ended           (u_buffer.ended_q),
    .prefetch_level         (u_dma.u_prefetch.level_q),
    .prefetch_push          (u_dma.u_prefetch.read_pending_q),
    .prefetch_pop           (u_dma.u_prefetch.pop_now),
    .prefetch_take          (u_dma.u_prefetch.dma_prefetch_take),
    .dma_presented          (u_dma.presented_q),
    .dma_data_owed          (u_dma.data_owed_q)
);
