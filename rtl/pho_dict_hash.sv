module pho_dict_hash
  import pho_pkg::*;
#(
    parameter int unsigned LENGTH = PATTERN_W
) (
    input  logic [      LENGTH-1:0] window,
    output logic [DICT_INDEX_W-1:0] half0_index,
    output logic [DICT_INDEX_W-1:0] half1_index
);

  localparam int unsigned FOLD8_W = DICT_INDEX_W;
  localparam int unsigned FOLD7_W = DICT_INDEX_W - 1;

  typedef logic [DICT_INDEX_W-1:0][LENGTH-1:0] masks_t;

  // window bits that feed each index bit of fold8
  function automatic masks_t fold8_masks();
    masks_t masks;
    masks = '0;
    for (int bit_index = 0; bit_index < LENGTH; bit_index++) begin
      masks[bit_index%FOLD8_W][bit_index] = 1'b1;
    end
    return masks;
  endfunction

  // fold7 in 7-bit chunks after the first bit, shifted up by one
  // leaving out bit 0 gives half 1 the parity of that bit, so its odd indexes are reachable
  function automatic masks_t shifted_fold7_masks();
    masks_t masks;
    masks = '0;
    for (int bit_index = 1; bit_index < LENGTH; bit_index++) begin
      masks[(bit_index-1)%FOLD7_W+1][bit_index] = 1'b1;
    end
    return masks;
  endfunction

  // a bit in both folds cancels, and each index bit is one balanced XOR tree
  localparam masks_t HALF0_MASKS = fold8_masks();
  localparam masks_t HALF1_MASKS = fold8_masks() ^ shifted_fold7_masks();

  for (genvar index_bit = 0; index_bit < DICT_INDEX_W; index_bit++) begin : g_index_bit
    assign half0_index[index_bit] = ^(window & HALF0_MASKS[index_bit]);
    assign half1_index[index_bit] = ^(window & HALF1_MASKS[index_bit]);
  end

endmodule
