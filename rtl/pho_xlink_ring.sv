module pho_xlink_ring
  import pho_pkg::*;
#(
    parameter int unsigned SLOTS     = LINK_SLOTS,
    parameter int unsigned TIME_W    = LINK_TIME_W,
    parameter int unsigned LATENCY_W = LINK_LATENCY_W,
    parameter int unsigned COUNT_W   = LINK_DROP_COUNT_W,
    parameter int unsigned SLOT_W    = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // settings and commands of this link
    input logic                 regs_ring_enable,
    input logic [LATENCY_W-1:0] regs_ring_latency,
    input logic                 regs_ring_clear_ages,
    input logic                 regs_ring_clear_drops,

    // link time after the coming edge, counted or loaded, and the slot read for it
    input logic [TIME_W-1:0] sync_ring_time_count,
    input logic [TIME_W-1:0] sync_ring_time_load,
    input logic              sync_ring_time_loads,
    input logic              sync_ring_synced_next,
    input logic              sync_ring_load_clear,
    input logic [SLOT_W-1:0] sync_ring_release_slot,

    // message pins
    input logic                    peer_ring_valid,
    input logic [NUM_TRIG_OUT-1:0] peer_ring_mask,
    input logic [      TIME_W-1:0] peer_ring_tag,

    // release and status
    output logic [NUM_TRIG_OUT-1:0] ring_io_release_s0,
    output logic                    ring_regs_drop_event,
    output logic [     COUNT_W-1:0] ring_regs_drop_count,
    output logic                    ring_regs_age_seen,
    output logic [      TIME_W-1:0] ring_regs_min_age,
    output logic [      TIME_W-1:0] ring_regs_max_age
);

  localparam int unsigned SUM_W = $clog2(SLOTS + 2);
  localparam int unsigned TOTAL_W = COUNT_W + 1;

  logic [ TIME_W-1:0]                   age_count;
  logic [ TIME_W-1:0]                   age_load;
  logic [ TIME_W-1:0]                   message_age;
  logic [ TIME_W-1:0]                   on_time_limit;
  logic                                 message_on_time;
  logic                                 message_taken;
  logic                                 message_judged;
  logic                                 message_write;
  logic                                 message_drop;
  logic [ SLOT_W-1:0]                   write_slot;
  logic                                 ring_clear;

  logic [  SLOTS-1:0]                   occupied_q;
  logic [  SLOTS-1:0][NUM_TRIG_OUT-1:0] mask_q;

  logic                                 message_drop_q;
  logic                                 cleared_valid_q;
  logic [  SLOTS-1:0]                   cleared_slots_q;
  logic [  SUM_W-1:0]                   cleared_count;
  logic [  SUM_W-1:0]                   drop_sum;
  logic [  SUM_W-1:0]                   drop_sum_q;
  logic [TOTAL_W-1:0]                   drop_total;

  logic                                 age_valid_q;
  logic [ TIME_W-1:0]                   age_q;

  // Both ages are formed ahead of the load decision, which only selects one. This keeps the sync
  // logic off the subtract, which the message pins reach late.
  assign on_time_limit = TIME_W'(regs_ring_latency) - TIME_W'(LINK_RELEASE_CYCLES);
  assign age_count = sync_ring_time_count - peer_ring_tag;
  assign age_load = sync_ring_time_load - peer_ring_tag;
  assign message_age = sync_ring_time_loads ? age_load : age_count;
  assign message_on_time = sync_ring_time_loads ? (age_load <= on_time_limit)
                                                : (age_count <= on_time_limit);
  assign message_taken = peer_ring_valid && regs_ring_enable;
  assign message_judged = message_taken && sync_ring_synced_next;
  assign message_write = message_judged && message_on_time;
  assign message_drop = message_taken && !message_write;
  assign write_slot = SLOT_W'(peer_ring_tag) + SLOT_W'(regs_ring_latency);
  assign ring_clear = sync_ring_load_clear || !regs_ring_enable;

  // release ring, one slot per release cycle
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic slot_keep;
    logic slot_write;

    assign slot_keep = occupied_q[slot] && !ring_clear && (sync_ring_release_slot != SLOT_W'(slot));
    assign slot_write = message_write && (write_slot == SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupied_q[slot] <= 1'b0;
      end else begin
        occupied_q[slot] <= slot_keep || slot_write;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_write) begin
        mask_q[slot] <= slot_keep ? (mask_q[slot] | peer_ring_mask) : peer_ring_mask;
      end
    end
  end

  // release of the slot read in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_io_release_s0 <= '0;
    end else if (occupied_q[sync_ring_release_slot] && !ring_clear) begin
      ring_io_release_s0 <= mask_q[sync_ring_release_slot];
    end else begin
      ring_io_release_s0 <= '0;
    end
  end

  // drops, the slots cleared by a load counted one stage later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_drop_q  <= 1'b0;
      cleared_valid_q <= 1'b0;
    end else begin
      message_drop_q  <= message_drop;
      cleared_valid_q <= sync_ring_load_clear && regs_ring_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (sync_ring_load_clear) begin
      cleared_slots_q <= occupied_q;
    end
  end

  always_comb begin
    cleared_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      cleared_count = cleared_count + SUM_W'(cleared_slots_q[slot]);
    end
  end

  assign drop_sum = (cleared_valid_q ? cleared_count : '0) + SUM_W'(message_drop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_sum_q           <= '0;
      ring_regs_drop_event <= 1'b0;
    end else begin
      drop_sum_q           <= drop_sum;
      ring_regs_drop_event <= (drop_sum != '0);
    end
  end

  // saturating drop count
  assign drop_total = TOTAL_W'(ring_regs_drop_count) + TOTAL_W'(drop_sum_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_regs_drop_count <= '0;
    end else if (regs_ring_clear_drops) begin
      ring_regs_drop_count <= COUNT_W'(drop_sum_q);
    end else if (drop_sum_q != '0) begin
      ring_regs_drop_count <= drop_total[COUNT_W] ? '1 : drop_total[COUNT_W-1:0];
    end
  end

  // smallest and largest age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_valid_q <= 1'b0;
    end else begin
      age_valid_q <= message_judged;
    end
  end

  always_ff @(posedge clk) begin
    if (message_judged) begin
      age_q <= message_age;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_regs_age_seen <= 1'b0;
      ring_regs_min_age  <= '0;
      ring_regs_max_age  <= '0;
    end else if (regs_ring_clear_ages) begin
      ring_regs_age_seen <= age_valid_q;
      ring_regs_min_age  <= age_valid_q ? age_q : '0;
      ring_regs_max_age  <= age_valid_q ? age_q : '0;
    end else if (age_valid_q) begin
      ring_regs_age_seen <= 1'b1;
      if (!ring_regs_age_seen || (age_q < ring_regs_min_age)) begin
        ring_regs_min_age <= age_q;
      end
      if (!ring_regs_age_seen || (age_q > ring_regs_max_age)) begin
        ring_regs_max_age <= age_q;
      end
    end
  end

endmodule
