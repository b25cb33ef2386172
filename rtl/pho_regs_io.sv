module pho_regs_io
  import pho_pkg::*;
  import pho_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                              apb_bank_read_enable_p1,
    output logic            [ APB_DATA_W-1:0] io_apb_read_word_p2,
    input  pho_regs_write_t                   apb_bank_write,

    // trigger output and cross-trigger setup
    output pho_trig_out_cfg_t   [NUM_TRIG_OUT-1:0] regs_io_shadow_trig_cfg,
    output pho_xtrig_cfg_t      [   NUM_XTRIG-1:0] regs_io_shadow_xtrig_cfg,
    output pho_xtrig_link_cfg_t [   NUM_XTRIG-1:0] regs_io_shadow_xtrig_link_cfg
);

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_trig_out_config_t                                  trig_write;
  pho_regs_xtrig_config_t                                     xtrig_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      [  IO_WORDS-1:0][APB_DATA_W-1:0] io_words;
  logic                      [APB_DATA_W-1:0]                 read_word;
  logic                                                       bank_write_valid;

  assign trig_write       = pho_regs_trig_out_config_t'(apb_bank_write.data);
  assign xtrig_write      = pho_regs_xtrig_config_t'(apb_bank_write.data);
  assign bank_write_valid = apb_bank_write.valid && (apb_bank_write.select.bank == BANK_IO);

  // trigger outputs
  for (genvar output_index = 0; output_index < NUM_TRIG_OUT; output_index++) begin : g_trig
    logic                      write_valid;
    pho_regs_trig_out_config_t config_word;

    assign write_valid = bank_write_valid
                       && (apb_bank_write.select.offset
                       == IO_TRIG_OUT_CONFIG0 + BANK_WORD_W'(output_index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_io_shadow_trig_cfg[output_index] <= '0;
      end else if (write_valid) begin
        regs_io_shadow_trig_cfg[output_index].enable <= trig_write.enable;
        regs_io_shadow_trig_cfg[output_index].level  <= trig_write.level;
      end
    end

    always_comb begin
      config_word        = '0;
      config_word.enable = regs_io_shadow_trig_cfg[output_index].enable;
      config_word.level  = regs_io_shadow_trig_cfg[output_index].level;
    end

    assign io_words[IO_TRIG_OUT_CONFIG0+output_index] = config_word;
  end

  // cross-trigger inputs
  for (genvar input_index = 0; input_index < NUM_XTRIG; input_index++) begin : g_xtrig
    logic                   write_valid;
    pho_regs_xtrig_config_t config_word;

    assign write_valid = bank_write_valid
                       && (apb_bank_write.select.offset
                       == IO_XTRIG_CONFIG0 + BANK_WORD_W'(input_index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_io_shadow_xtrig_cfg[input_index] <= '0;
      end else if (write_valid) begin
        regs_io_shadow_xtrig_cfg[input_index].enable      <= xtrig_write.enable;
        regs_io_shadow_xtrig_cfg[input_index].invert      <= xtrig_write.invert;
        regs_io_shadow_xtrig_cfg[input_index].edge_detect <= xtrig_write.edge_detect;
      end
    end

    always_comb begin
      config_word             = '0;
      config_word.enable      = regs_io_shadow_xtrig_cfg[input_index].enable;
      config_word.invert      = regs_io_shadow_xtrig_cfg[input_index].invert;
      config_word.edge_detect = regs_io_shadow_xtrig_cfg[input_index].edge_detect;
      config_word.source      = regs_io_shadow_xtrig_link_cfg[input_index].source;
      config_word.link_mask   = regs_io_shadow_xtrig_link_cfg[input_index].link_mask;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_io_shadow_xtrig_link_cfg[input_index] <= '0;
      end else if (write_valid) begin
        regs_io_shadow_xtrig_link_cfg[input_index].source    <= xtrig_write.source;
        regs_io_shadow_xtrig_link_cfg[input_index].link_mask <= xtrig_write.link_mask;
      end
    end

    assign io_words[IO_XTRIG_CONFIG0+input_index] = config_word;
  end

  // read mux
  always_comb begin
    read_word = '0;
    for (int word = 0; word < IO_WORDS; word++) begin
      if (apb_bank_read_offset_p1 == BANK_WORD_W'(word)) begin
        read_word = read_word | io_words[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      io_apb_read_word_p2 <= read_word;
    end
  end

endmodule
