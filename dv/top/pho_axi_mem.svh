`ifndef PHO_AXI_MEM_SVH
`define PHO_AXI_MEM_SVH

// step() takes the master's outputs as sampled at one rising edge, and the
// ready and response outputs it leaves must be driven for the next cycle.
class pho_axi_mem;

  localparam int unsigned BEAT_BYTES = 16;
  localparam longint unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_OUTSTANDING = 32;
  localparam int unsigned RESPONSE_CYCLES = 288;
  localparam int unsigned MESSAGES = 20;

  localparam logic [3:0] STRAY_ID = 4'd5;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
    longint          aw_edge;
    longint          first_edge;
    longint          last_edge;
    longint          b_edge;
    logic [1:0]      resp;
  } burst_t;

  // settings
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned response_cycles;
  int unsigned response_spread;
  logic [1:0]  error_resp[int unsigned];

  // contents and write counts, by beat address
  logic [127:0] beat_data[longint unsigned];
  int unsigned  beat_writes[longint unsigned];

  // bursts since the last clear, in address handshake order
  burst_t      bursts[$];
  int unsigned data_next;
  int unsigned beat_next;
  int unsigned resp_next;
  longint      due[$];
  int unsigned outstanding;
  int unsigned peak_outstanding;
  int unsigned error_responses;
  int unsigned stray_pending;
  int unsigned strays_given;
  protected bit stray_presented;

  // drain rate, counted from the first address handshake
  longint          first_aw_edge;
  longint          last_b_edge;
  longint unsigned ready_cycles;
  longint unsigned accepted_beats;
  longint unsigned window_ready;
  longint unsigned window_beats;

  // channel state at the last edge, for the stability rules
  protected bit          aw_waiting;
  protected longint unsigned aw_last_addr;
  protected int unsigned aw_last_len;
  protected bit          w_waiting;
  protected logic [127:0] w_last_data;
  protected bit          w_last_last;

  int unsigned violations;
  string       messages[$];

  // outputs for the next cycle
  bit         awready;
  bit         wready;
  bit         bvalid;
  logic [3:0] bid;
  logic [1:0] bresp;

  function new();
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    response_cycles  = RESPONSE_CYCLES;
    response_spread  = 0;
    violations       = 0;
    clear();
  endfunction

  // bus state, as a reset of the memory side leaves it
  function void reset();
    bursts.delete();
    due.delete();
    data_next   = 0;
    beat_next   = 0;
    resp_next   = 0;
    outstanding = 0;
    aw_waiting  = 1'b0;
    w_waiting   = 1'b0;
    awready     = 1'b0;
    wready      = 1'b0;
    bvalid      = 1'b0;
    bid         = '0;
    bresp       = RESP_OKAY;
    stray_pending   = 0;
    stray_presented = 1'b0;
  endfunction

  // contents, burst log and figures, for the next drain
  function void clear();
    reset();
    beat_data.delete();
    beat_writes.delete();
    error_resp.delete();
    peak_outstanding = 0;
    error_responses  = 0;
    strays_given     = 0;
    first_aw_edge    = -1;
    last_b_edge      = -1;
    ready_cycles     = 0;
    accepted_beats   = 0;
    window_ready     = 0;
    window_beats     = 0;
  endfunction

  protected function void violation(longint t, string message);
    violations++;
    if (messages.size() < MESSAGES) messages.push_back($sformatf("%0d: %s", t, message));
    $error("axi memory at edge %0d: %s", t, message);
  endfunction

  function bit done(int unsigned expected_bursts);
    return bursts.size() >= expected_bursts && resp_next >= expected_bursts;
  endfunction

  function void step(longint t, bit awvalid, logic [3:0] awid, logic [63:0] awaddr, logic [7:0] awlen,
                     logic [2:0] awsize, logic [1:0] awburst, bit awlock, logic [3:0] awcache,
                     logic [2:0] awprot, bit wvalid, logic [127:0] wdata, logic [15:0] wstrb,
                     bit wlast, bit bready);
    // address channel
    if (aw_waiting && (!awvalid || awaddr != aw_last_addr || awlen != aw_last_len)) begin
      violation(t, "awvalid dropped or the address changed before its handshake");
    end
    if (awvalid && awready) begin
      burst_t burst;
      burst.addr       = awaddr;
      burst.len        = awlen;
      burst.id         = awid;
      burst.aw_edge    = t;
      burst.first_edge = -1;
      burst.last_edge  = -1;
      burst.b_edge     = -1;
      burst.resp       = RESP_OKAY;
      if (error_resp.exists(bursts.size())) burst.resp = error_resp[bursts.size()];
      if (awid != 0 || awsize != 3'd4 || awburst != 2'd1 || awlock || awcache != 4'b0011 || awprot != 0) begin
        violation(t, $sformatf("burst %0d: id %0d size %0d burst %0d lock %0b cache %04b prot %03b",
                               bursts.size(), awid, awsize, awburst, awlock, awcache, awprot));
      end
      if (awaddr % BEAT_BYTES != 0) violation(t, $sformatf("burst address %0h not beat aligned", awaddr));
      if (awaddr % PAGE_BYTES + BEAT_BYTES * (longint'(awlen) + 1) > PAGE_BYTES) begin
        violation(t, $sformatf("burst at %0h of %0d beats crosses 4 KB", awaddr, awlen + 1));
      end
      bursts.push_back(burst);
      outstanding++;
      if (outstanding > peak_outstanding) peak_outstanding = outstanding;
      if (outstanding > MAX_OUTSTANDING) violation(t, $sformatf("%0d bursts outstanding", outstanding));
      if (first_aw_edge < 0) first_aw_edge = t;
    end
    aw_waiting   = awvalid && !awready;
    aw_last_addr = awaddr;
    aw_last_len  = awlen;

    // write data; a beat may come with its burst's address handshake but not before it
    if (first_aw_edge >= 0 && wready) ready_cycles++;
    if (w_waiting && (!wvalid || wdata != w_last_data || wlast != w_last_last)) begin
      violation(t, "wvalid dropped or the beat changed before its handshake");
    end
    if (wvalid && data_next >= bursts.size()) begin
      violation(t, $sformatf("beat presented before the address handshake of burst %0d", data_next));
    end
    if (wvalid && wready && data_next < bursts.size()) begin
      longint unsigned addr = bursts[data_next].addr + BEAT_BYTES * beat_next;
      if (wstrb != '1) violation(t, $sformatf("burst %0d beat %0d strobes %04h", data_next, beat_next, wstrb));
      if (wlast != (beat_next == bursts[data_next].len)) begin
        violation(t, $sformatf("burst %0d beat %0d of %0d: wlast %0b", data_next, beat_next,
                               bursts[data_next].len + 1, wlast));
      end
      beat_data[addr] = wdata;
      if (beat_writes.exists(addr)) beat_writes[addr]++;
      else beat_writes[addr] = 1;
      accepted_beats++;
      if (beat_next == 0) bursts[data_next].first_edge = t;
      if (beat_next == bursts[data_next].len) begin
        longint when = t + response_cycles + $urandom_range(response_spread);
        if (due.size() != 0 && when <= due[$]) when = due[$] + 1;
        bursts[data_next].last_edge = t;
        due.push_back(when);
        data_next++;
        beat_next = 0;
      end else begin
        beat_next++;
      end
    end
    w_waiting   = wvalid && !wready;
    w_last_data = wdata;
    w_last_last = wlast;

    // responses, in order; a stray one belongs to no burst
    if (bvalid && bready && stray_presented) begin
      strays_given++;
      stray_presented = 1'b0;
      bvalid          = 1'b0;
    end else if (bvalid && bready) begin
      bursts[resp_next].b_edge = t;
      if (bresp != RESP_OKAY) error_responses++;
      resp_next++;
      outstanding--;
      last_b_edge  = t;
      window_ready = ready_cycles;
      window_beats = accepted_beats;
      bvalid       = 1'b0;
      void'(due.pop_front());
    end
    if (!bvalid && due.size() != 0 && due[0] <= t) begin
      bvalid = 1'b1;
      bid    = 4'(bursts[resp_next].id);
      bresp  = bursts[resp_next].resp;
    end else if (!bvalid && stray_pending != 0) begin
      stray_pending--;
      stray_presented = 1'b1;
      bvalid          = 1'b1;
      bid             = STRAY_ID;
      bresp           = RESP_SLVERR;
    end

    awready = $urandom_range(99) < aw_ready_percent;
    wready  = $urandom_range(99) < w_ready_percent;
  endfunction

endclass

`endif
