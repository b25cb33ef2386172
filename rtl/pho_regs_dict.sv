module pho_regs_dict
  import pho_pkg::*;
  import pho_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                              apb_bank_read_enable_p1,
    output logic            [ APB_DATA_W-1:0] dict_apb_read_word_p2,
    input  pho_regs_write_t                   apb_bank_write,
    output logic                              dict_apb_busy,

    // search setup and commands
    output pho_dict_cfg_t regs_dict_shadow_cfg,
    output pho_dict_cmd_t regs_dict_cmd,

    // engine state and port counters
    /* verilator lint_off UNUSEDSIGNAL */
    // the done pulse goes to the interrupt status
    input pho_dict_status_t                                     dict_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [NUM_DICT_PORTS-1:0][COUNTER_W-1:0] merge_regs_dict_hit_count
);

  localparam int unsigned HALF_W = PATTERN_W / 2;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_dict_command_t                                          command_write;
  pho_regs_dict_positions_t                                        position_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                            bank_write_valid;
  logic                     [     BANK_WORD_W-1:0]                 write_word;
  logic                                                            command_issue;

  logic                                                            command_pending_q;
  logic                     [DICT_TABLE_IDX_W-1:0]                 table_q;
  logic                     [       PATTERN_W-1:0]                 pattern_q;
  logic                     [       DICT_ID_W-1:0]                 id_q;

  pho_regs_dict_status_t                                           status_word;
  pho_regs_dict_positions_t                                        position_word;
  logic                     [      DICT_WORDS-1:0][APB_DATA_W-1:0] dict_words;
  logic                     [      APB_DATA_W-1:0]                 read_word;

  assign command_write    = pho_regs_dict_command_t'(apb_bank_write.data);
  assign position_write   = pho_regs_dict_positions_t'(apb_bank_write.data);
  assign bank_write_valid = apb_bank_write.valid && (apb_bank_write.select.bank == BANK_DICT);
  assign write_word       = apb_bank_write.select.offset;

  // command operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (bank_write_valid && (write_word == DICT_TABLE)) begin
      table_q <= apb_bank_write.data[DICT_TABLE_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q[HALF_W-1:0] <= '0;
    end else if (bank_write_valid && (write_word == DICT_PATTERN_LO)) begin
      pattern_q[HALF_W-1:0] <= apb_bank_write.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q[PATTERN_W-1:HALF_W] <= '0;
    end else if (bank_write_valid && (write_word == DICT_PATTERN_HI)) begin
      pattern_q[PATTERN_W-1:HALF_W] <= apb_bank_write.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q <= '0;
    end else if (bank_write_valid && (write_word == DICT_ID)) begin
      id_q <= apb_bank_write.data[DICT_ID_W-1:0];
    end
  end

  // command pulse; the operands cannot change before the next transfer completes
  assign command_issue = bank_write_valid
                       && (write_word == DICT_COMMAND)
                       && (command_write.op != DICT_OP_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_dict_cmd.valid <= 1'b0;
      command_pending_q   <= 1'b0;
    end else begin
      regs_dict_cmd.valid <= command_issue;
      command_pending_q   <= regs_dict_cmd.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_dict_cmd.op <= DICT_OP_NONE;
    end else if (command_issue) begin
      regs_dict_cmd.op <= command_write.op;
    end
  end

  assign regs_dict_cmd.table_index = table_q;
  assign regs_dict_cmd.pattern = pattern_q;
  assign regs_dict_cmd.id = id_q;

  // busy covers the two cycles in which the engine takes the command up; the engine loads the
  // result and moves at the edge at which its own busy falls
  assign dict_apb_busy = dict_regs_status.busy || regs_dict_cmd.valid || command_pending_q;

  // search setup, shadowed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_dict_shadow_cfg.group <= '0;
    end else if (bank_write_valid && (write_word == DICT_SEARCH)) begin
      regs_dict_shadow_cfg.group <= apb_bank_write.data[GROUP_IDX_W-1:0];
    end
  end

  for (genvar port = 0; port < NUM_DICT_PORTS; port++) begin : g_position
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_dict_shadow_cfg.position[port] <= DICT_POSITION_W'(port);
      end else if (bank_write_valid && (write_word == DICT_POSITION)) begin
        regs_dict_shadow_cfg.position[port] <= position_write[port].position;
      end
    end

    always_comb begin
      position_word[port]          = '0;
      position_word[port].position = regs_dict_shadow_cfg.position[port];
    end
  end

  // read words
  always_comb begin
    status_word                 = '0;
    status_word.busy            = dict_apb_busy;
    status_word.result          = dict_regs_status.result;
    status_word.moves           = dict_regs_status.moves;

    dict_words                  = '0;
    dict_words[DICT_TABLE]      = APB_DATA_W'(table_q);
    dict_words[DICT_PATTERN_LO] = pattern_q[HALF_W-1:0];
    dict_words[DICT_PATTERN_HI] = pattern_q[PATTERN_W-1:HALF_W];
    dict_words[DICT_ID]         = APB_DATA_W'(id_q);
    dict_words[DICT_STATUS]     = status_word;
    dict_words[DICT_SEARCH]     = APB_DATA_W'(regs_dict_shadow_cfg.group);
    dict_words[DICT_POSITION]   = position_word;
    for (int port = 0; port < NUM_DICT_PORTS; port++) begin
      dict_words[32'(DICT_HIT_COUNT0)+port] = merge_regs_dict_hit_count[port];
    end
  end

  // read mux
  always_comb begin
    read_word = '0;
    for (int word = 0; word < DICT_WORDS; word++) begin
      if (apb_bank_read_offset_p1 == BANK_WORD_W'(word)) begin
        read_word = read_word | dict_words[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      dict_apb_read_word_p2 <= read_word;
    end
  end

endmodule
