`ifndef PHO_PHY_LANE_SVH
`define PHO_PHY_LANE_SVH

// one receive lane, from the transmitted bits to the words on the PHY pins
class pho_phy_lane;

  int unsigned index;

  // lane setup
  int unsigned skew_ui;
  bit          invert;
  bit          msb_first;
  bit          stopped;
  bit          keep_tx_index;

  // marker insertion at the transmitter
  bit [63:0]   marker;
  int unsigned marker_len;
  int unsigned marker_period;
  longint      marker_start;
  int unsigned marker_count;

  // PRBS source from tx UI prbs_start on, and bit errors at chosen tx UIs
  bit          prbs_on;
  int unsigned prbs_polynomial;
  bit          prbs_invert;
  longint      prbs_start;
  bit          flip[longint];

  // constant source from tx UI constant_start on, in place of the sequence
  bit          constant_on;
  bit          constant_value;
  longint      constant_start;

  // record since the last restart, one entry per delivered word
  bit [31:0]   word_data[$];
  longint      word_cycle[$];
  longint      word_tx_first[$];
  longint      bit_tx[$];
  bit [1:0]    word_pins[$];

  protected longint tx_count;
  protected longint rx_count;
  protected longint fill_count;
  protected bit     tx_last;
  protected longint tx_last_index;
  protected int     pending_slip;
  protected bit [31:0]   random_word;
  protected int unsigned random_left;
  protected bit [63:0]   prbs_history;

  function new(int unsigned index);
    this.index         = index;
    this.skew_ui       = 0;
    this.invert        = 1'b0;
    this.msb_first     = 1'b0;
    this.stopped       = 1'b0;
    this.keep_tx_index = 1'b0;
    this.marker        = '0;
    this.marker_len    = 64;
    this.marker_period = 0;
    this.marker_start  = 0;
    this.marker_count  = 0;
    this.prbs_on       = 1'b0;
    this.prbs_polynomial = 0;
    this.prbs_invert   = 1'b0;
    this.prbs_start    = 0;
    this.prbs_history  = '1;
    this.constant_on   = 1'b0;
    this.constant_value = 1'b0;
    this.constant_start = 0;
    this.tx_count      = 0;
    this.rx_count      = 0;
    this.fill_count    = 0;
    this.tx_last       = 1'b0;
    this.tx_last_index = -1;
    this.pending_slip  = 0;
    this.random_left   = 0;
  endfunction

  protected function bit random_bit();
    if (random_left == 0) begin
      random_word = $urandom();
      random_left = 32;
    end
    random_bit  = random_word[0];
    random_word = random_word >> 1;
    random_left--;
  endfunction

  // tx bit i is marker bit (i - start) mod period inside an instance
  function bit is_marker_ui(longint i, output int unsigned k);
    longint rel;
    k = 0;
    if (marker_period == 0 || i < marker_start) return 1'b0;
    if (marker_count != 0 && (i - marker_start) / (longint'(marker_period) * 32) >= marker_count) return 1'b0;
    rel = (i - marker_start) % (longint'(marker_period) * 32);
    if (rel >= marker_len) return 1'b0;
    k = rel;
    return 1'b1;
  endfunction

  // x^n + x^m + 1 by polynomial code, PRBS7 to PRBS31
  static function void prbs_taps(int unsigned polynomial, output int unsigned n, output int unsigned m);
    case (polynomial)
      0: begin n = 7;  m = 6;  end
      1: begin n = 9;  m = 5;  end
      2: begin n = 11; m = 9;  end
      3: begin n = 15; m = 14; end
      4: begin n = 23; m = 18; end
      default: begin n = 31; m = 28; end
    endcase
  endfunction

  // the sequence restarts from all ones at tx UI start; the marker takes its UIs without
  // stopping the sequence
  function void set_prbs(int unsigned polynomial, bit invert, longint start);
    prbs_on         = 1'b1;
    constant_on     = 1'b0;
    prbs_polynomial = polynomial;
    prbs_invert     = invert;
    prbs_start      = start;
    prbs_history    = '1;
  endfunction

  // every bit from tx UI start on is `value`, markers and bit errors aside
  function void set_constant(bit value, longint start);
    prbs_on        = 1'b0;
    constant_on    = 1'b1;
    constant_value = value;
    constant_start = start;
  endfunction

  function void error_at(longint tx_index);
    flip[tx_index] = 1'b1;
  endfunction

  protected function bit prbs_bit();
    int unsigned n;
    int unsigned m;
    bit b;
    prbs_taps(prbs_polynomial, n, m);
    b = prbs_history[n-1] ^ prbs_history[m-1];
    prbs_history = {prbs_history[62:0], b};
    return b ^ prbs_invert;
  endfunction

  protected function bit tx_bit();
    int unsigned k;
    bit b;
    bit sequence_bit = 1'b0;
    bit sequence_active = prbs_on && tx_count >= prbs_start;
    bit constant_active = constant_on && tx_count >= constant_start;
    if (sequence_active) sequence_bit = prbs_bit();
    if (is_marker_ui(tx_count, k)) b = marker[k];
    else if (sequence_active) b = sequence_bit;
    else if (constant_active) b = constant_value;
    else b = random_bit();
    if (flip.exists(tx_count)) b = !b;
    tx_last       = b;
    tx_last_index = tx_count;
    tx_count++;
    return b;
  endfunction

  // drop (repeat_bit=0) or repeat (repeat_bit=1) one bit at the next rx bit
  function void slip(bit repeat_bit);
    pending_slip = repeat_bit ? -1 : 1;
  endfunction

  // fill bits are counted and never taken back, so the lane keeps the largest skew it was given
  protected function bit rx_bit(output longint tx_index);
    bit b;
    rx_count++;
    if (fill_count < skew_ui) begin
      fill_count++;
      tx_index = -1;
      return random_bit();
    end
    if (pending_slip == -1 && tx_last_index >= 0) begin
      pending_slip = 0;
      tx_index = tx_last_index;
      return tx_last;
    end
    if (pending_slip == 1) begin
      pending_slip = 0;
      void'(tx_bit());
    end
    b = tx_bit();
    tx_index = tx_last_index;
    return b;
  endfunction

  // next word of the stream, bit 0 first in time
  function bit [31:0] next_word(output longint tx_first, ref longint tx_index[32]);
    bit [31:0] data;
    for (int k = 0; k < 32; k++) begin
      data[k] = rx_bit(tx_index[k]);
    end
    tx_first = tx_index[0];
    return data;
  endfunction

  function bit [31:0] to_pins(bit [31:0] data);
    bit [31:0] pins;
    for (int k = 0; k < 32; k++) begin
      pins[msb_first ? 31 - k : k] = data[k];
    end
    if (invert) pins = ~pins;
    return pins;
  endfunction

  // the gearbox moves one word: kept in the record if the ingress samples it
  function bit [31:0] deliver(longint cycle, bit record);
    bit [31:0] data;
    longint tx_first;
    longint tx_index[32];
    data = next_word(tx_first, tx_index);
    if (record) begin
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

  // a word lost while the lane is stopped
  function void discard();
    longint tx_first;
    longint tx_index[32];
    void'(next_word(tx_first, tx_index));
  endfunction

  function longint tx_position();
    return tx_count;
  endfunction

  // UI by which the next received bit trails its transmission, slips included
  function longint lag_ui();
    return rx_count - tx_count;
  endfunction

  virtual function void restart_record();
    word_data.delete();
    word_cycle.delete();
    word_tx_first.delete();
    word_pins.delete();
    bit_tx.delete();
  endfunction

  function int unsigned words();
    return word_data.size();
  endfunction

  // received bit r since the last restart, after normalization
  function bit rx_data_bit(longint r);
    bit [31:0] w;
    int index;
    int unsigned position;
    index    = r >> 5;
    position = r & 31;
    w = word_data[index];
    return w[position];
  endfunction

  function longint rx_tx_index(longint r);
    int index;
    if (!keep_tx_index) return -2;
    index = r;
    return bit_tx[index];
  endfunction

endclass

// lanes of one gap domain share a valid pattern and each may lag it by one
// word, which keeps two lanes within two words of each other over any interval
class pho_phy;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned DOMAINS = LANES;

  pho_phy_lane lanes[LANES];

  int unsigned lane_domain[LANES];
  int unsigned domain_rate[DOMAINS];
  int unsigned domain_jitter[DOMAINS];
  bit          lane_jitter[LANES];
  bit          lane_behind[LANES];

  function new();
    for (int l = 0; l < LANES; l++) begin
      lanes[l]       = new(l);
      lane_domain[l] = l;
      lane_jitter[l] = 1'b1;
      lane_behind[l] = 1'b0;
    end
    for (int d = 0; d < DOMAINS; d++) begin
      domain_rate[d]   = 100;
      domain_jitter[d] = 0;
    end
  endfunction

  // marker setup of a range of lanes, identical UI on every lane
  function void set_marker(int unsigned first, int unsigned count, bit [63:0] marker,
                           int unsigned len, int unsigned period, longint start);
    for (int l = first; l < first + count; l++) begin
      lanes[l].marker        = marker;
      lanes[l].marker_len    = len;
      lanes[l].marker_period = period;
      lanes[l].marker_start  = start;
    end
  endfunction

  function void set_domain(int unsigned first, int unsigned count, int unsigned domain,
                           int unsigned rate, int unsigned jitter);
    for (int l = first; l < first + count; l++) lane_domain[l] = domain;
    domain_rate[domain]   = rate;
    domain_jitter[domain] = jitter;
  endfunction

  function void restart_record();
    for (int l = 0; l < LANES; l++) lanes[l].restart_record();
  endfunction

  // words for the edge numbered cycle
  function void drive(longint cycle, bit record,
                      output logic [LANES-1:0][31:0] data,
                      output logic [LANES-1:0] valid);
    bit common[DOMAINS];
    bit lane_valid;
    for (int d = 0; d < DOMAINS; d++) begin
      common[d] = ($urandom_range(99) < domain_rate[d]);
    end
    for (int l = 0; l < LANES; l++) begin
      int unsigned d = lane_domain[l];
      int unsigned jitter = lane_jitter[l] ? domain_jitter[d] : 0;
      if (common[d]) begin
        if (!lane_behind[l] && jitter != 0 && $urandom_range(99) < jitter) begin
          lane_behind[l] = 1'b1;
          lane_valid     = 1'b0;
        end else begin
          lane_valid = 1'b1;
        end
      end else begin
        if (lane_behind[l] && $urandom_range(99) < 50) begin
          lane_behind[l] = 1'b0;
          lane_valid     = 1'b1;
        end else begin
          lane_valid = 1'b0;
        end
      end

      data[l] = $urandom();
      if (lane_valid && lanes[l].stopped) begin
        lanes[l].discard();
        lane_valid = 1'b0;
      end else if (lane_valid) begin
        data[l] = lanes[l].deliver(cycle, record);
      end
      valid[l] = lane_valid;
    end
  endfunction

endclass

`endif
