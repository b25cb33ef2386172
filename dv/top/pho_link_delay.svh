`ifndef PHO_LINK_DELAY_SVH
`define PHO_LINK_DELAY_SVH

// One direction of a cross-trigger link between a transmit port and a receive port. A message
// sent at edge t is sampled by the receiver at edge t + d, where d is drawn for each message. The
// link keeps order, so a message never arrives in the cycle of an earlier one or before it, and a
// drawn delay is raised to the first free arrival. A delay of 1 is a plain wire, driven by the
// testbench from the transmit port in the cycle after the send edge.
class pho_link_delay;

  localparam int unsigned TIME_W = pho_pkg::LINK_TIME_W;
  localparam int unsigned MASK_W = pho_pkg::NUM_TRIG_OUT;

  typedef struct {
    longint                send_edge;
    longint                arrive_edge;
    int unsigned           delay;
    bit                    raised;
    logic [MASK_W-1:0]     mask;
    logic [TIME_W-1:0]     tag;
  } message_t;

  // delays of the messages that carry a bit of plan_mask, in order, then the drawn range
  int unsigned       planned[$];
  logic [MASK_W-1:0] plan_mask;
  int unsigned       delay_min;
  int unsigned       delay_max;
  bit                junk_when_idle;
  bit                ignore_tx;

  message_t          in_flight[$];
  message_t          log[$];
  int unsigned       sent;
  int unsigned       raised_count;

  // port values for the next edge
  bit                direct;
  bit                rx_valid;
  logic [MASK_W-1:0] rx_mask;
  logic [TIME_W-1:0] rx_tag;

  protected longint      last_arrival;
  protected int unsigned drawn;
  protected bit          drawn_planned;

  function new(int unsigned delay_min = 1, int unsigned delay_max = 1);
    this.delay_min      = delay_min;
    this.delay_max      = delay_max;
    this.plan_mask      = '0;
    this.junk_when_idle = 1'b1;
    this.ignore_tx      = 1'b0;
    clear();
  endfunction

  // messages in flight are lost, as on a link whose sender was reset
  function void clear();
    in_flight.delete();
    last_arrival  = -1;
    drawn         = delay_min;
    drawn_planned = 1'b0;
    direct        = 1'b0;
    rx_valid      = 1'b0;
    rx_mask       = '0;
    rx_tag        = '0;
  endfunction

  function void set_range(int unsigned low, int unsigned high);
    if (low < 1 || high < low) $fatal(1, "link delay: range %0d to %0d", low, high);
    delay_min = low;
    delay_max = high;
  endfunction

  // A message of a sender that the testbench stands in for, sent at edge send_edge, given between
  // that edge and the next, so its delay is 2 or more.
  function void inject(longint send_edge, logic [MASK_W-1:0] mask, logic [TIME_W-1:0] tag, int unsigned delay);
    message_t message;
    message.send_edge   = send_edge;
    message.delay       = delay;
    message.arrive_edge = send_edge + longint'(delay);
    message.raised      = 1'b0;
    message.mask        = mask;
    message.tag         = tag;
    if (delay < 2 || message.arrive_edge <= last_arrival) $fatal(1, "link delay: injected message of edge %0d cannot arrive at %0d", send_edge, message.arrive_edge);
    last_arrival = message.arrive_edge;
    sent++;
    log.push_back(message);
    in_flight.push_back(message);
  endfunction

  // Edge e. tx_* hold what the sender registered at edge e-1, and predicted is the mask that
  // it is expected to send at edge e, which chooses the delay for the wire case.
  function void step(longint e, bit tx_valid, logic [MASK_W-1:0] tx_mask, logic [TIME_W-1:0] tx_tag,
                     logic [MASK_W-1:0] predicted);
    int unsigned delay;

    // the message of edge e-1
    if (tx_valid && !ignore_tx) begin
      message_t message;
      message.send_edge   = e - 1;
      message.delay       = drawn;
      message.arrive_edge = e - 1 + longint'(drawn);
      message.raised      = 1'b0;
      message.mask        = tx_mask;
      message.tag         = tx_tag;
      if (drawn_planned && (tx_mask & plan_mask) != '0 && planned.size() != 0) void'(planned.pop_front());
      if (message.arrive_edge <= last_arrival) begin
        message.arrive_edge = last_arrival + 1;
        message.delay       = int'(message.arrive_edge - message.send_edge);
        message.raised      = 1'b1;
        raised_count++;
      end
      last_arrival = message.arrive_edge;
      sent++;
      log.push_back(message);
      if (message.delay >= 2) in_flight.push_back(message);
    end

    // the delay of a message sent at edge e
    drawn_planned = (predicted & plan_mask) != '0 && planned.size() != 0;
    if (drawn_planned) delay = planned[0];
    else delay = delay_min + $urandom_range(delay_max - delay_min);
    if (e + longint'(delay) <= last_arrival) delay = int'(last_arrival + 1 - e);
    drawn  = delay;
    direct = (delay == 1) && !ignore_tx;

    // the receive port sampled at edge e+1
    rx_valid = 1'b0;
    rx_mask  = junk_when_idle ? MASK_W'($urandom()) : '0;
    rx_tag   = junk_when_idle ? TIME_W'($urandom()) : '0;
    while (in_flight.size() != 0 && in_flight[0].arrive_edge <= e + 1) begin
      message_t message = in_flight.pop_front();
      if (message.arrive_edge != e + 1) $fatal(1, "link delay: message of edge %0d passed its arrival", message.send_edge);
      rx_valid = 1'b1;
      rx_mask  = message.mask;
      rx_tag   = message.tag;
    end
  endfunction

endclass

`endif
