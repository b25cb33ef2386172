module pho_regs_prbs
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
) (
    input logic clk,
    input logic rst_n,

    // register access, read in the second cycle of the access phase
    input  logic            [BANK_INDEX_W-1:0] apb_bank_read_index_p2,
    input  logic            [ BANK_WORD_W-1:0] apb_bank_read_offset_p2,
    output logic            [  APB_DATA_W-1:0] prbs_apb_read_word_p2,
    input  pho_regs_write_t                    apb_bank_write,

    // lane setup as the lane bank holds it
    input pho_lane_cfg_t [NUM_LANES-1:0] config_prbs_lane_cfg,

    // checker settings and commands
    output pho_prbs_cfg_t [MAX_LANES-1:0] regs_prbs_cfg,
    output pho_prbs_cmd_t [MAX_LANES-1:0] regs_prbs_cmd,

    // checker status and the loss interrupt
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes that a smaller build leaves out are never read
    input  pho_prbs_status_t [MAX_LANES-1:0] prbs_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             prbs_global_loss_event
);

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_prbs_config_t                                                   config_write;
  pho_regs_prbs_command_t                                                  command_write;
  pho_regs_prbs_events_t                                                   events_write;
  pho_regs_lane_config_t                                                   lane_config_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [ NUM_LANES-1:0]                                 loss_event;
  logic                   [ NUM_LANES-1:0][PRBS_WORDS-1:0][APB_DATA_W-1:0] prbs_words;
  logic                   [APB_DATA_W-1:0]                                 read_word;

  assign config_write      = pho_regs_prbs_config_t'(apb_bank_write.data);
  assign command_write     = pho_regs_prbs_command_t'(apb_bank_write.data);
  assign events_write      = pho_regs_prbs_events_t'(apb_bank_write.data);
  assign lane_config_write = pho_regs_lane_config_t'(apb_bank_write.data);

  // lanes of this build
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic                                    write_valid;
    logic                                    config_write_valid;
    logic                                    command_write_valid;
    logic                                    lane_write_valid;
    logic                                    lane_changes;
    logic                  [BANK_WORD_W-1:0] write_word;
    pho_regs_prbs_events_t                   events_q;
    pho_regs_prbs_events_t                   events_set;
    pho_regs_prbs_events_t                   events_clear;

    assign write_valid = apb_bank_write.valid
                       && (apb_bank_write.select.bank == BANK_PRBS)
                       && (apb_bank_write.select.index == BANK_INDEX_W'(lane));
    assign write_word = apb_bank_write.select.offset;
    assign config_write_valid = write_valid && (write_word == PRBS_CONFIG);
    assign command_write_valid = write_valid && (write_word == PRBS_COMMAND);

    // settings; refused polynomials never reach here
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_prbs_cfg[lane] <= '0;
      end else if (config_write_valid) begin
        regs_prbs_cfg[lane].enable         <= config_write.enable;
        regs_prbs_cfg[lane].invert         <= config_write.invert;
        regs_prbs_cfg[lane].polynomial     <= pho_prbs_sequence_e'(config_write.polynomial);
        regs_prbs_cfg[lane].lock_count     <= config_write.lock_count;
        regs_prbs_cfg[lane].loss_threshold <= config_write.loss_threshold;
      end
    end

    // a lane setup write resynchronizes the checker only when it changes the bit stream
    assign lane_write_valid = apb_bank_write.valid
                            && (apb_bank_write.select.bank == BANK_LANE)
                            && (apb_bank_write.select.index == BANK_INDEX_W'(lane))
                            && (apb_bank_write.select.offset == LANE_CONFIG);
    assign lane_changes = (lane_config_write.invert != config_prbs_lane_cfg[lane].invert)
                        || (lane_config_write.msb_first != config_prbs_lane_cfg[lane].msb_first);

    // command pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_prbs_cmd[lane] <= '0;
      end else begin
        regs_prbs_cmd[lane].restart      <= config_write_valid;
        regs_prbs_cmd[lane].snapshot     <= command_write_valid && command_write.snapshot;
        regs_prbs_cmd[lane].clear        <= command_write_valid && command_write.clear;
        regs_prbs_cmd[lane].lane_changed <= lane_write_valid && lane_changes;
      end
    end

    // sticky loss, an event in the cycle of its clear keeps the bit set
    always_comb begin
      events_set      = '0;
      events_set.loss = prbs_regs_status[lane].loss_event;

      events_clear    = '0;
      if (write_valid && (write_word == PRBS_EVENTS)) begin
        events_clear = events_write;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        events_q <= '0;
      end else begin
        events_q <= (events_q & ~events_clear) | events_set;
      end
    end

    assign loss_event[lane] = prbs_regs_status[lane].loss_event;

    // read words
    always_comb begin
      pho_regs_prbs_config_t config_word;
      pho_regs_prbs_status_t status_word;

      config_word = '0;
      config_word.enable = regs_prbs_cfg[lane].enable;
      config_word.invert = regs_prbs_cfg[lane].invert;
      config_word.polynomial = regs_prbs_cfg[lane].polynomial;
      config_word.lock_count = regs_prbs_cfg[lane].lock_count;
      config_word.loss_threshold = regs_prbs_cfg[lane].loss_threshold;

      status_word = '0;
      status_word.state = prbs_regs_status[lane].state;

      prbs_words[lane] = '0;
      prbs_words[lane][PRBS_CONFIG] = config_word;
      prbs_words[lane][PRBS_STATUS] = status_word;
      prbs_words[lane][PRBS_EVENTS] = events_q;
      prbs_words[lane][PRBS_BITS_LO] = prbs_regs_status[lane].bit_snapshot[APB_DATA_W-1:0];
      prbs_words[lane][PRBS_BITS_HI]    =
          prbs_regs_status[lane].bit_snapshot[PRBS_BIT_COUNT_W-1:APB_DATA_W];
      prbs_words[lane][PRBS_ERRORS_LO] = prbs_regs_status[lane].error_snapshot[APB_DATA_W-1:0];
      prbs_words[lane][PRBS_ERRORS_HI]  =
          APB_DATA_W'(prbs_regs_status[lane].error_snapshot[PRBS_ERROR_COUNT_W-1:APB_DATA_W]);
      prbs_words[lane][PRBS_LOSS_COUNT] = APB_DATA_W'(prbs_regs_status[lane].loss_count);
    end
  end

  // lanes this build leaves out
  for (genvar lane = NUM_LANES; lane < MAX_LANES; lane++) begin : g_absent
    assign regs_prbs_cfg[lane] = '0;
    assign regs_prbs_cmd[lane] = '0;
  end

  assign prbs_global_loss_event = |loss_event;

  // The read mux works on the address held for the second cycle of the access phase, and prdata
  // takes its word at the end of that cycle. A snapshot written at edge W loads at edge W+2, so a
  // read set up in cycle W, whose second access cycle is W+2, already returns it.
  always_comb begin
    read_word = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int word = 0; word < PRBS_WORDS; word++) begin
        if ((apb_bank_read_index_p2 == BANK_INDEX_W'(lane))
            && (apb_bank_read_offset_p2 == BANK_WORD_W'(word))) begin
          read_word = read_word | prbs_words[lane][word];
        end
      end
    end
  end

  assign prbs_apb_read_word_p2 = read_word;

endmodule
