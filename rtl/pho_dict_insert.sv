module pho_dict_insert
  import pho_pkg::*;
#(
    parameter int unsigned HALF_ENTRIES = DICT_HALF_ENTRIES,
    parameter int unsigned MAX_MOVES    = DICT_MAX_MOVES
) (
    input  logic             clk,
    input  logic             rst_n,
    input  pho_dict_cmd_t    regs_dict_cmd,
    output pho_dict_write_t  insert_lookup_write,
    output pho_dict_status_t dict_regs_status
);

  localparam int unsigned INDEX_W = $clog2(HALF_ENTRIES);
  localparam int unsigned STEP_W = $clog2(MAX_MOVES + 1);
  localparam int unsigned SLOT_W = INDEX_W + 1;
  localparam int unsigned TABLE_CHUNK = PATTERN_W / NUM_DICT_TABLES;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_CLEAR  = 3'd1,
    STATE_LOOKUP = 3'd2,
    STATE_CHECK  = 3'd3,
    STATE_START  = 3'd4,
    STATE_WALK   = 3'd5,
    STATE_MOVE   = 3'd6,
    STATE_RETIRE = 3'd7
  } state_e;

  state_e                                                    state_q;
  state_e                                                    state_next;
  logic                                                      reset_clear_q;
  logic             [         INDEX_W-1:0]                   clear_index_q;
  logic                                                      path_half_q;
  pho_dict_result_e                                          outcome_q;
  pho_dict_result_e                                          outcome_next;
  logic             [    DICT_MOVES_W-1:0]                   moves_q;
  pho_dict_write_t                                           write_q;
  pho_dict_write_t                                           write_next;
  logic             [ NUM_DICT_TABLES-1:0][ DICT_HALVES-1:0] write_enable_q;
  logic             [    DICT_INDEX_W-1:0]                   write_index_q;
  pho_dict_entry_t                                           write_entry_q;
  logic                                                      write_load;
  pho_dict_status_t                                          status_q;
  pho_dict_status_t                                          status_next;

  // command, held while busy
  pho_dict_op_e                                              op_q;
  logic             [DICT_TABLE_IDX_W-1:0]                   table_q;
  logic             [       PATTERN_W-1:0]                   pattern_q;
  logic             [       DICT_ID_W-1:0]                   id_q;
  logic             [         INDEX_W-1:0]                   hash0_q;
  logic             [         INDEX_W-1:0]                   hash1_q;
  logic             [ NUM_DICT_TABLES-1:0][   PATTERN_W-1:0] table_mask;
  logic             [       PATTERN_W-1:0]                   length_mask;
  logic                                                      accept;
  logic                                                      hash_enable;
  logic             [    DICT_INDEX_W-1:0]                   command_hash0;
  logic             [    DICT_INDEX_W-1:0]                   command_hash1;
  pho_dict_entry_t                                           new_entry;

  // table reads
  logic             [ NUM_DICT_TABLES-1:0][ DICT_HALVES-1:0] read_enable;
  logic             [     DICT_HALVES-1:0][     INDEX_W-1:0] read_index;
  logic             [     DICT_HALVES-1:0]                   read_half;
  pho_dict_entry_t  [     DICT_HALVES-1:0]                   table_insert_entry;
  logic             [     DICT_HALVES-1:0]                   candidate_holds;
  logic             [     DICT_HALVES-1:0]                   candidate_free;

  // path walk
  logic                                                      path_start;
  logic             [          SLOT_W-1:0]                   path_start_slot;
  logic                                                      path_push;
  logic                                                      path_found;
  logic                                                      path_reject;
  logic                                                      path_pop_q;
  logic                                                      path_walk_q;
  logic                                                      walk_half;
  pho_dict_entry_t                                           occupant;
  // an occupant moves to the other half, so half 0 needs only h1 and half 1 only h0
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [     DICT_HALVES-1:0][DICT_INDEX_W-1:0] occupant_hash0;
  logic             [     DICT_HALVES-1:0][DICT_INDEX_W-1:0] occupant_hash1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [          SLOT_W-1:0]                   next_slot;
  logic             [          SLOT_W-1:0]                   path_insert_slot;
  logic             [          STEP_W-1:0]                   path_insert_step;
  logic                                                      path_insert_revisit;
  logic             [          SLOT_W-1:0]                   path_insert_move_slot;
  pho_dict_entry_t                                           path_insert_move_entry;
  logic                                                      path_insert_move_last;

  // command capture, with the pattern cut to the table's length
  for (genvar table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin : g_mask
    assign table_mask[table_index] = PATTERN_W'({(table_index + 1) * TABLE_CHUNK{1'b1}});
  end

  assign length_mask = table_mask[regs_dict_cmd.table_index];

  assign accept = regs_dict_cmd.valid && (state_q == STATE_IDLE) &&
      (regs_dict_cmd.op != DICT_OP_NONE);

  always_ff @(posedge clk) begin
    if (accept) begin
      op_q      <= regs_dict_cmd.op;
      table_q   <= regs_dict_cmd.table_index;
      pattern_q <= regs_dict_cmd.pattern & length_mask;
      id_q      <= regs_dict_cmd.id;
    end
  end

  // patterns are zero above their length, which the hash of all 64 bits relies on
  pho_dict_hash #(
      .LENGTH(PATTERN_W)
  ) u_command_hash (
      .window     (pattern_q),
      .half0_index(command_hash0),
      .half1_index(command_hash1)
  );

  assign hash_enable = state_q == STATE_LOOKUP;

  always_ff @(posedge clk) begin
    if (hash_enable) begin
      hash0_q <= command_hash0[INDEX_W-1:0];
      hash1_q <= command_hash1[INDEX_W-1:0];
    end
  end

  assign new_entry = '{valid: 1'b1, id: id_q, pattern: pattern_q};

  // candidate slots
  for (genvar half = 0; half < DICT_HALVES; half++) begin : g_candidate
    assign candidate_holds[half] = table_insert_entry[half].valid &&
        (table_insert_entry[half].pattern == pattern_q);
    assign candidate_free[half] = !table_insert_entry[half].valid;
  end

  // walk
  // the successor of a slot is read while the slot itself is decided, and the read is dropped
  // when the path ends there
  assign walk_half = path_insert_slot[INDEX_W];
  assign occupant  = table_insert_entry[walk_half];

  // each half's read is hashed before the half is chosen, to keep the wide select off the
  // address path
  for (genvar half = 0; half < DICT_HALVES; half++) begin : g_occupant_hash
    pho_dict_hash #(
        .LENGTH(PATTERN_W)
    ) u_hash (
        .window     (table_insert_entry[half].pattern),
        .half0_index(occupant_hash0[half]),
        .half1_index(occupant_hash1[half])
    );
  end

  assign next_slot = walk_half ? {1'b0, occupant_hash0[1][INDEX_W-1:0]} :
      {1'b1, occupant_hash1[0][INDEX_W-1:0]};

  assign path_start = state_q == STATE_START;
  assign path_start_slot = path_half_q ? {1'b1, hash1_q} : {1'b0, hash0_q};
  assign path_reject = (state_q == STATE_WALK) && (path_insert_revisit ||
      (occupant.valid && (path_insert_step == STEP_W'(MAX_MOVES))));
  assign path_found = (state_q == STATE_WALK) && !path_insert_revisit && !occupant.valid;
  assign path_push = (state_q == STATE_WALK) && !path_reject && !path_found;

  pho_dict_insert_path #(
      .INDEX_W  (INDEX_W),
      .MAX_MOVES(MAX_MOVES),
      .STEP_W   (STEP_W)
  ) u_path (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .insert_path_start     (path_start),
      .insert_path_start_slot(path_start_slot),
      .insert_path_walk      (path_walk_q),
      .insert_path_push      (path_push),
      .insert_path_occupant  (occupant),
      .insert_path_next_slot (next_slot),
      .insert_path_pop       (path_pop_q),
      .path_insert_slot      (path_insert_slot),
      .path_insert_step      (path_insert_step),
      .path_insert_revisit   (path_insert_revisit),
      .path_insert_move_slot (path_insert_move_slot),
      .path_insert_move_entry(path_insert_move_entry),
      .path_insert_move_last (path_insert_move_last)
  );

  // reads of both candidates, then of one slot a step in the other half
  always_comb begin
    read_half  = '0;
    read_index = '0;
    unique case (state_q)
      STATE_LOOKUP: begin
        read_half     = '1;
        read_index[0] = command_hash0[INDEX_W-1:0];
        read_index[1] = command_hash1[INDEX_W-1:0];
      end
      STATE_START: begin
        read_half[path_half_q]  = 1'b1;
        read_index[path_half_q] = path_start_slot[INDEX_W-1:0];
      end
      STATE_WALK: begin
        read_half[next_slot[INDEX_W]]  = 1'b1;
        read_index[next_slot[INDEX_W]] = next_slot[INDEX_W-1:0];
      end
      default: begin
        read_half = '0;
      end
    endcase
  end

  always_comb begin
    read_enable          = '0;
    read_enable[table_q] = read_half;
  end

  pho_dict_insert_tables #(
      .HALF_ENTRIES(HALF_ENTRIES)
  ) u_tables (
      .clk                     (clk),
      .insert_table_write      (write_q),
      .insert_table_read_enable(read_enable),
      .insert_table_read_index (read_index),
      .insert_table_read_table (table_q),
      .table_insert_entry      (table_insert_entry)
  );

  // control
  always_comb begin
    state_next   = state_q;
    outcome_next = outcome_q;
    write_next   = '0;
    unique case (state_q)
      STATE_IDLE: begin
        if (accept) begin
          state_next   = (regs_dict_cmd.op == DICT_OP_CLEAR) ? STATE_CLEAR : STATE_LOOKUP;
          outcome_next = DICT_RESULT_DONE;
        end
      end
      STATE_CLEAR: begin
        write_next.enable = '1;
        write_next.index  = DICT_INDEX_W'(clear_index_q);
        if (clear_index_q == INDEX_W'(HALF_ENTRIES - 1)) begin
          state_next = STATE_RETIRE;
        end
      end
      STATE_LOOKUP: begin
        state_next = STATE_CHECK;
      end
      STATE_CHECK: begin
        state_next = STATE_RETIRE;
        if (op_q == DICT_OP_INSERT) begin
          if (|candidate_holds) begin
            outcome_next = DICT_RESULT_PRESENT;
          end else if (candidate_free[0]) begin
            write_next.enable[table_q][0] = 1'b1;
            write_next.index              = DICT_INDEX_W'(hash0_q);
            write_next.entry              = new_entry;
          end else if (candidate_free[1]) begin
            write_next.enable[table_q][1] = 1'b1;
            write_next.index              = DICT_INDEX_W'(hash1_q);
            write_next.entry              = new_entry;
          end else begin
            state_next = STATE_START;
          end
        end else if (candidate_holds[0]) begin
          write_next.enable[table_q][0] = 1'b1;
          write_next.index              = DICT_INDEX_W'(hash0_q);
        end else if (candidate_holds[1]) begin
          write_next.enable[table_q][1] = 1'b1;
          write_next.index              = DICT_INDEX_W'(hash1_q);
        end else begin
          outcome_next = DICT_RESULT_NOT_FOUND;
        end
      end
      STATE_START: begin
        state_next = STATE_WALK;
      end
      STATE_WALK: begin
        if (path_found) begin
          state_next = STATE_MOVE;
        end else if (path_reject) begin
          state_next = path_half_q ? STATE_RETIRE : STATE_START;
          if (path_half_q) begin
            outcome_next = DICT_RESULT_FAILED;
          end
        end
      end
      STATE_MOVE: begin
        write_next.enable[table_q][path_insert_move_slot[INDEX_W]] = 1'b1;
        write_next.index = DICT_INDEX_W'(path_insert_move_slot[INDEX_W-1:0]);
        write_next.entry = path_insert_move_last ? new_entry : path_insert_move_entry;
        if (path_insert_move_last) begin
          state_next = STATE_RETIRE;
        end
      end
      STATE_RETIRE: begin
        state_next = STATE_IDLE;
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_CLEAR;
    end else begin
      state_q <= state_next;
    end
  end

  // the path registers take their walk and move controls from own flops, so that the state decode
  // does not carry their fanout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_walk_q <= 1'b0;
      path_pop_q  <= 1'b0;
    end else begin
      path_walk_q <= state_next == STATE_WALK;
      path_pop_q  <= state_next == STATE_MOVE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_q <= DICT_RESULT_DONE;
    end else if (state_next != state_q) begin
      outcome_q <= outcome_next;
    end
  end

  // write port, with its index and entry held from the last enabled write
  assign write_load = |write_next.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_enable_q <= '0;
    end else begin
      write_enable_q <= write_next.enable;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_index_q <= write_next.index;
      write_entry_q <= write_next.entry;
    end
  end

  assign write_q = '{enable: write_enable_q, index: write_index_q, entry: write_entry_q};

  // the clear after reset starts from index 0 and reports no completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_index_q <= '0;
    end else if (state_q == STATE_CLEAR) begin
      clear_index_q <= clear_index_q + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_clear_q <= 1'b1;
    end else if (state_q == STATE_RETIRE) begin
      reset_clear_q <= 1'b0;
    end
  end

  // the path from (1, h1) follows a rejected path from (0, h0)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_half_q <= 1'b0;
    end else if (state_q == STATE_CHECK || path_reject) begin
      path_half_q <= state_q != STATE_CHECK;
    end
  end

  // steps read over the paths tried
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moves_q <= '0;
    end else if (accept || path_reject || path_found) begin
      moves_q <= accept ? '0 : moves_q + DICT_MOVES_W'(path_insert_step);
    end
  end

  // busy from the command, or from reset, up to the edge of the last write
  always_comb begin
    status_next      = status_q;
    status_next.done = 1'b0;
    if (accept) begin
      status_next.busy = 1'b1;
    end else if (state_q == STATE_RETIRE) begin
      status_next.busy = 1'b0;
      if (!reset_clear_q) begin
        status_next.done   = 1'b1;
        status_next.result = outcome_q;
        status_next.moves  = moves_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '{busy: 1'b1, done: 1'b0, result: DICT_RESULT_DONE, moves: '0};
    end else begin
      status_q <= status_next;
    end
  end

  assign insert_lookup_write = write_q;
  assign dict_regs_status    = status_q;

endmodule
