module pho_prbs_checker
  import pho_pkg::*;
#(
    parameter int unsigned BIT_COUNT_W   = PRBS_BIT_COUNT_W,
    parameter int unsigned ERROR_COUNT_W = PRBS_ERROR_COUNT_W,
    parameter int unsigned LOSS_COUNT_W  = PRBS_LOSS_COUNT_W,
    parameter int unsigned COUNT_LOW_W   = WORD_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  pho_prbs_cfg_t                 regs_prbs_cfg,
    input  pho_prbs_cmd_t                 regs_prbs_cmd,
    input  pho_word_t                     ingress_prbs_word_s0,
    input  logic                          ingress_prbs_down_s0,
    output logic             [WORD_W-1:0] prbs_deskew_error_s1,
    output pho_prbs_status_t              prbs_regs_status
);

  localparam int unsigned STATE_W = PRBS_STATE_MAX_W;
  localparam int unsigned NUM_SEQUENCES = 6;
  localparam int unsigned HISTORY_W = STATE_W + WORD_W;
  localparam int unsigned POPCOUNT_W = $clog2(WORD_W + 1);

  typedef logic [WORD_W-1:0][STATE_W-1:0] prediction_matrix_t;

  // sequence lengths and taps by polynomial code
  function automatic int unsigned sequence_length(int unsigned code);
    case (code)
      0:       return 7;
      1:       return 9;
      2:       return 11;
      3:       return 15;
      4:       return 23;
      default: return 31;
    endcase
  endfunction

  function automatic int unsigned sequence_tap(int unsigned code);
    case (code)
      0:       return 6;
      1:       return 5;
      2:       return 9;
      3:       return 14;
      4:       return 18;
      default: return 28;
    endcase
  endfunction

  // The state holds the last 31 bits of the previous word, bit i being the UI 31 - i before the
  // next word. Each output bit of the next word is the XOR of the state bits its row selects.
  function automatic prediction_matrix_t prediction_matrix(int unsigned code);
    logic               [HISTORY_W-1:0][STATE_W-1:0] history;
    prediction_matrix_t                              matrix;
    int unsigned                                     length;
    int unsigned                                     tap;
    length = sequence_length(code);
    tap    = sequence_tap(code);
    for (int index = 0; index < STATE_W; index++) begin
      history[index] = STATE_W'(1) << index;
    end
    for (int out_bit = 0; out_bit < WORD_W; out_bit++) begin
      history[STATE_W+out_bit] = history[STATE_W+out_bit-length] ^ history[STATE_W+out_bit-tap];
      matrix[out_bit]          = history[STATE_W+out_bit];
    end
    return matrix;
  endfunction

  // the state bits that a sequence uses, the newest n
  function automatic logic [STATE_W-1:0] state_mask(int unsigned code);
    return ~(STATE_W'({STATE_W{1'b1}}) >> sequence_length(code));
  endfunction

  // enable acts through the restart alone, so its stored copy is never read
  /* verilator lint_off UNUSEDSIGNAL */
  pho_prbs_cfg_t                                       cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pho_prbs_state_e                                     mode_q;
  pho_prbs_state_e                                     mode_word;
  pho_prbs_state_e                                     mode_next;
  pho_prbs_state_e                                     mode_report_q;
  logic                                                loaded_q;
  logic                                                loaded_word;
  logic                                                loaded_next;
  logic            [PRBS_LOCK_COUNT_W-1:0]             good_q;
  logic            [PRBS_LOCK_COUNT_W-1:0]             good_word;
  logic            [PRBS_LOCK_COUNT_W-1:0]             good_next;
  logic            [PRBS_LOCK_COUNT_W-1:0]             lock_target;
  logic            [          STATE_W-1:0]             received_tail_q;
  logic                                                predicted_q;
  logic            [          STATE_W-1:0]             generator;
  logic            [    NUM_SEQUENCES-1:0][WORD_W-1:0] prediction_all;
  logic            [    NUM_SEQUENCES-1:0]             state_live_all;
  logic            [           WORD_W-1:0]             prediction;
  logic                                                state_live;
  logic            [           WORD_W-1:0]             received;
  logic            [           WORD_W-1:0]             error_s0;
  logic                                                word_valid;
  logic                                                word_good;
  logic                                                check_s0;
  logic                                                locked_now;
  logic                                                down_q;
  logic                                                down_rise;
  logic                                                link_lost;
  logic                                                link_loss_q;
  logic            [           WORD_W-1:0]             error_s1_q;
  logic                                                check_s1_q;
  logic            [ PRBS_THRESHOLD_W-1:0]             threshold_s1_q;
  logic            [       POPCOUNT_W-1:0]             error_count_s1;
  logic                                                word_lost_s1;
  logic                                                loss_s1;
  logic                                                loss_event_q;
  logic                                                snapshot_s1_q;
  logic                                                clear_s1_q;

  // A locked generator runs on its own prediction, which is the received word corrected by its
  // error vector. The correction is applied here, after the register, so that the loss found on
  // the previous word steers one flop and not the whole state.
  assign generator = received_tail_q ^ (error_s1_q[WORD_W-1:WORD_W-STATE_W] & {STATE_W{predicted_q}});

  // prediction of every sequence from the shared state
  for (genvar code = 0; code < NUM_SEQUENCES; code++) begin : g_sequence
    localparam prediction_matrix_t MATRIX = prediction_matrix(code);
    localparam logic [STATE_W-1:0] MASK = state_mask(code);

    for (genvar out_bit = 0; out_bit < WORD_W; out_bit++) begin : g_bit
      assign prediction_all[code][out_bit] = ^(generator & MATRIX[out_bit]);
    end

    assign state_live_all[code] = |(generator & MASK);
  end

  always_comb begin
    prediction = '0;
    state_live = 1'b0;
    case (cfg_q.polynomial)
      PRBS_7: begin
        prediction = prediction_all[0];
        state_live = state_live_all[0];
      end
      PRBS_9: begin
        prediction = prediction_all[1];
        state_live = state_live_all[1];
      end
      PRBS_11: begin
        prediction = prediction_all[2];
        state_live = state_live_all[2];
      end
      PRBS_15: begin
        prediction = prediction_all[3];
        state_live = state_live_all[3];
      end
      PRBS_23: begin
        prediction = prediction_all[4];
        state_live = state_live_all[4];
      end
      PRBS_31: begin
        prediction = prediction_all[5];
        state_live = state_live_all[5];
      end
      default: ;
    endcase
  end

  // loss of the previous checked word
  always_comb begin
    error_count_s1 = '0;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      error_count_s1 = error_count_s1 + POPCOUNT_W'(error_s1_q[bit_index]);
    end
  end

  assign word_lost_s1 = check_s1_q && (error_count_s1 > POPCOUNT_W'(threshold_s1_q));
  assign loss_s1      = word_lost_s1 || link_loss_q;

  // A loss found on the previous word sends a LOCKED checker back to SYNC before the word of
  // this cycle, which then only loads. Commands of the previous cycle have already left LOCKED.
  always_comb begin
    locked_now = (mode_q == PRBS_LOCKED) && !word_lost_s1;
    if ((mode_q == PRBS_LOCKED) && word_lost_s1) begin
      mode_word   = PRBS_SYNC;
      loaded_word = 1'b0;
      good_word   = '0;
    end else begin
      mode_word   = mode_q;
      loaded_word = loaded_q;
      good_word   = good_q;
    end
  end

  // word compare
  assign word_valid  = ingress_prbs_word_s0.valid && (mode_q != PRBS_OFF);
  assign received    = ingress_prbs_word_s0.data ^ {WORD_W{cfg_q.invert}};
  assign error_s0    = received ^ prediction;
  assign check_s0    = word_valid && locked_now;
  assign word_good   = (error_s0 == '0) && state_live;
  assign lock_target = (cfg_q.lock_count == '0) ? PRBS_LOCK_COUNT_W'(1) : cfg_q.lock_count;

  assign down_rise   = ingress_prbs_down_s0 && !down_q;

  // state after the word, then lane events, then a restart
  always_comb begin
    mode_next   = mode_word;
    loaded_next = loaded_word;
    good_next   = good_word;

    if (word_valid && (mode_word == PRBS_SYNC)) begin
      loaded_next = 1'b1;
      if (!loaded_word) begin
        good_next = '0;
      end else if (!word_good) begin
        good_next = '0;
      end else if (good_word + 1'b1 >= lock_target) begin
        mode_next = PRBS_LOCKED;
        good_next = '0;
      end else begin
        good_next = good_word + 1'b1;
      end
    end

    link_lost = (mode_next == PRBS_LOCKED) && (down_rise || regs_prbs_cmd.lane_changed);
    if ((mode_next != PRBS_OFF) && (down_rise || regs_prbs_cmd.lane_changed)) begin
      mode_next   = PRBS_SYNC;
      loaded_next = 1'b0;
      good_next   = '0;
    end

    if (regs_prbs_cmd.restart) begin
      mode_next   = regs_prbs_cfg.enable ? PRBS_SYNC : PRBS_OFF;
      loaded_next = 1'b0;
      good_next   = '0;
    end
  end

  // control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q         <= '0;
      mode_q        <= PRBS_OFF;
      mode_report_q <= PRBS_OFF;
      loaded_q      <= 1'b0;
      good_q        <= '0;
      down_q        <= 1'b0;
      link_loss_q   <= 1'b0;
      loss_event_q  <= 1'b0;
    end else begin
      if (regs_prbs_cmd.restart) begin
        cfg_q <= regs_prbs_cfg;
      end
      mode_q        <= mode_next;
      mode_report_q <= mode_word;
      loaded_q      <= loaded_next;
      good_q        <= good_next;
      down_q        <= ingress_prbs_down_s0;
      link_loss_q   <= link_lost;
      loss_event_q  <= loss_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      received_tail_q <= received[WORD_W-1:WORD_W-STATE_W];
      predicted_q     <= locked_now;
      error_s1_q      <= error_s0;
      threshold_s1_q  <= cfg_q.loss_threshold;
    end
  end

  // stage 1 marks a word checked in LOCKED
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s1_q    <= 1'b0;
      snapshot_s1_q <= 1'b0;
      clear_s1_q    <= 1'b0;
    end else begin
      check_s1_q    <= check_s0;
      snapshot_s1_q <= regs_prbs_cmd.snapshot;
      clear_s1_q    <= regs_prbs_cmd.clear;
    end
  end

  assign prbs_deskew_error_s1 = check_s1_q ? error_s1_q : '0;

  // counters
  logic [  BIT_COUNT_W-1:0] bit_snapshot;
  logic [ERROR_COUNT_W-1:0] error_snapshot;
  logic [ LOSS_COUNT_W-1:0] loss_count;

  pho_prbs_counters #(
      .BIT_COUNT_W  (BIT_COUNT_W),
      .ERROR_COUNT_W(ERROR_COUNT_W),
      .LOSS_COUNT_W (LOSS_COUNT_W),
      .COUNT_LOW_W  (COUNT_LOW_W),
      .ADDEND_W     (POPCOUNT_W)
  ) u_counters (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .checker_counters_valid_s1   (check_s1_q),
      .checker_counters_errors_s1  (error_count_s1),
      .checker_counters_loss_s1    (loss_s1),
      .checker_counters_snapshot_s1(snapshot_s1_q),
      .checker_counters_clear_s1   (clear_s1_q),
      .counters_regs_bit_snapshot  (bit_snapshot),
      .counters_regs_error_snapshot(error_snapshot),
      .counters_regs_loss_count    (loss_count)
  );

  // status
  assign prbs_regs_status.state          = mode_report_q;
  assign prbs_regs_status.loss_event     = loss_event_q;
  assign prbs_regs_status.bit_snapshot   = PRBS_BIT_COUNT_W'(bit_snapshot);
  assign prbs_regs_status.error_snapshot = PRBS_ERROR_COUNT_W'(error_snapshot);
  assign prbs_regs_status.loss_count     = PRBS_LOSS_COUNT_W'(loss_count);

endmodule
