module pho_regs_capture
  import pho_pkg::*;
  import pho_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                              apb_bank_read_enable_p1,
    output logic            [ APB_DATA_W-1:0] capture_apb_read_word_p2,
    input  pho_regs_write_t                   apb_bank_write,

    // capture and DMA settings, read at arm
    output pho_capture_cfg_t regs_capture_cfg,

    // capture state
    /* verilator lint_off UNUSEDSIGNAL */
    // the drain and segment pulses go to the interrupt status
    input pho_capture_status_t capture_regs_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HALF_W = HOST_ADDR_W / 2;

  logic                                                          bank_write_valid;
  logic                      [  BANK_WORD_W-1:0]                 write_word;
  pho_regs_capture_status_t                                      status_word;
  pho_regs_segment_entries_t                                     entries_word;
  pho_regs_segment_trigger_t                                     trigger_word;
  logic                      [CAPTURE_WORDS-1:0][APB_DATA_W-1:0] capture_words;
  logic                      [   APB_DATA_W-1:0]                 read_word;

  assign bank_write_valid = apb_bank_write.valid && (apb_bank_write.select.bank == BANK_CAPTURE);
  assign write_word       = apb_bank_write.select.offset;

  // settings; refused depths and bases never reach here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_capture_cfg.enable <= 1'b0;
    end else if (bank_write_valid && (write_word == CAPTURE_CONFIG)) begin
      regs_capture_cfg.enable <= apb_bank_write.data[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_capture_cfg.pretrigger_depth <= '0;
    end else if (bank_write_valid && (write_word == CAPTURE_PRETRIGGER_DEPTH)) begin
      regs_capture_cfg.pretrigger_depth <= apb_bank_write.data[CAPTURE_IDX_W-1:0];
    end
  end

  // the segment count is kept as its log2, and a refused count never reaches here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_capture_cfg.segment_shift <= '0;
    end else if (bank_write_valid && (write_word == CAPTURE_SEGMENT_COUNT)) begin
      regs_capture_cfg.segment_shift <= '0;
      for (int shift = 1; shift < $clog2(MAX_SEGMENTS) + 1; shift++) begin
        if (apb_bank_write.data[shift]) begin
          regs_capture_cfg.segment_shift <= SEGMENT_SHIFT_W'(shift);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_capture_cfg.segment_index <= '0;
    end else if (bank_write_valid && (write_word == CAPTURE_SEGMENT_INDEX)) begin
      regs_capture_cfg.segment_index <= apb_bank_write.data[SEGMENT_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_capture_cfg.dma_base[HALF_W-1:0] <= '0;
    end else if (bank_write_valid && (write_word == CAPTURE_DMA_BASE_LO)) begin
      regs_capture_cfg.dma_base[HALF_W-1:0] <= apb_bank_write.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_capture_cfg.dma_base[HOST_ADDR_W-1:HALF_W] <= '0;
    end else if (bank_write_valid && (write_word == CAPTURE_DMA_BASE_HI)) begin
      regs_capture_cfg.dma_base[HOST_ADDR_W-1:HALF_W] <= apb_bank_write.data;
    end
  end

  // read words
  always_comb begin
    status_word = '0;
    status_word.state = capture_regs_status.state;
    status_word.skipped = capture_regs_status.skipped;
    status_word.count = capture_regs_status.count;

    entries_word = '0;
    entries_word.entries_held = capture_regs_status.row.entries_held;
    entries_word.oldest_entry = capture_regs_status.row.oldest_entry;

    trigger_word = '0;
    trigger_word.offset = capture_regs_status.row.offset;
    trigger_word.group = capture_regs_status.row.group;

    capture_words = '0;
    capture_words[CAPTURE_CONFIG] = APB_DATA_W'(regs_capture_cfg.enable);
    capture_words[CAPTURE_PRETRIGGER_DEPTH] = APB_DATA_W'(regs_capture_cfg.pretrigger_depth);
    capture_words[CAPTURE_DMA_BASE_LO] = regs_capture_cfg.dma_base[HALF_W-1:0];
    capture_words[CAPTURE_DMA_BASE_HI] = regs_capture_cfg.dma_base[HOST_ADDR_W-1:HALF_W];
    capture_words[CAPTURE_STATUS] = status_word;
    capture_words[CAPTURE_DMA_ERROR_COUNT] = capture_regs_status.error_count;
    capture_words[CAPTURE_SEGMENT_COUNT] = APB_DATA_W'(1) << regs_capture_cfg.segment_shift;
    capture_words[CAPTURE_SEGMENT_STATUS] = APB_DATA_W'(capture_regs_status.segments_ended);
    capture_words[CAPTURE_NOT_CAPTURED] = capture_regs_status.not_captured;
    capture_words[CAPTURE_SEGMENT_INDEX] = APB_DATA_W'(regs_capture_cfg.segment_index);
    capture_words[CAPTURE_SEGMENT_ENTRIES] = entries_word;
    capture_words[CAPTURE_SEGMENT_TRIGGER] = trigger_word;
    capture_words[CAPTURE_SEGMENT_TIMESTAMP_LO] = capture_regs_status.row.timestamp[APB_DATA_W-1:0];
    capture_words[CAPTURE_SEGMENT_TIMESTAMP_HI] =
        APB_DATA_W'(capture_regs_status.row.timestamp[TIMESTAMP_W-1:APB_DATA_W]);
  end

  // read mux
  always_comb begin
    read_word = '0;
    for (int word = 0; word < CAPTURE_WORDS; word++) begin
      if (apb_bank_read_offset_p1 == BANK_WORD_W'(word)) begin
        read_word = read_word | capture_words[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      capture_apb_read_word_p2 <= read_word;
    end
  end

endmodule
