module pho_dict_insert_path
  import pho_pkg::*;
#(
    parameter int unsigned INDEX_W   = DICT_INDEX_W,
    parameter int unsigned MAX_MOVES = DICT_MAX_MOVES,
    parameter int unsigned STEP_W    = $clog2(MAX_MOVES + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         insert_path_start,
    input  logic            [ INDEX_W:0] insert_path_start_slot,
    input  logic                         insert_path_walk,
    input  logic                         insert_path_push,
    input  pho_dict_entry_t              insert_path_occupant,
    input  logic            [ INDEX_W:0] insert_path_next_slot,
    input  logic                         insert_path_pop,
    output logic            [ INDEX_W:0] path_insert_slot,
    output logic            [STEP_W-1:0] path_insert_step,
    output logic                         path_insert_revisit,
    output logic            [ INDEX_W:0] path_insert_move_slot,
    output pho_dict_entry_t              path_insert_move_entry,
    output logic                         path_insert_move_last
);

  localparam int unsigned SLOT_W = INDEX_W + 1;
  localparam int unsigned SLOTS = MAX_MOVES + 1;
  localparam int unsigned SAME_HALF = MAX_MOVES / 2;

  // slots are {half, index}, and both stacks hold the newest at position 0
  logic            [   SLOT_W-1:0]             current_q;
  logic            [   STEP_W-1:0]             step_q;
  logic            [MAX_MOVES-1:0]             filled_q;
  logic            [    SLOTS-1:0][SLOT_W-1:0] slot_q;
  pho_dict_entry_t [    SLOTS-1:0]             entry_q;
  logic            [SAME_HALF-1:0]             slot_match;

  logic                                        current_enable;
  logic            [   SLOT_W-1:0]             current_next;
  logic                                        step_enable;
  logic            [   STEP_W-1:0]             step_next;
  logic                                        filled_enable;
  logic            [MAX_MOVES-1:0]             filled_next;
  logic                                        stack_enable;
  logic            [    SLOTS-1:0][SLOT_W-1:0] slot_next;
  pho_dict_entry_t [    SLOTS-1:0]             entry_next;

  // current slot and step count
  assign current_enable = insert_path_start || insert_path_walk;
  assign current_next   = insert_path_start ? insert_path_start_slot : insert_path_next_slot;

  assign step_enable    = insert_path_start || insert_path_push || insert_path_pop;
  always_comb begin
    step_next = step_q;
    if (insert_path_start) begin
      step_next = '0;
    end else if (insert_path_push) begin
      step_next = step_q + STEP_W'(1);
    end else if (step_q != '0) begin
      step_next = step_q - STEP_W'(1);
    end
  end

  // the slot is read only while a path is walked, after its start has loaded it
  always_ff @(posedge clk) begin
    if (current_enable) begin
      current_q <= current_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (step_enable) begin
      step_q <= step_next;
    end
  end

  // slots visited so far
  assign filled_enable = insert_path_start || insert_path_walk;
  assign filled_next   = insert_path_start ? '0 : {filled_q[MAX_MOVES-2:0], 1'b1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (filled_enable) begin
      filled_q <= filled_next;
    end
  end

  // both stacks shift in every walk cycle whatever the slot holds, so that their enables do not
  // wait for the RAM; the free slot that ends a path is pushed with its empty occupant on top,
  // and each move takes the occupant below it
  assign stack_enable = insert_path_walk || insert_path_pop;
  assign slot_next = insert_path_pop ? {slot_q[0], slot_q[SLOTS-1:1]} :
      {slot_q[SLOTS-2:0], current_q};
  assign entry_next = insert_path_pop ? {entry_q[0], entry_q[SLOTS-1:1]} :
      {entry_q[SLOTS-2:0], insert_path_occupant};

  always_ff @(posedge clk) begin
    if (stack_enable) begin
      slot_q  <= slot_next;
      entry_q <= entry_next;
    end
  end

  // revisit of a slot already on the path, which alternates halves, so only odd positions share
  // the current half
  for (genvar pair = 0; pair < SAME_HALF; pair++) begin : g_match
    assign slot_match[pair] = filled_q[2*pair+1] &&
        (slot_q[2*pair+1][INDEX_W-1:0] == current_q[INDEX_W-1:0]);
  end

  assign path_insert_slot       = current_q;
  assign path_insert_step       = step_q;
  assign path_insert_revisit    = |slot_match;
  assign path_insert_move_slot  = slot_q[0];
  assign path_insert_move_entry = entry_q[1];
  assign path_insert_move_last  = step_q == '0;

endmodule
