// reference insert engine, written from the command rules and kept apart from the RTL
typedef struct {
  bit        valid;
  bit [10:0] id;
  bit [63:0] pattern;
} pho_ref_dict_entry_t;

class pho_ref_dict_insert;

  localparam int TABLES = 4;
  localparam int HALVES = 2;
  localparam int ENTRIES = 256;
  localparam int MAX_STEPS = 32;

  typedef struct {
    int half;
    int index;
  } slot_t;

  pho_ref_dict_entry_t table_entry[TABLES][HALVES][ENTRIES];

  // outcome of the last command
  int unsigned result;
  int unsigned moves;
  int unsigned writes;

  function new();
    clear();
  endfunction

  static function int length(int table_index);
    return 16 * (table_index + 1);
  endfunction

  static function bit [63:0] cut(int table_index, bit [63:0] pattern);
    bit [63:0] kept = '0;
    for (int b = 0; b < length(table_index); b++) kept[b] = pattern[b];
    return kept;
  endfunction

  // bit i of fold8 is the XOR of w[8c + i] over the chunks
  static function bit [7:0] fold8(int table_index, bit [63:0] w);
    bit [7:0] folded = '0;
    for (int i = 0; i < 8; i++) begin
      for (int c = 0; c < length(table_index) / 8; c++) folded[i] ^= w[8*c+i];
    end
    return folded;
  endfunction

  // bit i of fold7 is the XOR of w[1 + 7c + i] for every such bit inside the window
  static function bit [6:0] fold7(int table_index, bit [63:0] w);
    bit [6:0] folded = '0;
    for (int i = 0; i < 7; i++) begin
      for (int c = 0; 1 + 7 * c + i <= length(table_index) - 1; c++) folded[i] ^= w[1+7*c+i];
    end
    return folded;
  endfunction

  static function int h0(int table_index, bit [63:0] w);
    return int'(fold8(table_index, w));
  endfunction

  static function int h1(int table_index, bit [63:0] w);
    bit [7:0] shifted = {fold7(table_index, w), 1'b0};
    return int'(fold8(table_index, w) ^ shifted);
  endfunction

  static function int candidate(int table_index, int half, bit [63:0] w);
    return (half == 0) ? h0(table_index, w) : h1(table_index, w);
  endfunction

  function void clear();
    for (int t = 0; t < TABLES; t++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int i = 0; i < ENTRIES; i++) table_entry[t][h][i] = '{0, 0, 0};
      end
    end
  endfunction

  function bit holds(int table_index, int half, bit [63:0] pattern);
    int index = candidate(table_index, half, pattern);
    return table_entry[table_index][half][index].valid &&
        table_entry[table_index][half][index].pattern == pattern;
  endfunction

  function bit present(int table_index, bit [63:0] pattern);
    bit [63:0] kept = cut(table_index, pattern);
    return holds(table_index, 0, kept) || holds(table_index, 1, kept);
  endfunction

  function int occupancy(int table_index);
    int count = 0;
    for (int h = 0; h < HALVES; h++) begin
      for (int i = 0; i < ENTRIES; i++) count += table_entry[table_index][h][i].valid;
    end
    return count;
  endfunction

  // one path from a candidate slot; steps counts the slots read, free the slot found
  function bit search(int table_index, slot_t first, ref slot_t path[$], ref int steps);
    path = {first};
    for (int i = 1; i <= MAX_STEPS; i++) begin
      slot_t previous = path[i-1];
      pho_ref_dict_entry_t occupant = table_entry[table_index][previous.half][previous.index];
      slot_t next;
      next.half  = 1 - previous.half;
      next.index = candidate(table_index, next.half, occupant.pattern);
      steps++;
      foreach (path[j]) begin
        if (path[j].half == next.half && path[j].index == next.index) return 0;
      end
      path.push_back(next);
      if (!table_entry[table_index][next.half][next.index].valid) return 1;
    end
    return 0;
  endfunction

  function void insert(int table_index, bit [63:0] pattern, bit [10:0] id);
    bit                  [63:0] kept = cut(table_index, pattern);
    pho_ref_dict_entry_t        fresh = '{1, id, kept};
    slot_t                      path                             [$];
    int                         steps = 0;
    moves  = 0;
    writes = 0;
    if (holds(table_index, 0, kept) || holds(table_index, 1, kept)) begin
      result = 1;
      return;
    end
    result = 0;
    for (int half = 0; half < HALVES; half++) begin
      int index = candidate(table_index, half, kept);
      if (!table_entry[table_index][half][index].valid) begin
        table_entry[table_index][half][index] = fresh;
        writes = 1;
        return;
      end
    end
    for (int half = 0; half < HALVES; half++) begin
      slot_t first = '{half, candidate(table_index, half, kept)};
      if (search(table_index, first, path, steps)) begin
        // backwards: each destination is written before its source is overwritten
        for (int i = path.size() - 1; i >= 1; i--) begin
          table_entry[table_index][path[i].half][path[i].index] =
              table_entry[table_index][path[i-1].half][path[i-1].index];
        end
        table_entry[table_index][first.half][first.index] = fresh;
        moves = steps;
        writes = path.size();
        return;
      end
    end
    result = 2;
    moves  = steps;
  endfunction

  function void delete_pattern(int table_index, bit [63:0] pattern);
    bit [63:0] kept = cut(table_index, pattern);
    moves  = 0;
    writes = 0;
    result = 3;
    for (int half = 0; half < HALVES; half++) begin
      if (result == 3 && holds(table_index, half, kept)) begin
        table_entry[table_index][half][candidate(table_index, half, kept)] = '{0, 0, 0};
        result = 0;
        writes = 1;
      end
    end
  endfunction

  function void clear_command();
    clear();
    result = 0;
    moves  = 0;
    writes = ENTRIES;
  endfunction

endclass
