module pho_regs_apb
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 16,
    parameter bit          DICT_EN    = 1'b1,
    parameter bit          CAPTURE_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // register banks
    output logic            [  BANK_INDEX_W-1:0]                 apb_bank_read_index_p1,
    output logic            [   BANK_WORD_W-1:0]                 apb_bank_read_offset_p1,
    output logic                                                 apb_bank_read_enable_p1,
    output logic            [  BANK_INDEX_W-1:0]                 apb_bank_read_index_p2,
    output logic            [   BANK_WORD_W-1:0]                 apb_bank_read_offset_p2,
    input  logic            [NUM_READ_BANKS-1:0][APB_DATA_W-1:0] bank_apb_read_word_p2,
    output pho_regs_write_t                                      apb_bank_write,

    // commit token, and unit states that refuse a command
    input logic global_apb_commit_hold,
    input logic dict_apb_busy,
    input logic capture_apb_draining,
    input logic xlink_apb_rx_enabled,

    // capture settings that bound each other
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_capture_cfg_t capture_apb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    APB_IDLE    = 2'd0,
    APB_DECODE  = 2'd1,
    APB_SELECT  = 2'd2,
    APB_RESPOND = 2'd3
  } pho_regs_apb_state_e;

  localparam int unsigned NUM_MAPPED_MATCHERS = NUM_LANES * MATCHERS_PER_LANE;

  pho_regs_apb_state_e                     apb_state_q;
  pho_regs_apb_state_e                     apb_state_next;

  logic                                    request_write_p1;
  logic                   [APB_ADDR_W-1:0] request_addr_p1;
  logic                   [APB_DATA_W-1:0] request_data_p1;
  logic                   [APB_STRB_W-1:0] request_strb_p1;

  pho_regs_select_t                        decode_select_p1;
  logic                                    decode_mapped_p1;
  logic                                    decode_writable_p1;
  logic                                    decode_shadowed_p1;
  logic                                    decode_refused_p1;
  logic                                    decode_error_p1;
  logic                                    decode_holds_p1;

  pho_regs_select_t                        decode_select_p2;
  logic                                    decode_write_p2;
  logic                                    decode_error_p2;
  logic                                    decode_holds_p2;
  logic                                    command_refused_p2;

  logic                                    segment_count_legal_p1;
  logic                   [APB_DATA_W-1:0] segment_depth_limit_p1;
  logic                   [APB_DATA_W-1:0] depth_limit_p1;

  logic                                    request_start;
  logic                                    decode_done;
  logic                                    select_done;
  logic                                    respond_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits of a written layout are dropped
  pho_regs_control_t                       request_control_p1;
  pho_regs_select_word_t                   request_selector_p1;
  pho_regs_dict_command_t                  request_dict_command_p1;
  pho_regs_prbs_config_t                   request_prbs_config_p1;
  /* verilator lint_on UNUSEDSIGNAL */

  // state
  assign request_start = (apb_state_q == APB_IDLE) && psel;
  assign decode_done = (apb_state_q == APB_DECODE);
  assign select_done = (apb_state_q == APB_SELECT) && !(decode_holds_p2 && global_apb_commit_hold);
  assign respond_done = (apb_state_q == APB_RESPOND);

  always_comb begin
    apb_state_next = apb_state_q;
    unique case (apb_state_q)
      APB_IDLE: begin
        if (request_start) apb_state_next = APB_DECODE;
      end
      APB_DECODE: begin
        apb_state_next = APB_SELECT;
      end
      APB_SELECT: begin
        if (select_done) apb_state_next = APB_RESPOND;
      end
      APB_RESPOND: begin
        apb_state_next = APB_IDLE;
      end
      default: begin
        apb_state_next = APB_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
    end else begin
      apb_state_q <= apb_state_next;
    end
  end

  // request capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_write_p1 <= 1'b0;
    end else if (request_start) begin
      request_write_p1 <= pwrite;
    end
  end

  always_ff @(posedge clk) begin
    if (request_start) begin
      request_addr_p1 <= paddr;
      request_data_p1 <= pwdata;
      request_strb_p1 <= pstrb;
    end
  end

  // address decode
  always_comb begin
    decode_select_p1   = '{bank: BANK_NONE, index: '0, offset: '0};
    decode_mapped_p1   = 1'b0;
    decode_writable_p1 = 1'b0;
    decode_shadowed_p1 = 1'b0;

    unique case (request_addr_p1[WINDOW_LSB+:WINDOW_W])
      WINDOW_BASE: begin
        unique case (request_addr_p1[BLOCK_LSB+:WINDOW_W])
          BLOCK_GLOBAL: begin
            decode_select_p1.bank = BANK_GLOBAL;
            decode_select_p1.offset = request_addr_p1[5:2];
            decode_mapped_p1      = (request_addr_p1[7:6] == '0)
                                  && (32'(request_addr_p1[5:2]) < GLOBAL_WORDS);
            decode_writable_p1    = (request_addr_p1[5:2] == GLOBAL_CONTROL)
                                  || (request_addr_p1[5:2] == GLOBAL_IRQ_STATUS)
                                  || (request_addr_p1[5:2] == GLOBAL_IRQ_ENABLE)
                                  || (request_addr_p1[5:2] == GLOBAL_SEQ_CONFIG);
            decode_shadowed_p1 = (request_addr_p1[5:2] == GLOBAL_SEQ_CONFIG);
          end
          BLOCK_LANE: begin
            decode_select_p1.bank = BANK_LANE;
            decode_select_p1.index = BANK_INDEX_W'(request_addr_p1[7:4]);
            decode_select_p1.offset = BANK_WORD_W'(request_addr_p1[3:2]);
            decode_mapped_p1       = (32'(request_addr_p1[7:4]) < NUM_LANES)
                                   && (32'(request_addr_p1[3:2]) < LANE_WORDS);
            decode_writable_p1 = (BANK_WORD_W'(request_addr_p1[3:2]) == LANE_CONFIG);
          end
          BLOCK_GROUP: begin
            decode_select_p1.bank = BANK_GROUP;
            decode_select_p1.index = BANK_INDEX_W'(request_addr_p1[7:6]);
            decode_select_p1.offset = request_addr_p1[5:2];
            decode_mapped_p1 = (32'(request_addr_p1[5:2]) < GROUP_WORDS);
            decode_writable_p1     = (request_addr_p1[5:2] != GROUP_STATUS)
                                   && (request_addr_p1[5:2] != GROUP_SUPPRESSED_COUNT);
          end
          default: begin
            decode_mapped_p1 = 1'b0;
          end
        endcase
      end
      WINDOW_MATCH: begin
        decode_select_p1.bank = BANK_MATCH;
        decode_select_p1.index = request_addr_p1[10:5];
        decode_select_p1.offset = BANK_WORD_W'(request_addr_p1[4:2]);
        decode_mapped_p1       = !request_addr_p1[11]
                               && (32'(request_addr_p1[10:5]) < NUM_MAPPED_MATCHERS)
                               && (32'(request_addr_p1[4:2]) < MATCH_WORDS);
        decode_writable_p1 = (BANK_WORD_W'(request_addr_p1[4:2]) != MATCH_HIT_COUNT);
        decode_shadowed_p1 = 1'b1;
      end
      WINDOW_LEVEL: begin
        decode_select_p1.bank = BANK_LEVEL;
        decode_select_p1.index = BANK_INDEX_W'(request_addr_p1[8:6]);
        decode_select_p1.offset = request_addr_p1[5:2];
        decode_mapped_p1       = (request_addr_p1[11:9] == '0)
                               && (32'(request_addr_p1[5:2]) < LEVEL_WORDS);
        decode_writable_p1 = 1'b1;
        decode_shadowed_p1 = 1'b1;
      end
      WINDOW_IO: begin
        decode_select_p1.bank   = BANK_IO;
        decode_select_p1.offset = BANK_WORD_W'(request_addr_p1[4:2]);
        decode_mapped_p1        = (request_addr_p1[11:5] == '0);
        decode_writable_p1      = 1'b1;
        decode_shadowed_p1      = 1'b1;
      end
      WINDOW_GROUP_MATCH: begin
        decode_select_p1.bank = BANK_GROUP_MATCH;
        decode_select_p1.index = BANK_INDEX_W'(request_addr_p1[7:5]);
        decode_select_p1.offset = BANK_WORD_W'(request_addr_p1[4:2]);
        decode_mapped_p1        = (request_addr_p1[11:8] == '0)
                                && (32'(request_addr_p1[4:2]) < MATCH_WORDS);
        decode_writable_p1 = (BANK_WORD_W'(request_addr_p1[4:2]) != MATCH_HIT_COUNT);
        decode_shadowed_p1 = (BANK_WORD_W'(request_addr_p1[4:2]) != MATCH_HIT_COUNT);
      end
      WINDOW_DICT: begin
        decode_select_p1.bank = BANK_DICT;
        decode_select_p1.offset = request_addr_p1[5:2];
        decode_mapped_p1        = DICT_EN
                                && (request_addr_p1[11:6] == '0)
                                && (32'(request_addr_p1[5:2]) < DICT_WORDS);
        decode_writable_p1      = (request_addr_p1[5:2] < DICT_STATUS)
                                || (request_addr_p1[5:2] == DICT_SEARCH)
                                || (request_addr_p1[5:2] == DICT_POSITION);
        decode_shadowed_p1      = (request_addr_p1[5:2] == DICT_SEARCH)
                                || (request_addr_p1[5:2] == DICT_POSITION);
      end
      WINDOW_CAPTURE: begin
        decode_select_p1.bank = BANK_CAPTURE;
        decode_select_p1.offset = request_addr_p1[5:2];
        decode_mapped_p1        = CAPTURE_EN
                                && (request_addr_p1[11:6] == '0)
                                && (32'(request_addr_p1[5:2]) < CAPTURE_WORDS);
        decode_writable_p1      = (request_addr_p1[5:2] < CAPTURE_STATUS)
                                || (request_addr_p1[5:2] == CAPTURE_SEGMENT_COUNT)
                                || (request_addr_p1[5:2] == CAPTURE_SEGMENT_INDEX);
      end
      WINDOW_PRBS: begin
        decode_select_p1.bank = BANK_PRBS;
        decode_select_p1.index = BANK_INDEX_W'(request_addr_p1[9:6]);
        decode_select_p1.offset = request_addr_p1[5:2];
        decode_mapped_p1        = (request_addr_p1[11:10] == '0)
                                && (32'(request_addr_p1[9:6]) < NUM_LANES)
                                && (32'(request_addr_p1[5:2]) < PRBS_WORDS);
        decode_writable_p1      = (request_addr_p1[5:2] == PRBS_CONFIG)
                                || (request_addr_p1[5:2] == PRBS_COMMAND)
                                || (request_addr_p1[5:2] == PRBS_EVENTS);
      end
      WINDOW_XLINK: begin
        decode_select_p1.bank = BANK_XLINK;
        decode_select_p1.offset = request_addr_p1[5:2];
        decode_mapped_p1        = (request_addr_p1[11:6] == '0)
                                && (request_addr_p1[5:2] != 4'd6)
                                && (request_addr_p1[5:2] != 4'd7);
        decode_writable_p1      = (request_addr_p1[5:2] <= XLINK_COMMAND)
                                && (request_addr_p1[5:2] != XLINK_STATUS);
      end
      default: begin
        decode_mapped_p1 = 1'b0;
      end
    endcase
  end

  // refused values
  assign request_control_p1 = pho_regs_control_t'(request_data_p1);
  assign request_selector_p1 = pho_regs_select_word_t'(request_data_p1);
  assign request_dict_command_p1 = pho_regs_dict_command_t'(request_data_p1);
  assign request_prbs_config_p1 = pho_regs_prbs_config_t'(request_data_p1);

  // the pre-trigger depth is at most E - 16 for the segment count in force or requested
  assign depth_limit_p1 = APB_DATA_W'(
      (CAPTURE_ENTRIES >> capture_apb_cfg.segment_shift) - PRETRIGGER_MARGIN);

  always_comb begin
    segment_count_legal_p1 = 1'b0;
    segment_depth_limit_p1 = '0;
    for (int shift = 0; shift < $clog2(MAX_SEGMENTS) + 1; shift++) begin
      if (request_data_p1 == (APB_DATA_W'(1) << shift)) begin
        segment_count_legal_p1 = 1'b1;
        segment_depth_limit_p1 = APB_DATA_W'((CAPTURE_ENTRIES >> shift) - PRETRIGGER_MARGIN);
      end
    end
  end

  always_comb begin
    decode_refused_p1 = 1'b0;
    if (decode_select_p1.bank == BANK_GLOBAL && decode_select_p1.offset == GLOBAL_CONTROL) begin
      decode_refused_p1 = request_control_p1.disarm
                        && (request_control_p1.arm || request_control_p1.rearm);
    end
    if (decode_select_p1.bank == BANK_LEVEL && decode_select_p1.offset < LEVEL_TRUTH_TABLE) begin
      unique case (pho_sel_kind_e'({
        request_selector_p1.kind_high, request_selector_p1.kind_low
      }))
        SEL_LANE_MATCH: begin
          decode_refused_p1 = 32'(request_selector_p1.index) >= NUM_MAPPED_MATCHERS;
        end
        SEL_GROUP_MATCH: begin
          decode_refused_p1 = 32'(request_selector_p1.index) >= NUM_GROUP_MATCHERS;
        end
        SEL_DICT: begin
          decode_refused_p1 = 1'b0;
        end
        SEL_XTRIG: begin
          decode_refused_p1 = 32'(request_selector_p1.index) >= NUM_XTRIG;
        end
        SEL_PRBS: begin
          decode_refused_p1 = 32'(request_selector_p1.index) >= NUM_LANES;
        end
        default: begin
          decode_refused_p1 = 1'b1;
        end
      endcase
    end
    if (decode_select_p1.bank == BANK_PRBS && decode_select_p1.offset == PRBS_CONFIG) begin
      decode_refused_p1 = request_prbs_config_p1.polynomial >= PRBS_POLYNOMIAL_LIMIT;
    end
    // the latency changes only while no message can be in a ring
    if (decode_select_p1.bank == BANK_XLINK && decode_select_p1.offset == XLINK_LATENCY) begin
      decode_refused_p1 = xlink_apb_rx_enabled
                        || (request_data_p1 < APB_DATA_W'(LINK_LATENCY_MIN))
                        || (request_data_p1 > APB_DATA_W'(LINK_LATENCY_MAX));
    end
    if (decode_select_p1.bank == BANK_CAPTURE) begin
      if (decode_select_p1.offset == CAPTURE_PRETRIGGER_DEPTH) begin
        decode_refused_p1 = request_data_p1 > depth_limit_p1;
      end
      if (decode_select_p1.offset == CAPTURE_SEGMENT_COUNT) begin
        decode_refused_p1 = !segment_count_legal_p1 ||
            (APB_DATA_W'(capture_apb_cfg.pretrigger_depth) > segment_depth_limit_p1);
      end
      if (decode_select_p1.offset == CAPTURE_DMA_BASE_LO) begin
        decode_refused_p1 = request_data_p1[DMA_BASE_ALIGN_W-1:0] != '0;
      end
    end
  end

  // error response
  always_comb begin
    decode_error_p1 = !decode_mapped_p1 || (request_addr_p1[1:0] != '0);
    if (request_write_p1) begin
      decode_error_p1 = decode_error_p1
                      || !decode_writable_p1
                      || (request_strb_p1 != '1)
                      || decode_refused_p1;
    end
  end

  // shadow writes and commits wait for the token in flight
  assign decode_holds_p1 = request_write_p1
                         && (decode_shadowed_p1
                         || ((decode_select_p1.bank == BANK_GLOBAL)
                         && (decode_select_p1.offset == GLOBAL_CONTROL)
                         && request_control_p1.commit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_write_p2 <= 1'b0;
      decode_error_p2 <= 1'b0;
      decode_holds_p2 <= 1'b0;
    end else if (decode_done) begin
      decode_write_p2 <= request_write_p1;
      decode_error_p2 <= decode_error_p1;
      decode_holds_p2 <= decode_holds_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_done) begin
      decode_select_p2 <= decode_select_p1;
    end
  end

  // a drain or a dictionary command can start while the transfer waits, so these two refusals
  // take the unit state of the last wait cycle
  always_comb begin
    command_refused_p2 = 1'b0;
    if (decode_write_p2 && (decode_select_p2.bank == BANK_GLOBAL)
        && (decode_select_p2.offset == GLOBAL_CONTROL)) begin
      command_refused_p2 = capture_apb_draining
                         && (request_control_p1.arm || request_control_p1.rearm);
    end
    if (decode_write_p2 && (decode_select_p2.bank == BANK_DICT)
        && (decode_select_p2.offset == DICT_COMMAND)) begin
      command_refused_p2 = dict_apb_busy && (request_dict_command_p1.op != DICT_OP_NONE);
    end
  end

  // Bank read. A bank registers its word in the first cycle of the access phase. A bank whose
  // state a command changes too late for that cycle selects its word from the held address in
  // the second cycle instead, and prdata takes that word directly.
  assign apb_bank_read_index_p1  = decode_select_p1.index;
  assign apb_bank_read_offset_p1 = decode_select_p1.offset;
  assign apb_bank_read_enable_p1 = decode_done;
  assign apb_bank_read_index_p2  = decode_select_p2.index;
  assign apb_bank_read_offset_p2 = decode_select_p2.offset;

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else if (select_done || respond_done) begin
      pready <= select_done;
      pslverr <= select_done && (decode_error_p2 || command_refused_p2);
      prdata  <= (select_done && !decode_write_p2 && !decode_error_p2)
               ? bank_apb_read_word_p2[decode_select_p2.bank] : '0;
    end
  end

  // bank write, unless pslverr refused it
  assign apb_bank_write.valid  = respond_done && psel && penable && decode_write_p2 && !pslverr;
  assign apb_bank_write.select = decode_select_p2;
  assign apb_bank_write.data   = request_data_p1;

endmodule
