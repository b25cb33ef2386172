`ifndef PHO_REF_XLINK_SVH
`define PHO_REF_XLINK_SVH

// One instance's cross-trigger link, one rising clock edge per step(). The settings members are
// the values held after the previous edge, so a register write that completes at edge W is given
// to write() after step(W) and acts from step(W + 1), and reset() stands for edge R.
class pho_ref_xlink;

  localparam int unsigned TIME_W = 8;
  localparam int unsigned TIMES = 1 << TIME_W;
  localparam int unsigned SLOTS = 64;
  localparam int unsigned LINKS = 4;
  localparam int unsigned OUTPUTS = 4;
  localparam int unsigned RELEASE_CYCLES = 1;
  localparam int unsigned LATENCY_MIN = RELEASE_CYCLES + 1;
  localparam int unsigned LATENCY_MAX = SLOTS - 1;
  localparam int unsigned LATENCY_RESET = LATENCY_MAX;
  localparam int unsigned DROP_COUNT_MAX = (1 << 16) - 1;

  // register map of the link block
  localparam logic [15:0] REG_BASE = 16'h8000;
  localparam int unsigned REG_SYNC = 'h00;
  localparam int unsigned REG_LATENCY = 'h04;
  localparam int unsigned REG_RX_ENABLE = 'h08;
  localparam int unsigned REG_STATUS = 'h0C;
  localparam int unsigned REG_EVENTS = 'h10;
  localparam int unsigned REG_COMMAND = 'h14;
  localparam int unsigned REG_DROP_COUNT = 'h20;
  localparam int unsigned REG_AGES = 'h30;
  localparam int unsigned IRQ_SYNC_ERROR = 18;
  localparam int unsigned IRQ_LINK_DROP = 19;

  typedef enum int {
    DROP_LATE,
    DROP_UNSYNCED,
    DROP_CLEARED
  } drop_cause_e;
  localparam int unsigned CAUSES = 3;

  typedef struct packed {
    logic               valid;
    logic [OUTPUTS-1:0] mask;
    logic [TIME_W-1:0]  tag;
  } message_t;

  typedef message_t links_t[LINKS];
  typedef logic [OUTPUTS-1:0] masks_t[LINKS];

  // what happened to the message of one link at the last edge
  typedef enum int {
    RX_NONE,
    RX_IGNORED,
    RX_ON_TIME,
    RX_LATE,
    RX_UNSYNCED
  } verdict_e;

  // settings held after the last edge
  bit              sync_enable;
  bit              continuous;
  bit [TIME_W-1:0] sync_load;
  bit [ LINKS-1:0] rx_enable;
  int unsigned     latency;

  // link time and sync
  bit [TIME_W-1:0] link_time;
  bit              synced;
  bit [TIME_W-1:0] pulse_time;
  bit              sync_error;
  protected bit    sample_last;
  protected bit    rise_pending;
  protected bit    sync_error_pending;

  // Receive rings, with the number of messages merged into each slot. A slot that holds only
  // messages with a mask of 0 is occupied too, because such a message is judged like any other.
  protected bit [OUTPUTS-1:0] ring_mask    [LINKS][SLOTS];
  protected int unsigned      ring_messages[LINKS][SLOTS];

  // per-link status as the registers show it after the last edge
  int unsigned     drop_count[LINKS];
  bit              drop_flag [LINKS];
  bit [TIME_W-1:0] min_age   [LINKS];
  bit [TIME_W-1:0] max_age   [LINKS];
  bit              age_seen  [LINKS];

  // drops of the last two edges and the age of the last edge, not yet in the status
  protected int unsigned     drops_last    [LINKS];
  protected int unsigned     drops_before  [LINKS];
  protected bit              age_last_valid[LINKS];
  protected bit [TIME_W-1:0] age_last      [LINKS];

  // interrupt status bits, set with the status bits and cleared by write_irq_status()
  bit irq_sync_error;
  bit irq_link_drop;

  // commands written at the last edge, applied at the next one
  protected bit [LINKS-1:0] pending_clear_ages;
  protected bit [LINKS-1:0] pending_clear_drops;

  // results of the last step
  message_t        tx;
  masks_t          release_mask;
  int unsigned     release_messages[LINKS];
  verdict_e        verdict         [LINKS];
  bit [TIME_W-1:0] age_now         [LINKS];
  bit              pulse_now;
  bit              align_now;
  bit              load_changed_now;
  bit              sync_error_now;
  bit              sync_error_set_now;
  int unsigned     drops_now       [LINKS][CAUSES];
  bit [ LINKS-1:0] drop_flag_set_now;

  // totals since the model was built, kept through resets
  longint unsigned edges;
  longint unsigned drop_total          [LINKS][CAUSES];
  longint unsigned released_total      [LINKS];
  longint unsigned on_time_total       [LINKS];
  longint unsigned age_total           [LINKS][TIMES];
  longint unsigned align_total;
  longint unsigned realign_change_total;
  longint unsigned sync_error_total;
  longint unsigned sent_total;

  function new();
    for (int i = 0; i < LINKS; i++) begin
      for (int c = 0; c < CAUSES; c++) drop_total[i][c] = 0;
      for (int a = 0; a < TIMES; a++) age_total[i][a] = 0;
      released_total[i] = 0;
      on_time_total[i]  = 0;
    end
    edges                = 0;
    align_total          = 0;
    realign_change_total = 0;
    sync_error_total     = 0;
    sent_total           = 0;
    reset();
  endfunction

  // state, status and settings as after edge R
  function void reset();
    sync_enable        = 1'b0;
    continuous         = 1'b0;
    sync_load          = '0;
    rx_enable          = '0;
    latency            = LATENCY_RESET;
    link_time          = '0;
    synced             = 1'b0;
    pulse_time         = '0;
    sync_error         = 1'b0;
    sample_last        = 1'b0;
    rise_pending       = 1'b0;
    sync_error_pending = 1'b0;
    for (int i = 0; i < LINKS; i++) begin
      clear_ring(i);
      clear_ages(i);
      drop_count[i]       = 0;
      drop_flag[i]        = 1'b0;
      drops_last[i]       = 0;
      drops_before[i]     = 0;
      age_last_valid[i]   = 1'b0;
      age_last[i]         = '0;
      release_mask[i]     = '0;
      release_messages[i] = 0;
      verdict[i]          = RX_NONE;
      age_now[i]          = '0;
      for (int c = 0; c < CAUSES; c++) drops_now[i][c] = 0;
    end
    irq_sync_error      = 1'b0;
    irq_link_drop       = 1'b0;
    pending_clear_ages  = '0;
    pending_clear_drops = '0;
    tx                  = '0;
    pulse_now           = 1'b0;
    align_now           = 1'b0;
    load_changed_now    = 1'b0;
    sync_error_now      = 1'b0;
    sync_error_set_now  = 1'b0;
    drop_flag_set_now   = '0;
  endfunction

  protected function void clear_ring(int unsigned link);
    for (int s = 0; s < SLOTS; s++) begin
      ring_mask[link][s]     = '0;
      ring_messages[link][s] = 0;
    end
  endfunction

  protected function void clear_ages(int unsigned link);
    min_age[link]  = '0;
    max_age[link]  = '0;
    age_seen[link] = 1'b0;
  endfunction

  protected function void drop(int unsigned link, drop_cause_e cause, int unsigned count);
    drops_now[link][cause]  += count;
    drop_total[link][cause] += count;
  endfunction

  protected function void record_age(int unsigned link, bit [TIME_W-1:0] age);
    if (!age_seen[link] || age < min_age[link]) min_age[link] = age;
    if (!age_seen[link] || age > max_age[link]) max_age[link] = age;
    age_seen[link] = 1'b1;
  endfunction

  // status of the events of earlier edges, in the order of the specification
  protected function void update_status();
    sync_error_set_now = sync_error_pending;
    if (sync_error_pending) begin
      sync_error     = 1'b1;
      irq_sync_error = 1'b1;
    end
    sync_error_pending = 1'b0;

    drop_flag_set_now = '0;
    for (int i = 0; i < LINKS; i++) begin
      int unsigned total;
      total = pending_clear_drops[i] ? 0 : drop_count[i];
      total += drops_before[i];
      drop_count[i] = (total > DROP_COUNT_MAX) ? DROP_COUNT_MAX : total;
      if (drops_before[i] != 0) begin
        drop_flag[i]         = 1'b1;
        drop_flag_set_now[i] = 1'b1;
        irq_link_drop        = 1'b1;
      end
      drops_before[i] = drops_last[i];
      drops_last[i]   = 0;

      if (pending_clear_ages[i]) clear_ages(i);
      if (age_last_valid[i]) record_age(i, age_last[i]);
      age_last_valid[i] = 1'b0;
    end
    pending_clear_ages  = '0;
    pending_clear_drops = '0;
  endfunction

  // One rising edge. sync_sample is sync_in sampled at the edge, trig the trig_valid bits
  // registered at it and rx the message of each link sampled at it. Returns the transmit message
  // registered at the edge; release_mask holds the values released for this reference cycle.
  function message_t step(bit sync_sample, logic [OUTPUTS-1:0] trig, links_t rx);
    bit [TIME_W-1:0] next_time;
    bit [TIME_W-1:0] pulse;
    bit              next_synced;
    edges++;
    pulse_now        = 1'b0;
    align_now        = 1'b0;
    load_changed_now = 1'b0;
    sync_error_now   = 1'b0;
    for (int i = 0; i < LINKS; i++) begin
      for (int c = 0; c < CAUSES; c++) drops_now[i][c] = 0;
      verdict[i]          = RX_NONE;
      age_now[i]          = '0;
      release_messages[i] = 0;
    end
    update_status();

    // load edge of a pulse sampled at the previous edge
    pulse       = link_time + 1'b1;
    next_time   = pulse;
    next_synced = synced && sync_enable;
    if (rise_pending && sync_enable) begin
      pulse_now  = 1'b1;
      pulse_time = pulse;
      if (synced && pulse != sync_load) begin
        sync_error_now     = 1'b1;
        sync_error_pending = 1'b1;
        sync_error_total++;
      end
      if (continuous || !synced) begin
        align_now   = 1'b1;
        next_time   = sync_load;
        next_synced = 1'b1;
        align_total++;
        if (pulse != sync_load) begin
          load_changed_now = 1'b1;
          realign_change_total++;
        end
      end
    end

    // release of this reference cycle; a changing load drops every occupied slot instead
    for (int i = 0; i < LINKS; i++) begin
      int unsigned slot;
      slot            = pulse % SLOTS;
      release_mask[i] = '0;
      if (!rx_enable[i]) begin
        clear_ring(i);
      end else if (load_changed_now) begin
        int unsigned occupied;
        occupied = 0;
        for (int s = 0; s < SLOTS; s++) if (ring_messages[i][s] != 0) occupied++;
        drop(i, DROP_CLEARED, occupied);
        clear_ring(i);
      end else begin
        release_mask[i]        = ring_mask[i][slot];
        release_messages[i]    = ring_messages[i][slot];
        released_total[i]     += ring_messages[i][slot];
        ring_mask[i][slot]     = '0;
        ring_messages[i][slot] = 0;
      end
    end

    // messages judged on the link time after this edge
    for (int i = 0; i < LINKS; i++) begin
      if (!rx[i].valid) continue;
      if (!rx_enable[i]) begin
        verdict[i] = RX_IGNORED;
        continue;
      end
      if (!next_synced) begin
        verdict[i] = RX_UNSYNCED;
        drop(i, DROP_UNSYNCED, 1);
        continue;
      end
      age_now[i]        = next_time - rx[i].tag;
      age_last_valid[i] = 1'b1;
      age_last[i]       = age_now[i];
      age_total[i][age_now[i]]++;
      if (int'(age_now[i]) <= int'(latency - RELEASE_CYCLES)) begin
        int unsigned slot;
        slot                    = (int'(rx[i].tag) + latency) % SLOTS;
        verdict[i]              = RX_ON_TIME;
        ring_mask[i][slot]     |= rx[i].mask;
        ring_messages[i][slot] += 1;
        on_time_total[i]++;
      end else begin
        verdict[i] = RX_LATE;
        drop(i, DROP_LATE, 1);
      end
    end
    for (int i = 0; i < LINKS; i++) begin
      drops_last[i] = drops_now[i][DROP_LATE] + drops_now[i][DROP_UNSYNCED] +
          drops_now[i][DROP_CLEARED];
    end

    // transmit
    tx       = '0;
    tx.valid = next_synced && (trig != '0);
    if (tx.valid) begin
      tx.mask = trig;
      tx.tag  = next_time;
      sent_total++;
    end

    rise_pending = sync_sample && !sample_last;
    sample_last  = sync_sample;
    link_time    = next_time;
    synced       = next_synced;
    return tx;
  endfunction

  // link time after the next edge with the current settings, for tags of a given age
  function bit [TIME_W-1:0] next_link_time();
    if (rise_pending && sync_enable && (continuous || !synced)) return sync_load;
    return link_time + 1'b1;
  endfunction

  // messages waiting in a link's ring
  function int unsigned held(int unsigned link);
    int unsigned count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) count += ring_messages[link][s];
    return count;
  endfunction

  // events of the unit after the last step, one edge before the status bits that they set
  function bit sync_error_event();
    return sync_error_pending;
  endfunction

  function bit drop_event(int unsigned link);
    return drops_before[link] != 0;
  endfunction

  // drops judged but not yet in the count
  function int unsigned drops_pending(int unsigned link);
    return drops_last[link] + drops_before[link];
  endfunction

  function bit latency_refused(int unsigned value);
    return rx_enable != '0 || value < LATENCY_MIN || value > LATENCY_MAX;
  endfunction

  // access codes in the order of pho_ref_top::access_e: none, RO, RW, WO, W1C
  function int access_code(logic [15:0] addr);
    int unsigned offset;
    if (addr < REG_BASE || addr >= REG_BASE + 'h40 || addr[1:0] != 2'b00) return 0;
    offset = addr - REG_BASE;
    case (offset)
      REG_SYNC, REG_LATENCY, REG_RX_ENABLE: return 2;
      REG_STATUS: return 1;
      REG_EVENTS: return 4;
      REG_COMMAND: return 3;
      default: return (offset >= REG_DROP_COUNT && offset < REG_AGES + 4 * LINKS) ? 1 : 0;
    endcase
  endfunction

  // A write that completes at the edge of the last step; returns the expected PSLVERR. A W1C
  // clear keeps a bit that the same edge set.
  function bit write(logic [15:0] addr, logic [31:0] data);
    case (int'(addr - REG_BASE))
      REG_SYNC: begin
        sync_enable = data[0];
        continuous  = data[1];
        sync_load   = data[15:8];
      end
      REG_LATENCY: begin
        if (latency_refused(data[5:0]) || data[31:6] != '0) return 1'b1;
        latency = data[5:0];
      end
      REG_RX_ENABLE: rx_enable = data[3:0];
      REG_EVENTS: begin
        if (data[0] && !sync_error_set_now) sync_error = 1'b0;
        for (int i = 0; i < LINKS; i++) begin
          if (data[4+i] && !drop_flag_set_now[i]) drop_flag[i] = 1'b0;
        end
      end
      REG_COMMAND: begin
        pending_clear_ages  |= data[3:0];
        pending_clear_drops |= data[11:8];
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  function void write_irq_status(logic [31:0] data);
    if (data[IRQ_SYNC_ERROR] && !sync_error_set_now) irq_sync_error = 1'b0;
    if (data[IRQ_LINK_DROP] && drop_flag_set_now == '0) irq_link_drop = 1'b0;
  endfunction

  // register value after the last step
  function logic [31:0] read(logic [15:0] addr);
    int unsigned offset;
    int unsigned link;
    offset = addr - REG_BASE;
    case (offset)
      REG_SYNC: return {16'd0, sync_load, 6'd0, continuous, sync_enable};
      REG_LATENCY: return 32'(latency);
      REG_RX_ENABLE: return 32'(rx_enable);
      REG_STATUS: return {8'd0, pulse_time, link_time, 7'd0, synced};
      REG_EVENTS: begin
        logic [31:0] value;
        value    = '0;
        value[0] = sync_error;
        for (int i = 0; i < LINKS; i++) value[4+i] = drop_flag[i];
        return value;
      end
      default: ;
    endcase
    if (offset >= REG_DROP_COUNT && offset < REG_DROP_COUNT + 4 * LINKS) begin
      link = (offset - REG_DROP_COUNT) / 4;
      return 32'(drop_count[link]);
    end
    if (offset >= REG_AGES && offset < REG_AGES + 4 * LINKS) begin
      link = (offset - REG_AGES) / 4;
      return {15'd0, age_seen[link], max_age[link], min_age[link]};
    end
    return '0;
  endfunction

endclass

`endif
