module pho_xlink_ring_formal
  import pho_pkg::*;
#(
    parameter int unsigned SLOTS      = 16,
    parameter int unsigned TIME_W     = 5,
    parameter int unsigned LATENCY_W  = 4,
    parameter int unsigned COUNT_W    = 3,
    parameter bit          INVARIANTS = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    regs_ring_enable,
    input logic [   LATENCY_W-1:0] regs_ring_latency,
    input logic                    regs_ring_clear_ages,
    input logic                    regs_ring_clear_drops,
    input logic                    time_loads,
    input logic [      TIME_W-1:0] time_load,
    input logic                    synced_next,
    input logic                    peer_ring_valid,
    input logic [NUM_TRIG_OUT-1:0] peer_ring_mask,
    input logic [      TIME_W-1:0] peer_ring_tag,
    input logic                    watch
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned TIMES = 1 << TIME_W;

  logic [      TIME_W-1:0] time_q;
  logic [      TIME_W-1:0] time_count;
  logic [      TIME_W-1:0] time_next;
  logic                    load_clear;

  logic [NUM_TRIG_OUT-1:0] ring_io_release_s0;
  logic                    ring_regs_drop_event;
  logic [     COUNT_W-1:0] ring_regs_drop_count;
  logic                    ring_regs_age_seen;
  logic [      TIME_W-1:0] ring_regs_min_age;
  logic [      TIME_W-1:0] ring_regs_max_age;

  // link time as the sync logic moves it: a step of one, or a load of any value
  assign time_count = time_q + 1'b1;
  assign time_next  = time_loads ? time_load : time_count;
  assign load_clear = time_loads && (time_load != time_count);

  pho_xlink_ring #(
      .SLOTS    (SLOTS),
      .TIME_W   (TIME_W),
      .LATENCY_W(LATENCY_W),
      .COUNT_W  (COUNT_W)
  ) u_ring (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_ring_enable      (regs_ring_enable),
      .regs_ring_latency     (regs_ring_latency),
      .regs_ring_clear_ages  (regs_ring_clear_ages),
      .regs_ring_clear_drops (regs_ring_clear_drops),
      .sync_ring_time_count  (time_count),
      .sync_ring_time_load   (time_load),
      .sync_ring_time_loads  (time_loads),
      .sync_ring_synced_next (synced_next),
      .sync_ring_load_clear  (load_clear),
      .sync_ring_release_slot(SLOT_W'(time_count)),
      .peer_ring_valid       (peer_ring_valid),
      .peer_ring_mask        (peer_ring_mask),
      .peer_ring_tag         (peer_ring_tag),
      .ring_io_release_s0    (ring_io_release_s0),
      .ring_regs_drop_event  (ring_regs_drop_event),
      .ring_regs_drop_count  (ring_regs_drop_count),
      .ring_regs_age_seen    (ring_regs_age_seen),
      .ring_regs_min_age     (ring_regs_min_age),
      .ring_regs_max_age     (ring_regs_max_age)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // the register file keeps L within 2 to 2^LATENCY_W - 1 and changes it only after the link has
  // been disabled for two cycles, which any register transfer takes
  logic                 enable_q;
  logic                 enable_before_q;
  logic [LATENCY_W-1:0] latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q          <= '0;
      enable_q        <= 1'b0;
      enable_before_q <= 1'b0;
      latency_q       <= '1;
    end else begin
      time_q          <= time_next;
      enable_q        <= regs_ring_enable;
      enable_before_q <= enable_q;
      latency_q       <= regs_ring_latency;
    end
  end

  always_comb begin
    assume (32'(regs_ring_latency) >= LINK_RELEASE_CYCLES + 1);
    if (started_q && (regs_ring_latency != latency_q)) begin
      assume (!enable_q && !enable_before_q);
    end
  end

  // an on-time message of an enabled link of a synced receiver, judged on the time after the edge
  logic [TIME_W-1:0] age;
  logic              taken;
  logic              written;
  logic [TIME_W-1:0] release_time;
  logic              cleared;

  assign age = time_next - peer_ring_tag;
  assign taken = peer_ring_valid && regs_ring_enable;
  assign written = taken && synced_next
                 && (32'(age) + LINK_RELEASE_CYCLES <= 32'(regs_ring_latency));
  assign release_time = peer_ring_tag + TIME_W'(regs_ring_latency);
  assign cleared = load_clear || !regs_ring_enable;

  // Mask bit 0 is carried by at most one message of the whole run, the watched one, so bit 0 of
  // the release shows where that message went. The other bits are left free.
  logic              watched_q;
  logic              pending_q;
  logic [TIME_W-1:0] due_q;
  logic              expected_q;
  logic              start;

  assign start = watch && !watched_q && peer_ring_valid && peer_ring_mask[0];

  always_comb begin
    if (peer_ring_valid && peer_ring_mask[0]) assume (start);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_q  <= 1'b0;
      pending_q  <= 1'b0;
      due_q      <= '0;
      expected_q <= 1'b0;
    end else begin
      expected_q <= pending_q && !cleared && (time_count == due_q);
      if (pending_q && (cleared || (time_count == due_q))) begin
        pending_q <= 1'b0;
      end
      if (start) begin
        watched_q <= 1'b1;
        pending_q <= written;
        due_q     <= release_time;
      end
    end
  end

  // released once, in the cycle whose link time is tag + L, and a late or dropped one never
  always_comb begin
    if (rst_n && started_q) begin
      a_release_once_on_time : assert (ring_io_release_s0[0] == expected_q);
    end
  end

  // the pending release times of a reference table over the whole link time, for the induction
  logic [TIMES-1:0] table_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else begin
      logic [TIMES-1:0] table_next;
      table_next = cleared ? '0 : table_q & ~(TIMES'(1) << time_count);
      if (written) table_next[release_time] = 1'b1;
      table_q <= table_next;
    end
  end

  if (INVARIANTS) begin : g_invariants
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      logic held;
      always_comb begin
        held = 1'b0;
        for (int t = 0; t < TIMES; t++) begin
          if (SLOT_W'(t) == SLOT_W'(slot)) held = held | table_q[t];
        end
      end

      always_comb begin
        if (rst_n && started_q) begin
          a_slot_matches_table : assert (u_ring.occupied_q[slot] == held);
          a_bit0_only_watched :
          assert (!(u_ring.occupied_q[slot] && u_ring.mask_q[slot][0])
                  || (pending_q && (SLOT_W'(due_q) == SLOT_W'(slot))));
        end
      end
    end

    for (genvar t = 0; t < TIMES; t++) begin : g_time
      always_comb begin
        if (rst_n && started_q && table_q[t]) begin
          a_table_window : assert (32'(TIME_W'(t - 32'(time_q) - 1)) < 32'(latency_q));
        end
      end
    end

    always_comb begin
      if (rst_n && started_q) begin
        a_pending_watched : assert (!pending_q || watched_q);
        if (pending_q) begin
          a_watched_held :
          assert (table_q[due_q] && u_ring.occupied_q[SLOT_W'(due_q)]
                  && u_ring.mask_q[SLOT_W'(due_q)][0]);
        end
      end
    end
  end

endmodule
