module pho_regs_level
  import pho_pkg::*;
  import pho_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_INDEX_W-1:0] apb_bank_read_index_p1,
    input  logic            [ BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                               apb_bank_read_enable_p1,
    output logic            [  APB_DATA_W-1:0] level_apb_read_word_p2,
    input  pho_regs_write_t                    apb_bank_write,

    // sequencer level setup
    output pho_level_cfg_t [NUM_LEVELS-1:0] regs_seq_shadow_level_cfg
);

  localparam int unsigned TRUTH_TABLE_W = 1 << NUM_SELECTORS;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_select_word_t                                                    selector_write;
  pho_regs_level_config_t                                                   level_config_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [NUM_LEVELS-1:0][LEVEL_WORDS-1:0][APB_DATA_W-1:0] level_words;
  logic                   [APB_DATA_W-1:0]                                  read_word;

  assign selector_write     = pho_regs_select_word_t'(apb_bank_write.data);
  assign level_config_write = pho_regs_level_config_t'(apb_bank_write.data);

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    logic                                     write_valid;
    logic                   [BANK_WORD_W-1:0] write_word;
    pho_level_cfg_t                           cfg;
    pho_regs_level_config_t                   config_word;

    assign write_valid = apb_bank_write.valid
                       && (apb_bank_write.select.bank == BANK_LEVEL)
                       && (apb_bank_write.select.index == BANK_INDEX_W'(level));
    assign write_word = apb_bank_write.select.offset;
    assign cfg = regs_seq_shadow_level_cfg[level];

    // selectors
    for (genvar selector = 0; selector < NUM_SELECTORS; selector++) begin : g_selector
      pho_regs_select_word_t selector_word;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_seq_shadow_level_cfg[level].selector[selector] <= '0;
        end else if (write_valid && (write_word == LEVEL_SELECT0 + BANK_WORD_W'(selector))) begin
          regs_seq_shadow_level_cfg[level].selector[selector].kind <= pho_sel_kind_e'({
            selector_write.kind_high, selector_write.kind_low
          });
          regs_seq_shadow_level_cfg[level].selector[selector].index <= selector_write.index;
          regs_seq_shadow_level_cfg[level].selector[selector].dict_id <= selector_write.dict_id;
          regs_seq_shadow_level_cfg[level].selector[selector].dict_id_mask <=
              selector_write.dict_id_mask;
        end
      end

      always_comb begin
        selector_word                                     = '0;
        {selector_word.kind_high, selector_word.kind_low} = cfg.selector[selector].kind;
        selector_word.index                               = cfg.selector[selector].index;
        selector_word.dict_id                             = cfg.selector[selector].dict_id;
        selector_word.dict_id_mask                        = cfg.selector[selector].dict_id_mask;
      end

      assign level_words[level][LEVEL_SELECT0+selector] = selector_word;
    end

    // condition and limits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_shadow_level_cfg[level].truth_table <= '0;
      end else if (write_valid && (write_word == LEVEL_TRUTH_TABLE)) begin
        regs_seq_shadow_level_cfg[level].truth_table <= apb_bank_write.data[TRUTH_TABLE_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_shadow_level_cfg[level].count <= '0;
      end else if (write_valid && (write_word == LEVEL_COUNT)) begin
        regs_seq_shadow_level_cfg[level].count <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_shadow_level_cfg[level].min_distance <= '0;
      end else if (write_valid && (write_word == LEVEL_MIN_DISTANCE)) begin
        regs_seq_shadow_level_cfg[level].min_distance <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_shadow_level_cfg[level].max_distance <= '0;
      end else if (write_valid && (write_word == LEVEL_MAX_DISTANCE)) begin
        regs_seq_shadow_level_cfg[level].max_distance <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_shadow_level_cfg[level].timeout <= '0;
      end else if (write_valid && (write_word == LEVEL_TIMEOUT)) begin
        regs_seq_shadow_level_cfg[level].timeout <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_shadow_level_cfg[level].restart_level  <= '0;
        regs_seq_shadow_level_cfg[level].distance_group <= '0;
      end else if (write_valid && (write_word == LEVEL_CONFIG)) begin
        regs_seq_shadow_level_cfg[level].restart_level  <= level_config_write.restart_level;
        regs_seq_shadow_level_cfg[level].distance_group <= level_config_write.distance_group;
      end
    end

    always_comb begin
      config_word                = '0;
      config_word.restart_level  = cfg.restart_level;
      config_word.distance_group = cfg.distance_group;
    end

    assign level_words[level][LEVEL_TRUTH_TABLE]  = APB_DATA_W'(cfg.truth_table);
    assign level_words[level][LEVEL_COUNT]        = cfg.count;
    assign level_words[level][LEVEL_MIN_DISTANCE] = cfg.min_distance;
    assign level_words[level][LEVEL_MAX_DISTANCE] = cfg.max_distance;
    assign level_words[level][LEVEL_TIMEOUT]      = cfg.timeout;
    assign level_words[level][LEVEL_CONFIG]       = config_word;
  end

  // read mux
  always_comb begin
    read_word = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int word = 0; word < LEVEL_WORDS; word++) begin
        if ((apb_bank_read_index_p1 == BANK_INDEX_W'(level))
            && (apb_bank_read_offset_p1 == BANK_WORD_W'(word))) begin
          read_word = read_word | level_words[level][word];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      level_apb_read_word_p2 <= read_word;
    end
  end

endmodule
