  // forced windows of the random setups never overwrite bits that an earlier window holds
  int unsigned places_refused;

  function automatic bit place_free(input int unsigned lane, input longint start, input int unsigned length);
    for (longint ui = start; ui < start + length; ui++) begin
      if (phy.forced_lanes[lane].is_forced(ui)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // up to 128 bits on one lane of a locked group, ending at offset end_offset of the first coming
  // word whose bits are free; returns 0 and forces nothing when eight words are all taken
  function automatic bit place_window(input int unsigned g, input int unsigned lane, input logic [127:0] bits,
                                      input int unsigned length, input int unsigned end_offset);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned count = model.align.cfg[g].lane_count;
    for (int unsigned tries = 0; tries < 8; tries++) begin
      longint last_ui = phy.future_ui(first, count, model.align.byte_phase[g], end_offset,
                                      96 + length + 32 * tries, length, 1);
      if (!place_free(lane, last_ui - (length - 1), length)) continue;
      phy.force_range(lane, 1, last_ui - (length - 1), bits[63:0], (length > 64) ? 64 : length);
      if (length > 64) phy.force_range(lane, 1, last_ui - (length - 1) + 64, bits[127:64], length - 64);
      return 1'b1;
    end
    places_refused++;
    return 1'b0;
  endfunction

  // the bits of a dictionary window in a group's stream, as dict_force_byte places them
  function automatic bit place_stream_free(input int unsigned g, input longint word_ui, input longint last_idx,
                                           input int unsigned bytes);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned lanes = model.align.cfg[g].lane_count;
    int unsigned last_end = (model.align.byte_phase[g] + 7) % 8;
    for (longint idx = last_idx - bytes + 1; idx <= last_idx; idx++) begin
      longint lane_byte = pho_ref_align::floor_div(idx, lanes);
      int unsigned lane = first + int'(idx - lane_byte * lanes);
      if (!place_free(lane, word_ui + last_end + 8 * lane_byte - 7, 8)) return 1'b0;
    end
    return 1'b1;
  endfunction
