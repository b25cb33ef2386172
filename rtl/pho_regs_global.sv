module pho_regs_global
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 16,
    parameter bit          DICT_EN    = 1'b1,
    parameter bit          CAPTURE_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                              apb_bank_read_enable_p1,
    output logic            [ APB_DATA_W-1:0] global_apb_read_word_p2,
    input  pho_regs_write_t                   apb_bank_write,
    output logic                              global_apb_commit_hold,

    // sequencer setup and control
    output pho_seq_cfg_t regs_seq_shadow_cfg,
    output pho_ctrl_t    regs_all_ctrl_s0,
    output logic         regs_merge_clear_hits,
    output logic         regs_merge_clear_suppressed,

    // status and interrupt sources
    input  pho_group_status_t [  NUM_GROUPS-1:0] deskew_regs_status,
    input  logic              [ LEVEL_IDX_W-1:0] seq_regs_level,
    input  logic                                 seq_regs_stopped,
    input  logic              [NUM_TRIG_OUT-1:0] io_regs_trigger,
    input  logic                                 dict_regs_done,
    input  logic                                 capture_regs_drain_done,
    input  logic                                 capture_regs_drain_error,
    input  logic                                 prbs_global_loss_event,
    input  logic                                 xlink_global_sync_error,
    input  logic                                 xlink_global_drop,
    output logic                                 irq
);

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_control_t                         control_write;
  pho_regs_seq_config_t                      seq_config_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      control_write_valid;
  logic                                      irq_status_write_valid;
  logic                                      irq_enable_write_valid;
  logic                                      seq_config_write_valid;

  logic                                      armed_q;
  logic                 [COMMIT_COUNT_W-1:0] commit_count_q;
  logic                                      commit_busy;

  pho_regs_irq_t                             irq_built;
  pho_regs_irq_t                             irq_status_q;
  pho_regs_irq_t                             irq_enable_q;
  pho_regs_irq_t                             irq_event;
  pho_regs_irq_t                             irq_clear;
  logic                                      seq_stopped_q;

  pho_regs_build_t                           build_word;
  pho_regs_status_t                          status_word;
  pho_regs_seq_config_t                      seq_config_word;
  logic                 [    APB_DATA_W-1:0] read_word;

  // write decode
  assign control_write = pho_regs_control_t'(apb_bank_write.data);

  always_comb begin
    control_write_valid    = 1'b0;
    irq_status_write_valid = 1'b0;
    irq_enable_write_valid = 1'b0;
    seq_config_write_valid = 1'b0;
    if (apb_bank_write.valid && apb_bank_write.select.bank == BANK_GLOBAL) begin
      control_write_valid    = (apb_bank_write.select.offset == GLOBAL_CONTROL);
      irq_status_write_valid = (apb_bank_write.select.offset == GLOBAL_IRQ_STATUS);
      irq_enable_write_valid = (apb_bank_write.select.offset == GLOBAL_IRQ_ENABLE);
      seq_config_write_valid = (apb_bank_write.select.offset == GLOBAL_SEQ_CONFIG);
    end
  end

  // command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_all_ctrl_s0.arm        <= 1'b0;
      regs_all_ctrl_s0.disarm     <= 1'b0;
      regs_all_ctrl_s0.rearm      <= 1'b0;
      regs_all_ctrl_s0.commit     <= 1'b0;
      regs_merge_clear_hits       <= 1'b0;
      regs_merge_clear_suppressed <= 1'b0;
    end else begin
      regs_all_ctrl_s0.arm <= control_write_valid && control_write.arm;
      regs_all_ctrl_s0.disarm <= control_write_valid && control_write.disarm;
      regs_all_ctrl_s0.rearm <= control_write_valid && control_write.rearm && armed_q;
      regs_all_ctrl_s0.commit <= control_write_valid && control_write.commit;
      regs_merge_clear_hits <= control_write_valid && control_write.clear_hit_counters;
      regs_merge_clear_suppressed <= control_write_valid && control_write.clear_suppressed_counters;
    end
  end

  // armed level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (control_write_valid && (control_write.arm || control_write.disarm)) begin
      armed_q <= control_write.arm;
    end
  end

  assign regs_all_ctrl_s0.armed = armed_q;

  // commit token in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_count_q <= '0;
    end else if (control_write_valid && control_write.commit) begin
      commit_count_q <= COMMIT_COUNT_W'(COMMIT_FLIGHT_CYCLES);
    end else if (commit_busy) begin
      commit_count_q <= commit_count_q - 1'b1;
    end
  end

  assign commit_busy            = (commit_count_q != '0);
  assign global_apb_commit_hold = (commit_count_q > COMMIT_COUNT_W'(1));

  // sequencer setup
  assign seq_config_write       = pho_regs_seq_config_t'(apb_bank_write.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_shadow_cfg <= '0;
    end else if (seq_config_write_valid) begin
      regs_seq_shadow_cfg.continuous  <= seq_config_write.continuous;
      regs_seq_shadow_cfg.final_level <= seq_config_write.final_level;
    end
  end

  // interrupt sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_stopped_q <= 1'b0;
    end else begin
      seq_stopped_q <= seq_regs_stopped;
    end
  end

  // bits of units this build leaves out stay 0
  always_comb begin
    irq_built              = '1;
    irq_built.dict_done    = DICT_EN;
    irq_built.drain_done   = CAPTURE_EN;
    irq_built.drain_error  = CAPTURE_EN;
    irq_built.segment_done = 1'b0;
  end

  always_comb begin
    irq_event             = '0;
    irq_event.trigger     = io_regs_trigger;
    irq_event.seq_stopped = seq_regs_stopped && !seq_stopped_q;
    irq_event.dict_done   = dict_regs_done;
    irq_event.drain_done  = capture_regs_drain_done;
    irq_event.drain_error = capture_regs_drain_error;
    irq_event.prbs_loss   = prbs_global_loss_event;
    irq_event.sync_error  = xlink_global_sync_error;
    irq_event.link_drop   = xlink_global_drop;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      irq_event.group_loss[group] = deskew_regs_status[group].loss_event;
      irq_event.group_error[group] = deskew_regs_status[group].error_event
                                   || deskew_regs_status[group].period_refused
                                   || deskew_regs_status[group].overlap_refused;
    end
  end

  // an event in the cycle of its clear keeps the bit set
  assign irq_clear = irq_status_write_valid ? apb_bank_write.data[$bits(pho_regs_irq_t)-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= ((irq_status_q & ~irq_clear) | irq_event) & irq_built;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write_valid) begin
      irq_enable_q <= apb_bank_write.data[$bits(pho_regs_irq_t)-1:0] & irq_built;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // read
  always_comb begin
    build_word                  = '0;
    build_word.num_lanes        = LANE_COUNT_W'(NUM_LANES);
    build_word.dict_en          = DICT_EN;
    build_word.capture_en       = CAPTURE_EN;

    status_word                 = '0;
    status_word.armed           = armed_q;
    status_word.stopped         = seq_regs_stopped;
    status_word.commit_busy     = commit_busy;
    status_word.level           = seq_regs_level;

    seq_config_word             = '0;
    seq_config_word.continuous  = regs_seq_shadow_cfg.continuous;
    seq_config_word.final_level = regs_seq_shadow_cfg.final_level;
  end

  always_comb begin
    read_word = '0;
    unique case (apb_bank_read_offset_p1)
      GLOBAL_ID:         read_word = REGS_ID;
      GLOBAL_BUILD:      read_word = build_word;
      GLOBAL_STATUS:     read_word = status_word;
      GLOBAL_IRQ_STATUS: read_word = APB_DATA_W'(irq_status_q);
      GLOBAL_IRQ_ENABLE: read_word = APB_DATA_W'(irq_enable_q);
      GLOBAL_SEQ_CONFIG: read_word = seq_config_word;
      default:           read_word = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      global_apb_read_word_p2 <= read_word;
    end
  end

endmodule
