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
    input  logic                                     dma_buffer_done,
    output logic                                     buffer_ram_write_s4,
    output logic               [  CAPTURE_IDX_W-1:0] buffer_ram_index_s4,
    output logic               [        ENTRY_W-1:0] buffer_ram_entry_s4,
    output logic                                     buffer_dma_start,
    output logic               [  CAPTURE_IDX_W-1:0] buffer_dma_oldest,
    output logic               [CAPTURE_COUNT_W-1:0] buffer_dma_count,
    output logic               [  CAPTURE_IDX_W-1:0] buffer_dma_trigger_index,
    output logic               [         ADDR_W-1:0] buffer_dma_base,
    output pho_capture_state_e                       buffer_regs_state,
    output logic               [CAPTURE_COUNT_W-1:0] buffer_regs_count,
    output logic                                     buffer_regs_skipped
);

  localparam int unsigned WRITE_STAGE = STAGE_ALIGNED + 1;
  localparam int unsigned TRIGGER_STAGE = STAGE_LEVEL_REPORT;
  localparam int unsigned TRIGGER_LAG = TRIGGER_STAGE - WRITE_STAGE;
  localparam int unsigned WRITES_W = CAPTURE_IDX_W + 1;
  localparam int unsigned CYCLE_PARTS = 3;
  localparam int unsigned CYCLE_PART_W = TIMESTAMP_W / CYCLE_PARTS;
  localparam int unsigned BURST_ALIGN_W = 8;

  typedef struct packed {
    logic                full;
    logic [WRITES_W-1:0] writes;
  } write_mark_t;

  typedef struct packed {
    logic                     enable;
    logic [CAPTURE_IDX_W-1:0] depth;
    logic [ADDR_W-1:0]        base;
  } arm_setup_t;

  // commands, delayed to the write stage
  logic                                                               arm_s0;
  logic                                                               disarm_s0;
  logic               [              WRITE_STAGE:1]                   arm_q;
  logic               [              WRITE_STAGE:1]                   disarm_q;
  arm_setup_t                                                         arm_setup_q;
  logic                                                               arm_s4;
  logic                                                               disarm_s4;
  logic                                                               ended_s4;
  logic                                                               switch_s4;
  logic                                                               start_s4;
  logic                                                               stop_s4;
  logic               [TRIGGER_STAGE:WRITE_STAGE+1]                   start_q;

  // settings of the running capture
  logic               [          CAPTURE_IDX_W-1:0]                   depth_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   room_q;
  logic               [                 ADDR_W-1:0]                   base_q;

  // state
  pho_capture_state_e                                                 state_q;
  pho_capture_state_e                                                 state_next;
  logic                                                               waiting_q;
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
  logic                                                               full_q;
  write_mark_t        [              TRIGGER_LAG:1]                   mark_q;

  // trigger, end of capture and drain setup
  logic                                                               accept_s16;
  logic                                                               trigger_s17;
  write_mark_t                                                        trigger_mark_s17;
  logic               [        CAPTURE_COUNT_W-1:0]                   depth_wide;
  logic               [        CAPTURE_COUNT_W-1:0]                   before_available;
  logic                                                               depth_held;
  logic               [          CAPTURE_IDX_W-1:0]                   oldest_deep;
  logic               [          CAPTURE_IDX_W-1:0]                   oldest_short;
  logic               [        CAPTURE_COUNT_W-1:0]                   count_short;
  logic                                                               end_valid_q;
  logic               [               WRITES_W-1:0]                   last_writes_q;
  logic               [          CAPTURE_IDX_W-1:0]                   oldest_q;
  logic               [        CAPTURE_COUNT_W-1:0]                   count_q;
  logic               [          CAPTURE_IDX_W-1:0]                   trigger_index_q;
  logic                                                               capture_open_s3;
  logic                                                               capture_open_s4;
  logic                                                               ending_s4;
  logic                                                               start_dma_q;

  // commands
  // an arm, rearm or disarm of reference cycle W reaches the capture at the write stage of W, so
  // the entries of earlier cycles can still end the running capture, which is then drained
  assign arm_s0    = regs_capture_ctrl_s0.arm || regs_capture_ctrl_s0.rearm;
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
      arm_setup_q.depth  <= regs_capture_cfg.pretrigger_depth;
      arm_setup_q.base   <= {regs_capture_cfg.dma_base[ADDR_W-1:BURST_ALIGN_W], BURST_ALIGN_W'(0)};
    end
  end

  assign arm_s4    = arm_q[WRITE_STAGE];
  assign disarm_s4 = disarm_q[WRITE_STAGE];
  assign ended_s4  = (state_q == CAPTURE_DRAINING);
  assign switch_s4 = arm_s4 && !ended_s4;
  assign start_s4  = switch_s4 && arm_setup_q.enable;
  assign stop_s4   = disarm_s4 && (state_q == CAPTURE_RUNNING);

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
      room_q  <= '0;
      base_q  <= '0;
    end else if (start_s4) begin
      depth_q <= arm_setup_q.depth;
      room_q  <= CAPTURE_COUNT_W'(CAPTURE_ENTRIES) - CAPTURE_COUNT_W'(arm_setup_q.depth);
      base_q  <= arm_setup_q.base;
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
  always_comb begin
    capture_open_s3 = (state_next == CAPTURE_RUNNING) && !disarm_q[WRITE_STAGE-1];
    if (arm_q[WRITE_STAGE-1]) begin
      capture_open_s3 = arm_setup_q.enable && (state_next != CAPTURE_DRAINING);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_open_s4 <= 1'b0;
    end else begin
      capture_open_s4 <= capture_open_s3;
    end
  end

  assign write_s4  = entry_valid_s4 && capture_open_s4;
  assign ending_s4 = write_s4 && end_valid_q && (writes_q == last_writes_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
      full_q   <= 1'b0;
    end else if (arm_q[WRITE_STAGE-1]) begin
      writes_q <= '0;
      full_q   <= 1'b0;
    end else if (write_s4) begin
      writes_q <= writes_q + 1'b1;
      if (&writes_q[CAPTURE_IDX_W-1:0]) begin
        full_q <= 1'b1;
      end
    end
  end

  assign buffer_ram_write_s4 = write_s4;
  assign buffer_ram_index_s4 = writes_q[CAPTURE_IDX_W-1:0];
  assign buffer_ram_entry_s4 = ENTRY_W'({meta_s4, lane_valid_s4, lane_data_s4});

  // write position of each reference cycle, carried to the trigger stage
  // a trigger is accepted only after a start has passed the whole line, so no reset is needed
  always_ff @(posedge clk) begin
    mark_q[1].writes <= writes_q;
    mark_q[1].full   <= full_q;
    for (int stage = 2; stage <= TRIGGER_LAG; stage++) begin
      mark_q[stage] <= mark_q[stage-1];
    end
  end

  // first trigger of reference cycle Ta or later; a trigger of a cycle before W-15 can still
  // end the capture before a command of cycle W, so it is taken up to the command's own cycle
  assign accept_s16 = seq_capture_trigger_s16 && (waiting_q || start_q[TRIGGER_STAGE]) &&
      (state_q == CAPTURE_RUNNING);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (arm_s0 || disarm_s0 || accept_s16 || (state_q != CAPTURE_RUNNING)) begin
      waiting_q <= 1'b0;
    end else if (start_q[TRIGGER_STAGE]) begin
      waiting_q <= 1'b1;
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
      trigger_mark_s17 <= mark_q[TRIGGER_LAG];
    end
  end

  // entries kept before the trigger entry, and the last write after it; the depth and the
  // entries written are compared beside the sums, so the result is a select of the two
  assign depth_wide = CAPTURE_COUNT_W'(depth_q);
  assign before_available = trigger_mark_s17.full ? CAPTURE_COUNT_W'(CAPTURE_ENTRIES) :
      trigger_mark_s17.writes;
  assign depth_held = (depth_wide < before_available);
  assign oldest_deep = trigger_mark_s17.writes[CAPTURE_IDX_W-1:0] - depth_q;
  assign oldest_short = trigger_mark_s17.full ? trigger_mark_s17.writes[CAPTURE_IDX_W-1:0] : '0;
  assign count_short = before_available + room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q     <= 1'b0;
      last_writes_q   <= '0;
      oldest_q        <= '0;
      count_q         <= '0;
      trigger_index_q <= '0;
    end else if (arm_q[WRITE_STAGE-1]) begin
      end_valid_q <= 1'b0;
    end else if (trigger_s17) begin
      end_valid_q     <= 1'b1;
      last_writes_q   <= trigger_mark_s17.writes + room_q - 1'b1;
      oldest_q        <= depth_held ? oldest_deep : oldest_short;
      count_q         <= depth_held ? CAPTURE_COUNT_W'(CAPTURE_ENTRIES) : count_short;
      trigger_index_q <= trigger_mark_s17.writes[CAPTURE_IDX_W-1:0];
    end
  end

  // capture state
  always_comb begin
    state_next = state_q;
    if (switch_s4) begin
      state_next = arm_setup_q.enable ? CAPTURE_RUNNING : CAPTURE_IDLE;
    end else if (stop_s4) begin
      state_next = CAPTURE_IDLE;
    end else if (ending_s4) begin
      state_next = CAPTURE_DRAINING;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_dma_q <= 1'b0;
    end else begin
      start_dma_q <= ending_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_status_q <= '0;
    end else if (switch_s4) begin
      count_status_q <= '0;
    end else if (ending_s4) begin
      count_status_q <= count_q;
    end
  end

  assign buffer_dma_start         = start_dma_q;
  assign buffer_dma_oldest        = oldest_q;
  assign buffer_dma_count         = count_q;
  assign buffer_dma_trigger_index = trigger_index_q;
  assign buffer_dma_base          = base_q;
  assign buffer_regs_state        = state_q;
  assign buffer_regs_count        = count_status_q;
  assign buffer_regs_skipped      = skipped_q;

endmodule
