module pho_regs_xlink
  import pho_pkg::*;
  import pho_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic            [BANK_WORD_W-1:0] apb_bank_read_offset_p1,
    input  logic                              apb_bank_read_enable_p1,
    output logic            [ APB_DATA_W-1:0] xlink_apb_read_word_p2,
    input  pho_regs_write_t                   apb_bank_write,
    output logic                              xlink_apb_rx_enabled,

    // link settings and commands
    output pho_xlink_cfg_t regs_xlink_cfg,
    output pho_xlink_cmd_t regs_xlink_cmd,

    // link status and interrupt events
    input  pho_xlink_status_t xlink_regs_status,
    output logic              xlink_global_sync_error,
    output logic              xlink_global_drop
);

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_xlink_sync_t                                        sync_write;
  pho_regs_xlink_latency_t                                     latency_write;
  pho_regs_xlink_rx_enable_t                                   rx_enable_write;
  pho_regs_xlink_command_t                                     command_write;
  pho_regs_xlink_events_t                                      events_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                        bank_write_valid;
  logic                                                        sync_write_valid;
  logic                                                        latency_write_valid;
  logic                                                        rx_enable_write_valid;
  logic                                                        events_write_valid;
  logic                                                        command_write_valid;

  pho_regs_xlink_events_t                                      events_q;
  pho_regs_xlink_events_t                                      events_set;
  pho_regs_xlink_events_t                                      events_clear;
  logic                      [  NUM_LINKS-1:0]                 drop_event;

  logic                      [XLINK_WORDS-1:0][APB_DATA_W-1:0] xlink_words;
  logic                      [ APB_DATA_W-1:0]                 read_word;

  // write decode
  assign sync_write = pho_regs_xlink_sync_t'(apb_bank_write.data);
  assign latency_write = pho_regs_xlink_latency_t'(apb_bank_write.data);
  assign rx_enable_write = pho_regs_xlink_rx_enable_t'(apb_bank_write.data);
  assign events_write = pho_regs_xlink_events_t'(apb_bank_write.data);
  assign command_write = pho_regs_xlink_command_t'(apb_bank_write.data);

  assign bank_write_valid = apb_bank_write.valid && (apb_bank_write.select.bank == BANK_XLINK);
  assign sync_write_valid = bank_write_valid && (apb_bank_write.select.offset == XLINK_SYNC);
  assign latency_write_valid = bank_write_valid && (apb_bank_write.select.offset == XLINK_LATENCY);
  assign rx_enable_write_valid = bank_write_valid
                               && (apb_bank_write.select.offset == XLINK_RX_ENABLE);
  assign events_write_valid = bank_write_valid && (apb_bank_write.select.offset == XLINK_EVENTS);
  assign command_write_valid = bank_write_valid && (apb_bank_write.select.offset == XLINK_COMMAND);

  // settings, refused latencies never reach here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_xlink_cfg.sync_enable <= 1'b0;
      regs_xlink_cfg.continuous  <= 1'b0;
      regs_xlink_cfg.sync_load   <= '0;
    end else if (sync_write_valid) begin
      regs_xlink_cfg.sync_enable <= sync_write.sync_enable;
      regs_xlink_cfg.continuous  <= sync_write.continuous;
      regs_xlink_cfg.sync_load   <= sync_write.sync_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_xlink_cfg.latency <= LINK_LATENCY_W'(LINK_LATENCY_RESET);
    end else if (latency_write_valid) begin
      regs_xlink_cfg.latency <= latency_write.latency;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_xlink_cfg.rx_enable <= '0;
    end else if (rx_enable_write_valid) begin
      regs_xlink_cfg.rx_enable <= rx_enable_write.rx_enable;
    end
  end

  assign xlink_apb_rx_enabled = (regs_xlink_cfg.rx_enable != '0);

  // command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_xlink_cmd <= '0;
    end else begin
      regs_xlink_cmd.clear_ages  <= command_write_valid ? command_write.clear_ages : '0;
      regs_xlink_cmd.clear_drops <= command_write_valid ? command_write.clear_drops : '0;
    end
  end

  // sticky events, an event in the cycle of its clear keeps the bit set
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_drop
    assign drop_event[link] = xlink_regs_status.link[link].drop_event;
  end

  always_comb begin
    events_set            = '0;
    events_set.sync_error = xlink_regs_status.sync_error_event;
    events_set.drop       = drop_event;

    events_clear          = '0;
    if (events_write_valid) begin
      events_clear.sync_error = events_write.sync_error;
      events_clear.drop       = events_write.drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= (events_q & ~events_clear) | events_set;
    end
  end

  assign xlink_global_sync_error = xlink_regs_status.sync_error_event;
  assign xlink_global_drop       = |drop_event;

  // read words
  always_comb begin
    pho_regs_xlink_sync_t      sync_word;
    pho_regs_xlink_latency_t   latency_word;
    pho_regs_xlink_rx_enable_t rx_enable_word;
    pho_regs_xlink_status_t    status_word;

    sync_word                    = '0;
    sync_word.sync_enable        = regs_xlink_cfg.sync_enable;
    sync_word.continuous         = regs_xlink_cfg.continuous;
    sync_word.sync_load          = regs_xlink_cfg.sync_load;

    latency_word                 = '0;
    latency_word.latency         = regs_xlink_cfg.latency;

    rx_enable_word               = '0;
    rx_enable_word.rx_enable     = regs_xlink_cfg.rx_enable;

    status_word                  = '0;
    status_word.synced           = xlink_regs_status.synced;
    status_word.link_time        = xlink_regs_status.link_time;
    status_word.pulse_time       = xlink_regs_status.pulse_time;

    xlink_words                  = '0;
    xlink_words[XLINK_SYNC]      = sync_word;
    xlink_words[XLINK_LATENCY]   = latency_word;
    xlink_words[XLINK_RX_ENABLE] = rx_enable_word;
    xlink_words[XLINK_STATUS]    = status_word;
    xlink_words[XLINK_EVENTS]    = events_q;

    for (int link = 0; link < NUM_LINKS; link++) begin
      pho_regs_xlink_ages_t ages_word;
      ages_word = '0;
      ages_word.age_seen = xlink_regs_status.link[link].ages.seen;
      ages_word.min_age = xlink_regs_status.link[link].ages.min_age;
      ages_word.max_age = xlink_regs_status.link[link].ages.max_age;
      xlink_words[32'(XLINK_DROP_COUNT0)+link] =
          APB_DATA_W'(xlink_regs_status.link[link].drop_count);
      xlink_words[32'(XLINK_AGES0)+link] = ages_word;
    end
  end

  // read mux
  always_comb begin
    read_word = '0;
    for (int word = 0; word < XLINK_WORDS; word++) begin
      if (apb_bank_read_offset_p1 == BANK_WORD_W'(word)) begin
        read_word = read_word | xlink_words[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_bank_read_enable_p1) begin
      xlink_apb_read_word_p2 <= read_word;
    end
  end

endmodule
