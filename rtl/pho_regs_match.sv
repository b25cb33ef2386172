module pho_regs_match
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned    NUM_MATCHERS = NUM_LANE_MATCHERS,
    parameter int unsigned    NUM_MAPPED   = NUM_MATCHERS,
    parameter pho_regs_bank_e BANK         = BANK_MATCH,
    parameter bit             GROUP_FIELD  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_INDEX_W-1:0] apb_bank_read_index_p1,
    input  logic            [ BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                               apb_bank_read_enable_p1,
    output logic            [  APB_DATA_W-1:0] match_apb_read_word_p2,
    input  pho_regs_write_t                    apb_bank_write,

    // matcher setup and counters
    output pho_match_cfg_t [NUM_MATCHERS-1:0]                  regs_match_shadow_cfg,
    output logic           [NUM_MATCHERS-1:0][GROUP_IDX_W-1:0] regs_match_shadow_group,
    /* verilator lint_off UNUSEDSIGNAL */
    // counters of matchers that a smaller build leaves out are never read
    input  logic           [NUM_MATCHERS-1:0][  COUNTER_W-1:0] merge_regs_hit_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HALF_W = PATTERN_W / 2;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_match_config_t                                                   config_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [NUM_MAPPED-1:0][MATCH_WORDS-1:0][APB_DATA_W-1:0] match_words;
  logic                   [APB_DATA_W-1:0]                                  read_word;

  assign config_write = pho_regs_match_config_t'(apb_bank_write.data);

  // mapped matchers
  for (genvar matcher = 0; matcher < NUM_MAPPED; matcher++) begin : g_matcher
    logic                                     write_valid;
    logic                   [BANK_WORD_W-1:0] write_word;
    pho_match_cfg_t                           cfg;
    pho_regs_match_config_t                   config_word;

    assign write_valid = apb_bank_write.valid
                       && (apb_bank_write.select.bank == BANK)
                       && (apb_bank_write.select.index == BANK_INDEX_W'(matcher));
    assign write_word = apb_bank_write.select.offset;
    assign cfg = regs_match_shadow_cfg[matcher];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_match_shadow_cfg[matcher].pattern[HALF_W-1:0] <= '0;
      end else if (write_valid && (write_word == MATCH_PATTERN_LO)) begin
        regs_match_shadow_cfg[matcher].pattern[HALF_W-1:0] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_match_shadow_cfg[matcher].pattern[PATTERN_W-1:HALF_W] <= '0;
      end else if (write_valid && (write_word == MATCH_PATTERN_HI)) begin
        regs_match_shadow_cfg[matcher].pattern[PATTERN_W-1:HALF_W] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_match_shadow_cfg[matcher].mask[HALF_W-1:0] <= '0;
      end else if (write_valid && (write_word == MATCH_MASK_LO)) begin
        regs_match_shadow_cfg[matcher].mask[HALF_W-1:0] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_match_shadow_cfg[matcher].mask[PATTERN_W-1:HALF_W] <= '0;
      end else if (write_valid && (write_word == MATCH_MASK_HI)) begin
        regs_match_shadow_cfg[matcher].mask[PATTERN_W-1:HALF_W] <= apb_bank_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_match_shadow_cfg[matcher].length    <= '0;
        regs_match_shadow_cfg[matcher].not_equal <= 1'b0;
      end else if (write_valid && (write_word == MATCH_CONFIG)) begin
        regs_match_shadow_cfg[matcher].length    <= config_write.length;
        regs_match_shadow_cfg[matcher].not_equal <= config_write.not_equal;
      end
    end

    // chain joins an odd tail with the head below it, and is reserved on even matchers
    if (matcher % 2 == 1) begin : g_tail
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_match_shadow_cfg[matcher].chain <= 1'b0;
        end else if (write_valid && (write_word == MATCH_CONFIG)) begin
          regs_match_shadow_cfg[matcher].chain <= config_write.chain;
        end
      end
    end else begin : g_head
      assign regs_match_shadow_cfg[matcher].chain = 1'b0;
    end

    // the group field exists in the group matcher bank only
    if (GROUP_FIELD) begin : g_group
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_match_shadow_group[matcher] <= '0;
        end else if (write_valid && (write_word == MATCH_CONFIG)) begin
          regs_match_shadow_group[matcher] <= config_write.group;
        end
      end
    end else begin : g_no_group
      assign regs_match_shadow_group[matcher] = '0;
    end

    always_comb begin
      config_word           = '0;
      config_word.length    = cfg.length;
      config_word.not_equal = cfg.not_equal;
      config_word.chain     = cfg.chain;
      config_word.group     = regs_match_shadow_group[matcher];
    end

    assign match_words[matcher][MATCH_PATTERN_LO] = cfg.pattern[HALF_W-1:0];
    assign match_words[matcher][MATCH_PATTERN_HI] = cfg.pattern[PATTERN_W-1:HALF_W];
    assign match_words[matcher][MATCH_MASK_LO]    = cfg.mask[HALF_W-1:0];
    assign match_words[matcher][MATCH_MASK_HI]    = cfg.mask[PATTERN_W-1:HALF_W];
    assign match_words[matcher][MATCH_CONFIG]     = config_word;
    assign match_words[matcher][MATCH_HIT_COUNT]  = merge_regs_hit_count[matcher];
  end

  // matchers this build leaves out
  for (genvar matcher = NUM_MAPPED; matcher < NUM_MATCHERS; matcher++) begin : g_absent
    assign regs_match_shadow_cfg[matcher]   = '0;
    assign regs_match_shadow_group[matcher] = '0;
  end

  // read mux
  always_comb begin
    read_word = '0;
    for (int matcher = 0; matcher < NUM_MAPPED; matcher++) begin
      for (int word = 0; word < MATCH_WORDS; word++) begin
        if ((apb_bank_read_index_p1 == BANK_INDEX_W'(matcher))
            && (apb_bank_read_offset_p1 == BANK_WORD_W'(word))) begin
          read_word = read_word | match_words[matcher][word];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      match_apb_read_word_p2 <= read_word;
    end
  end

endmodule
