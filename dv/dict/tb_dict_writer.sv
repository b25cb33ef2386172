// behavioural stand-in for the insert engine, so the lookup side can be tested on its own
// it places an entry at (0, h0) or (1, h1) and relocates at most one occupant, one write a cycle
module pho_dict_insert
  import pho_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  pho_dict_cmd_t    regs_dict_cmd,
    output pho_dict_write_t  insert_lookup_write,
    output pho_dict_status_t dict_regs_status
);

  typedef struct {
    pho_dict_write_t write;
    logic            last;
  } step_t;

  pho_dict_entry_t slots[NUM_DICT_TABLES][DICT_HALVES][DICT_HALF_ENTRIES];
  step_t steps[$];
  pho_dict_result_e planned_result;
  logic [DICT_MOVES_W-1:0] planned_moves;
  int unsigned odd_half1_entries;
  int unsigned relocations;

  // hashes written from the chunk description, one chunk at a time
  function automatic logic [DICT_INDEX_W-1:0] hash(int unsigned half, int unsigned length,
                                                   logic [PATTERN_W-1:0] pattern);
    logic [PATTERN_W-1:0] rest;
    logic [7:0] fold8;
    logic [6:0] fold7;
    fold8 = '0;
    fold7 = '0;
    rest  = pattern;
    for (int unsigned chunk = 0; chunk < length / 8; chunk++) begin
      fold8 = fold8 ^ rest[7:0];
      rest  = rest >> 8;
    end
    rest = length == PATTERN_W ? pattern >> 1 : (pattern & ((64'd1 << length) - 1)) >> 1;
    while (rest != '0) begin
      fold7 = fold7 ^ rest[6:0];
      rest  = rest >> 7;
    end
    return half == 0 ? fold8 : fold8 ^ {fold7, 1'b0};
  endfunction

  function automatic int unsigned table_length(int unsigned table_index);
    return 16 * (table_index + 1);
  endfunction

  function automatic void push_write(int unsigned table_index, int unsigned half,
                                     logic [DICT_INDEX_W-1:0] index, pho_dict_entry_t entry);
    step_t step;
    step.write = '0;
    step.write.enable[table_index][half] = 1'b1;
    step.write.index = index;
    step.write.entry = entry;
    step.last = 1'b0;
    steps.push_back(step);
    slots[table_index][half][index] = entry;
    if (entry.valid && half == 1 && index[0]) odd_half1_entries++;
  endfunction

  function automatic void push_idle(int unsigned count);
    step_t step;
    step.write = '0;
    step.last  = 1'b0;
    repeat (count) steps.push_back(step);
  endfunction

  function automatic void plan_clear();
    step_t step;
    for (int unsigned index = 0; index < DICT_HALF_ENTRIES; index++) begin
      step.write = '0;
      step.write.enable = '1;
      step.write.index = DICT_INDEX_W'(index);
      step.last = 1'b0;
      steps.push_back(step);
    end
    foreach (slots[t, h, i]) slots[t][h][i] = '0;
    planned_result = DICT_RESULT_DONE;
    planned_moves  = '0;
  endfunction

  function automatic void plan_insert(int unsigned table_index, logic [PATTERN_W-1:0] pattern,
                                      logic [DICT_ID_W-1:0] id);
    logic            [DICT_INDEX_W-1:0] index0;
    logic            [DICT_INDEX_W-1:0] index1;
    pho_dict_entry_t                    entry;
    pho_dict_entry_t                    occupant;
    int unsigned                        length;
    length = table_length(table_index);
    if (length < PATTERN_W) pattern = pattern & ((64'd1 << length) - 1);
    index0 = hash(0, length, pattern);
    index1 = hash(1, length, pattern);
    entry.valid = 1'b1;
    entry.id = id;
    entry.pattern = pattern;
    planned_moves = '0;
    if ((slots[table_index][0][index0].valid && slots[table_index][0][index0].pattern == pattern)
        || (slots[table_index][1][index1].valid &&
            slots[table_index][1][index1].pattern == pattern)) begin
      planned_result = DICT_RESULT_PRESENT;
      push_idle(2 + $urandom_range(2));
    end else if (!slots[table_index][0][index0].valid) begin
      planned_result = DICT_RESULT_DONE;
      push_idle($urandom_range(2));
      push_write(table_index, 0, index0, entry);
    end else if (!slots[table_index][1][index1].valid) begin
      planned_result = DICT_RESULT_DONE;
      push_idle($urandom_range(2));
      push_write(table_index, 1, index1, entry);
    end else begin
      logic [DICT_INDEX_W-1:0] other0;
      logic [DICT_INDEX_W-1:0] other1;
      occupant = slots[table_index][0][index0];
      other1   = hash(1, length, occupant.pattern);
      if (!slots[table_index][1][other1].valid) begin
        // the occupant sits in both halves between the two writes
        planned_result = DICT_RESULT_DONE;
        planned_moves  = 1;
        relocations++;
        push_write(table_index, 1, other1, occupant);
        push_idle(1 + $urandom_range(3));
        push_write(table_index, 0, index0, entry);
      end else begin
        occupant = slots[table_index][1][index1];
        other0   = hash(0, length, occupant.pattern);
        if (!slots[table_index][0][other0].valid) begin
          planned_result = DICT_RESULT_DONE;
          planned_moves  = 2;
          relocations++;
          push_write(table_index, 0, other0, occupant);
          push_idle(1 + $urandom_range(3));
          push_write(table_index, 1, index1, entry);
        end else begin
          planned_result = DICT_RESULT_FAILED;
          planned_moves  = 2;
          push_idle(3);
        end
      end
    end
  endfunction

  function automatic void plan_delete(int unsigned table_index, logic [PATTERN_W-1:0] pattern);
    logic        [DICT_INDEX_W-1:0] index0;
    logic        [DICT_INDEX_W-1:0] index1;
    int unsigned                    length;
    length = table_length(table_index);
    if (length < PATTERN_W) pattern = pattern & ((64'd1 << length) - 1);
    index0 = hash(0, length, pattern);
    index1 = hash(1, length, pattern);
    planned_moves = '0;
    planned_result = DICT_RESULT_DONE;
    push_idle(1 + $urandom_range(2));
    if (slots[table_index][0][index0].valid && slots[table_index][0][index0].pattern == pattern)
    begin
      push_write(table_index, 0, index0, '0);
    end else if (slots[table_index][1][index1].valid &&
                 slots[table_index][1][index1].pattern == pattern) begin
      push_write(table_index, 1, index1, '0);
    end else begin
      planned_result = DICT_RESULT_NOT_FOUND;
      push_idle(1);
    end
  endfunction

  initial begin
    odd_half1_entries = 0;
    relocations = 0;
  end

  final begin
    $display("writer: %0d relocations, %0d entries placed at odd half-1 indexes", relocations,
             odd_half1_entries);
  end

  // busy falls in the cycle of the last write, the latest the lookup side allows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps.delete();
      plan_clear();
      insert_lookup_write <= '0;
      dict_regs_status    <= '0;
      dict_regs_status.busy <= 1'b1;
    end else begin
      step_t step;
      if (regs_dict_cmd.valid) begin
        if (steps.size() != 0) begin
          $error("command while busy");
        end
        case (regs_dict_cmd.op)
          DICT_OP_INSERT:
          plan_insert(regs_dict_cmd.table_index, regs_dict_cmd.pattern, regs_dict_cmd.id);
          DICT_OP_DELETE: plan_delete(regs_dict_cmd.table_index, regs_dict_cmd.pattern);
          DICT_OP_CLEAR: plan_clear();
          default: push_idle(2);
        endcase
        steps[$].last = 1'b1;
      end
      dict_regs_status.done <= 1'b0;
      if (steps.size() != 0) begin
        step = steps.pop_front();
        insert_lookup_write   <= step.write;
        dict_regs_status.busy <= steps.size() != 0;
        if (step.last) begin
          dict_regs_status.done   <= 1'b1;
          dict_regs_status.result <= planned_result;
          dict_regs_status.moves  <= planned_moves;
        end
      end else begin
        insert_lookup_write   <= '0;
        dict_regs_status.busy <= 1'b0;
      end
    end
  end

endmodule
