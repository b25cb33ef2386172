`ifndef PHO_TOP_PHY_SVH
`define PHO_TOP_PHY_SVH

// Lane whose transmitted bits can be forced at chosen UIs, so that a test can
// place a pattern at a known aligned offset.
class pho_top_phy_lane extends pho_phy_lane;

  protected bit forced[longint];

  // tx UIs of the words whose bits are not consecutive (fill bits, slips), by received bit, and
  // the highest tx UI received up to each word
  protected longint scattered_tx[longint];
  longint word_tx_high[$];

  function new(int unsigned index);
    super.new(index);
  endfunction

  function void force_bits(longint tx_start, bit [63:0] bits, int unsigned count);
    for (int unsigned k = 0; k < count; k++) forced[tx_start + k] = bits[k];
  endfunction

  function bit is_forced(longint tx_index);
    return forced.exists(tx_index);
  endfunction

  function bit [31:0] deliver_forced(longint cycle, bit record);
    bit [31:0] data;
    longint tx_first;
    longint tx_index[32];
    data = next_word(tx_first, tx_index);
    for (int k = 0; k < 32; k++) begin
      if (tx_index[k] >= 0 && forced.exists(tx_index[k])) data[k] = forced[tx_index[k]];
    end
    if (record) begin
      longint high = (word_tx_high.size() != 0) ? word_tx_high[$] : -1;
      bit consecutive = 1'b1;
      for (int k = 0; k < 32; k++) begin
        if (tx_index[k] != tx_first + k) consecutive = 1'b0;
        if (tx_index[k] > high) high = tx_index[k];
      end
      if (!consecutive) begin
        for (int k = 0; k < 32; k++) scattered_tx[32 * longint'(words()) + k] = tx_index[k];
      end
      word_tx_high.push_back(high);
      word_data.push_back(data);
      word_cycle.push_back(cycle);
      word_tx_first.push_back(tx_first);
      word_pins.push_back({msb_first, invert});
      if (keep_tx_index) begin
        for (int k = 0; k < 32; k++) bit_tx.push_back(tx_index[k]);
      end
    end
    return to_pins(data);
  endfunction

  virtual function void restart_record();
    super.restart_record();
    scattered_tx.delete();
    word_tx_high.delete();
  endfunction

  // tx UI of received bit r since the last restart, -1 for a fill bit
  function longint tx_of(longint r);
    if (scattered_tx.exists(r)) return scattered_tx[r];
    return word_tx_first[r>>>5] + (r & 31);
  endfunction

  // received bit of the latest copy of tx UI ui, or -1 while none is recorded. A repeated bit
  // has two copies, at most one word apart.
  function longint rx_of(longint ui);
    int low = 0;
    int high = int'(words()) - 1;
    longint found = -1;
    if (high < 0 || word_tx_high[high] < ui) return -1;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (word_tx_high[middle] >= ui) high = middle;
      else low = middle + 1;
    end
    for (int w = low; w <= low + 1 && w < int'(words()); w++) begin
      longint base = 32 * longint'(w);
      if (!scattered_tx.exists(base)) begin
        if (ui >= word_tx_first[w] && ui <= word_tx_first[w] + 31) found = base + ui - word_tx_first[w];
      end else begin
        for (int k = 0; k < 32; k++) if (scattered_tx[base+k] == ui) found = base + k;
      end
    end
    return found;
  endfunction

endclass

class pho_top_phy extends pho_phy;

  localparam int unsigned RATE_SPAN = 10;
  localparam int unsigned RATE_WORDS = 8;

  pho_top_phy_lane forced_lanes[LANES];

  // a held lane sends a valid gap and keeps its word for the next cycle
  bit hold[LANES];

  // valids of the last RATE_SPAN-1 cycles, newest in bit 0
  protected bit [RATE_SPAN-2:0] domain_recent[DOMAINS];
  protected bit [RATE_SPAN-2:0] lane_recent[LANES];

  function new();
    super.new();
    for (int l = 0; l < LANES; l++) begin
      forced_lanes[l] = new(l);
      lanes[l]        = forced_lanes[l];
      lane_recent[l]  = '1;
      hold[l]         = 1'b0;
    end
    for (int d = 0; d < DOMAINS; d++) domain_recent[d] = '1;
  endfunction

  // gap schedule of the base model through the forcing lanes, kept to at least
  // RATE_WORDS valid words in any RATE_SPAN cycles on every lane
  function void drive_forced(longint cycle, bit record,
                             output logic [LANES-1:0][31:0] data,
                             output logic [LANES-1:0] valid);
    bit common[DOMAINS];
    bit lane_valid;
    for (int d = 0; d < DOMAINS; d++) begin
      common[d] = ($urandom_range(99) < domain_rate[d]) ||
                  ($countones(domain_recent[d]) < RATE_WORDS);
      domain_recent[d] = {domain_recent[d][RATE_SPAN-3:0], common[d]};
    end
    for (int l = 0; l < LANES; l++) begin
      int unsigned d = lane_domain[l];
      int unsigned jitter = lane_jitter[l] ? domain_jitter[d] : 0;
      bit starved = $countones(lane_recent[l]) < RATE_WORDS;
      if (common[d]) begin
        if (!lane_behind[l] && !starved && jitter != 0 && $urandom_range(99) < jitter) begin
          lane_behind[l] = 1'b1;
          lane_valid     = 1'b0;
        end else begin
          lane_valid = 1'b1;
        end
      end else begin
        if (lane_behind[l] && (starved || $urandom_range(99) < 50)) begin
          lane_behind[l] = 1'b0;
          lane_valid     = 1'b1;
        end else begin
          lane_valid = 1'b0;
        end
      end

      data[l] = $urandom();
      if (lane_valid && hold[l]) begin
        lane_behind[l] = 1'b1;
        lane_valid     = 1'b0;
      end
      if (lane_valid && lanes[l].stopped) begin
        lanes[l].discard();
        lane_valid = 1'b0;
      end else if (lane_valid) begin
        data[l] = forced_lanes[l].deliver_forced(cycle, record);
      end
      valid[l] = lane_valid;
      lane_recent[l] = {lane_recent[l][RATE_SPAN-3:0], lane_valid};
    end
  endfunction

  function longint tx_front(int unsigned first, int unsigned count);
    longint front = 0;
    for (int unsigned l = first; l < first + count; l++) begin
      if (lanes[l].tx_position() > front) front = lanes[l].tx_position();
    end
    return front;
  endfunction

  // tx UI, ahead of every lane of the range, at aligned offset `offset` for byte
  // phase `phase`, with no marker UI within `guard` UI of [start, start+span)
  function longint future_ui(int unsigned first, int unsigned count, int unsigned phase,
                             int unsigned offset, longint ahead, longint lead, longint span);
    longint marker_start = lanes[first].marker_start;
    longint ui = tx_front(first, count) + ahead;
    forever begin
      longint position = ((longint'(phase) + ui - marker_start) % 32 + 32) % 32;
      bit clear = 1'b1;
      int unsigned k;
      if (position != offset) begin
        ui++;
        continue;
      end
      for (longint i = ui - lead - 8; i < ui + span + 8; i++) begin
        if (lanes[first].is_marker_ui(i, k)) clear = 1'b0;
      end
      if (clear) return ui;
      ui += 32;
    end
  endfunction

  function void force_range(int unsigned first, int unsigned count, longint ui, bit [63:0] bits,
                            int unsigned length);
    for (int unsigned l = first; l < first + count; l++) forced_lanes[l].force_bits(ui, bits, length);
  endfunction

endclass

`endif
