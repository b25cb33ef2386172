========================================
Phonolite-TRIG interface specification
========================================

Phonolite-TRIG takes up to 16 serial lanes from a receive PHY as 32-bit words,
aligns the lanes of each group to the unit interval (UI) and searches every bit
of the aligned stream for programmed patterns. The pattern events drive an
8-level sequencer. A trigger output that names a level pulses 18 clock cycles
after the edge at which the last bit completing that level has been sampled on
every lane of its group, with the bit offset, a 48-bit UI timestamp and the
group of the completion. A capture buffer keeps the aligned words around the
trigger and drains them to host memory through an AXI4 write master. Software
programs the block through an APB4 slave.

Events come from four kinds of source:

* 64 lane matchers, four per lane, each comparing a masked pattern of 8 to 64
  bits ending at every bit of its lane, where two matchers of a lane can be
  chained into one pattern of 65 to 128 bits
* 8 group matchers, each comparing a masked pattern of whole bytes at each
  byte of one group's de-striped byte stream, where two matchers can be chained
  into one pattern of 72 to 128 bits
* the PRBS checker of each lane, whose bit errors are events at their UI
* the dictionary, four tables of exact 16, 32, 48 and 64-bit patterns looked
  up at four byte positions of one group per cycle
* four cross-trigger inputs, which are cycle-granular and take either a pin or
  a receive link of the cross-trigger link

The search path never stalls. Each stage takes up to 32 new bits per lane in
each cycle, so the latency of an event depends neither on the data nor on the
event density.

The cross-trigger link connects instances that run from clocks of one
frequency. A trigger of one instance is sent with a tag of its link time and
becomes a cross-trigger event of the receiving instances a fixed number of
cycles later, whatever the delay between them up to a programmed limit.

Parameters and constants
========================

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_LANES``
     - 16
     - Number of lanes, 1 to 16.
   * - ``DICT_EN``
     - 1
     - The dictionary is built.
   * - ``CAPTURE_EN``
     - 1
     - The capture buffer and the DMA are built.
   * - ``AXI_ADDR_WIDTH``
     - 40
     - Width of ``m_axi_awaddr``.
   * - ``AXI_ID_WIDTH``
     - 4
     - Width of ``m_axi_awid`` and ``m_axi_bid``.

The following numbers are fixed in all builds.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Quantity
     - Value
     - Unit
   * - Word width (offsets 0 to 31)
     - 32
     - bits
   * - Groups
     - 4
     -
   * - Lane matchers (4 per lane at 16 lanes)
     - 64
     -
   * - Group matchers
     - 8
     -
   * - Dictionary tables, entries per table, lookup ports
     - 4, 512, 4
     -
   * - Sequencer levels, selectors per level
     - 8, 4
     -
   * - Cross-trigger inputs, trigger outputs
     - 4, 4
     -
   * - Pattern and marker length
     - 8 to 64
     - bits
   * - Pattern length of a chained lane pair, of a chained group pair
     - 65 to 128, 72 to 128
     - bits
   * - PRBS compared-bit counter, error counter, sync-loss count per lane
     - 64, 48, 16
     - bits
   * - Timestamp and position width
     - 48
     - bits
   * - Counter, distance and timeout width
     - 32
     - bits
   * - Dictionary pattern ID width
     - 11
     - bits
   * - Deskew FIFO limit per lane (unread words)
     - 16
     - words
   * - Skew limit
     - 256
     - UI
   * - Wander allowance
     - 64
     - UI
   * - Search window
     - 10
     - cycles
   * - Settle interval
     - 16
     - cycles
   * - Minimum nonzero marker period
     - 20
     - aligned words
   * - Skew report width (two's complement)
     - 10
     - bits
   * - Trigger latency
     - 18
     - cycles
   * - Capture buffer
     - 2,048
     - entries
   * - Largest pre-trigger depth (2,048 minus a margin of 16)
     - 2,032
     - entries
   * - Link time width
     - 8
     - bits
   * - Receive links, ring slots per link
     - 4, 64
     -
   * - Release pipeline k of the on-time limit
     - 1
     - cycles
   * - Link latency L
     - 2 to 63
     - cycles
   * - Link drop count per link
     - 16
     - bits

Ports
=====

All ports are synchronous to the rising edge of ``clk``. Inputs are sampled at
the rising edge, and the trigger outputs change only just after a rising edge.

Every input other than ``rst_n`` is sampled straight into flops, the
cross-trigger inputs and ``sync_in`` included, so its source must be
synchronous to ``clk``. The link receive inputs are the exception, because
their age check lies before the flops of the release ring, and they take the
same input timing. The timing constraints assume that each input settles no
later than 348 ps (a fifth of the period) after a rising edge and holds until
that edge has passed (an input delay of 0 to 348 ps). A cross-trigger source in another
clock domain must be synchronized to ``clk`` before the pin, and its event
then belongs to the reference cycle of the edge that samples the synchronized
level.

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 56

   * - Port
     - Dir
     - Width
     - Description and timing
   * - ``clk``
     - in
     - 1
     - Core clock, 575 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Assertion acts at once and release is
       synchronized inside the block.
   * - ``phy_rx_data[l]``
     - in
     - ``NUM_LANES`` x 32
     - Lane word of lane ``l``, sampled at each rising edge together with its
       valid.
   * - ``phy_rx_valid[l]``
     - in
     - ``NUM_LANES``
     - High when ``phy_rx_data[l]`` carries a word. Low is a valid gap. There
       is no backpressure.
   * - ``xtrig_in[i]``
     - in
     - 4
     - Cross-trigger inputs, sampled at each rising edge.
   * - ``trig_valid[k]``
     - out
     - 4
     - One-cycle pulse per completion of the level named by output ``k``.
   * - ``trig_offset[k]``
     - out
     - 4 x 5
     - Offset of the completing bit in its aligned word. Meaningful while
       ``trig_valid[k]`` is high.
   * - ``trig_timestamp[k]``
     - out
     - 4 x 48
     - Position of the completing bit in UI since arm. Meaningful while
       ``trig_valid[k]`` is high.
   * - ``trig_group[k]``
     - out
     - 4 x 2
     - Group that the offset and timestamp refer to. Meaningful while
       ``trig_valid[k]`` is high.
   * - ``sync_in``
     - in
     - 1
     - Link sync pulse, a timed input sampled at each rising edge without a
       synchronizer (see `Sync pulse`_).
   * - ``xlink_tx_valid``
     - out
     - 1
     - Link message, registered with ``trig_valid``.
   * - ``xlink_tx_mask``
     - out
     - 4
     - The ``trig_valid`` bits of the message's edge. 0 without a message.
   * - ``xlink_tx_tag``
     - out
     - 8
     - Link time of the message's edge. 0 without a message.
   * - ``xlink_rx_valid[i]``
     - in
     - 4
     - Message on receive link i, sampled at each rising edge.
   * - ``xlink_rx_mask[i]``
     - in
     - 4 x 4
     - Output mask of the message on link i.
   * - ``xlink_rx_tag[i]``
     - in
     - 4 x 8
     - Tag of the message on link i.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 transfer control.
   * - ``paddr``
     - in
     - 16
     - Byte address.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Write strobes. A write must set all four.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - Read data, valid in the cycle in which ``pready`` is high.
   * - ``pready``
     - out
     - 1
     - Transfer completion. Transfers take wait states, and ``pready`` stays
       low in reset and during a commit stall.
   * - ``pslverr``
     - out
     - 1
     - Error response, valid with ``pready``.
   * - ``m_axi_aw*``
     - out/in
     - see text
     - AXI4 write address channel (``awvalid``, ``awready``, ``awid``,
       ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``,
       ``awcache``, ``awprot``).
   * - ``m_axi_w*``
     - out/in
     - 128-bit data
     - AXI4 write data channel (``wvalid``, ``wready``, ``wdata``,
       ``wstrb``, ``wlast``).
   * - ``m_axi_b*``
     - in/out
     - see text
     - AXI4 write response channel (``bvalid``, ``bready``, ``bid``,
       ``bresp``).
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level. It is the OR of the enabled interrupt
       status bits.

The block has no read channels on AXI. The AXI, PHY, cross-trigger and link
ports are all in the ``clk`` domain.

Clock and reset
===============

The block has one clock and one reset. A low level on ``rst_n`` resets every
control, status and configuration register at once. A register that holds data
beside a valid bit can keep any value through reset, and no output, counter or
state reads it while that bit is low. The release is synchronized by two flops,
so the internal reset ends at the second rising edge of ``clk`` that samples
``rst_n`` high. That edge is called R below. A release that falls close to an
edge can move R by one cycle.

.. list-table:: Ports while the internal reset is asserted (up to edge R)
   :header-rows: 1
   :widths: 35 65

   * - Port
     - State
   * - ``pready``
     - Low. A transfer in progress waits.
   * - ``prdata``, ``pslverr``
     - 0
   * - ``trig_valid``, ``trig_offset``, ``trig_timestamp``, ``trig_group``
     - 0
   * - ``xlink_tx_valid``, ``xlink_tx_mask``, ``xlink_tx_tag``
     - 0
   * - ``irq``
     - 0
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``
     - Low. The other AXI outputs are 0.
   * - ``phy_rx_data``, ``phy_rx_valid``, ``xtrig_in``, ``sync_in``,
       ``xlink_rx_valid``, ``xlink_rx_mask``, ``xlink_rx_tag``
     - Ignored.

The first lane words, cross-trigger samples and ``sync_in`` samples that the
block takes are those sampled at edge R+1. An APB transfer whose setup phase lies in the cycle after
edge R is handled as usual. A transfer that waited through the reset completes
after it as an ordinary access to the reset state (a write takes effect, a
read returns the reset value).

After reset the registers hold their reset values, the groups are DISABLED,
the PRBS checkers are OFF, the sequencer is disarmed, the counters are zero, capture is idle and no trigger is
pending. The dictionary tables are RAMs, so the dictionary clears them after
each reset. It reports busy until the clear has finished and gives no hits
before then.

A reset in mid-traffic discards everything in the pipeline. Events whose
trigger had not yet reached the outputs do not appear, and the lanes must be
enabled and aligned again. The PHY and the cross-trigger sources need not stop,
because their inputs are ignored during the reset. A reset in the middle of a
drain drops ``m_axi_awvalid`` and ``m_axi_wvalid`` without completing the
transfers in progress, so the memory side must be reset together with the
block, as the AXI protocol expects of both ends of an interface.

Reference timeline and latency
==============================

Rising edges of ``clk`` are numbered. A lane word or a cross-trigger input
sampled at edge T belongs to reference cycle T. Inside the block a signal with
the suffix ``_sK`` carries the data of reference cycle T between edges T+K and
T+K+1. The input register is stage 0 and the trigger output register is stage
18.

.. list-table:: Stages
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Content
   * - 0
     - Input registers (lane words, valids, cross-trigger inputs), link release
       registers
   * - 1
     - PRBS error vectors beside the lane words
   * - 3
     - Aligned words, and the window of new bits of each lane with the start,
       phase and word offset of its group
   * - 4
     - PRBS error windows
   * - 6
     - Group matcher hits
   * - 7
     - Lane matcher hits
   * - 7
     - Dictionary hits, PRBS error windows into the merge
   * - 8
     - Events into the sequencer, after suppression
   * - 16
     - Level completions out of the sequencer
   * - 17
     - Trigger formatting
   * - 18
     - Trigger output registers

Once a group is locked, its lanes deliver the aligned stream bit by bit. The
boundaries of aligned word n are the ingress word boundaries of the group's
reference lane (see `Alignment`_), and bit k of word n is bit 32n + k of the
stream. The frontier F(T) of a group is the number of aligned bits whose copy on
every lane of the group has been sampled at edge T or earlier. A bit b completes
in the reference cycle T of the first edge with F(T) > b, and it is delivered at
stage 3 of that cycle. The advance c(T) = F(T) - F(T-1) is 0 to 32. A cycle with
c = 0 is a gap of the group. The bits of one cycle can end one aligned word and
begin the next. In steady state every frontier falls on a word boundary, and a
cycle delivers one whole aligned word.

The 32 window positions of cycle T are the bits F(T) - 32 to F(T) - 1, in time
order, so position 31 is the latest bit. The positions from the start
s(T) = 32 - c(T) up are new in T. The phase of the group is F(T) mod 32, and
position i lies at aligned offset (F(T) + i) mod 32. For the sequencer, a
commit and the cross-trigger inputs, the word of a group is the set of bits that
it delivers in one reference cycle, which can lie in two aligned words.

An event belongs to the reference cycle and window position of its last bit, and
a cross-trigger event belongs to the cycle of its sample, at position 31. When a
level completes in reference cycle T, the trigger output register is updated at
edge T+18, and ``trig_valid`` is high in the one cycle between edges T+18 and
T+19. The 18 cycles are counted in rising edges, from the latest sampling edge,
over the lanes of the group, of the copies of the event's last bit to the output
register update. They hold for all events in all builds, modes and event
densities.

Aligned word n is delivered whole, popped from the deskew FIFOs, at stage 3 of
T(n), the reference cycle of its bit 31. T(n) is the latest, over the group's
lanes, of the sampling edges of the ingress words that hold each lane's copy of
aligned bit 31 of word n. The capture, the marker monitor and ``first_lane_ui``
count delivered aligned words.

Lane ingress
============

Word format
-----------

``phy_rx_data[l]`` carries 32 consecutive bits of lane ``l``. With
``msb_first`` = 0 bit 0 is the earliest bit in time. With ``msb_first`` = 1 bit
31 is the earliest, and the block reverses the word. With ``invert`` = 1 all
bits are complemented. The two steps commute. After them bit 0 of a word is the
earliest bit, and offsets in this document count from it (0 to 31).

A pattern, mask or marker is written as a number whose bit k is compared with
the k-th bit in time of the window it is compared with. The earliest bit of a
window therefore has weight 1.

A cycle with ``phy_rx_valid[l]`` low is a valid gap. It carries no data and is
skipped by the bit counts, windows and histories of the block.

.. list-table:: Lane settings (not shadowed)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``invert``
     - 1
     - Complement the lane's bits.
   * - ``msb_first``
     - 1
     - The PHY delivers the earliest bit in bit 31.
   * - ``down_limit``
     - 8
     - Lane down threshold in cycles. 0 disables the detection.

Lane down
---------

A lane is down from the reference cycle in which it has been sampled with valid
low in ``down_limit`` + 1 consecutive cycles, and stays down until a cycle
that samples valid high. The count of low cycles starts at reset, so a lane
that sends no word goes down after ``down_limit`` + 1 cycles. The down
state of each lane is readable as a level. For a lane of a LOCKED group, going
down is a loss of alignment.

PRBS checkers
=============

Each lane has a checker of the pseudo-random bit sequences of ITU-T O.150. It
works on the lane's valid words after bit order and polarity, before
alignment, so it counts bit errors whether or not the lane belongs to a group.
Its error bits are also events for the sequencer, placed on the aligned
timeline (see `PRBS error events`_).

Sequences
---------

A sequence with the polynomial x^n + x^m + 1 is the bit stream

``b(k) = b(k-n) XOR b(k-m)``,

where k counts bits in time order. The checker keeps the last n bits of the
sequence as its generator state and predicts the 32 bits of the next word from
it. An all-zero state generates only zeros.

.. list-table:: Sequences
   :header-rows: 1
   :widths: 14 12 10 12 52

   * - ``polynomial``
     - Name
     - n
     - m
     - O.150 signal checked with
   * - 0
     - PRBS7
     - 7
     - 6
     - 2^7 - 1 with ``invert`` = 0
   * - 1
     - PRBS9
     - 9
     - 5
     - 2^9 - 1 with ``invert`` = 0
   * - 2
     - PRBS11
     - 11
     - 9
     - 2^11 - 1 with ``invert`` = 0
   * - 3
     - PRBS15
     - 15
     - 14
     - 2^15 - 1 with ``invert`` = 1, because O.150 sends it inverted
   * - 4
     - PRBS23
     - 23
     - 18
     - 2^23 - 1 with ``invert`` = 1, because O.150 sends it inverted
   * - 5
     - PRBS31
     - 31
     - 28
     - 2^31 - 1 with ``invert`` = 1, because O.150 sends it inverted

With ``invert`` set the checker complements every bit before it checks it.
The test vectors below start from a state of n ones (the n bits before the
first one shown are all 1) and give the first two words of the sequence, with
bit 0 of each word earliest.

.. list-table:: Test vectors
   :header-rows: 1
   :widths: 16 20 20 44

   * - Sequence
     - Word 0
     - Word 1
     - First 16 bits in time order
   * - PRBS7
     - 0x4F143040
     - 0x70BE5734
     - 0000 0010 0000 1100
   * - PRBS9
     - 0x26747DE0
     - 0xF3C5B948
     - 0000 0111 1011 1110
   * - PRBS11
     - 0x983C0600
     - 0x43A06FF1
     - 0000 0000 0110 0000
   * - PRBS15
     - 0x30004000
     - 0x0F001400
     - 0000 0000 0000 0010
   * - PRBS23
     - 0x007C0000
     - 0x07C03FF0
     - 0000 0000 0000 0000
   * - PRBS31
     - 0x70000000
     - 0x3F000000
     - 0000 0000 0000 0000

.. list-table:: Checker settings of each lane (not shadowed)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``enable``
     - 1
     - The checker runs.
   * - ``invert``
     - 1
     - Complement the bits before the check.
   * - ``polynomial``
     - 3
     - Sequence, 0 to 5. Values 6 and 7 are refused.
   * - ``lock_count``
     - 8
     - Consecutive good words needed to lock. 0 acts as 1.
   * - ``loss_threshold``
     - 6
     - Most errors in one word that keep the lock. A value above 32 acts as
       32, which never loses the lock on errors.

States
------

A checker is OFF, SYNC or LOCKED. OFF is the state while ``enable`` is 0, in
which the checker counts nothing and reports no errors.

In SYNC the checker follows the received bits. The first valid word after it
enters SYNC only loads the generator state from the word's last n bits. Each
later word is compared with the prediction from the state loaded by the word
before it, and then the state is loaded from the word itself. A word is good
when it has no error and the state it was predicted from is not zero. The
checker becomes LOCKED after ``lock_count`` consecutive good words, and the
word after the last good one is the first word checked in LOCKED. A bad word
sets the count of good words back to 0. Constant data never locks, because
all zeros (or all ones with ``invert``) leave the state at zero and all ones
(or all zeros with ``invert``) fail every compare.

In LOCKED the generator runs free and advances by its own prediction, never by
the received bits, so one wrong bit is one error. Each valid word is compared
with the prediction, and its error vector has bit k set where bit k of the
word differs. The word adds 32 to the compared-bit counter and the number of
its errors to the error counter. A word with more errors than
``loss_threshold`` is counted, and its errors are reported, and then the
checker returns to SYNC and its next valid word only loads the state. Words
checked in SYNC are never counted and report no errors.

A sync loss is a return from LOCKED to SYNC for one of these causes:

* a word with more errors than ``loss_threshold``
* the lane going down (see `Lane down`_), because the lane resumes at another
  point of the sequence
* a write of the lane's ``LANE_CONFIG`` that changes ``invert`` or
  ``msb_first``, which changes the bits that reach the checker

Each sync loss adds one to the lane's sync-loss count, sets the lane's sticky
``loss`` status bit and sets the ``prbs_loss`` interrupt status bit. The lane
going down, or such a ``LANE_CONFIG`` write, while the checker is in SYNC makes
the next valid word load the state again, and is not a sync loss.

Every write of the lane's ``PRBS_CONFIG`` restarts the checker: in SYNC with
nothing loaded when the written ``enable`` is 1, and in OFF when it is 0. A
restart is not a sync loss and leaves the counters unchanged.

A write that completes at edge W takes effect from the lane word sampled at
edge W+1 on. The word sampled at edge W and all earlier words are checked under
the previous settings and state, are counted before a clear of the same write,
and are included in a snapshot of the same write. A ``LANE_CONFIG`` write also
changes the bits that reach the checker from the word sampled at edge W+1 on.

Counters and commands
---------------------

Each checker has a 64-bit compared-bit counter, a 48-bit error counter that
saturates at 2^48 - 1, and a 16-bit sync-loss count that saturates at 65,535.
The two wide counters are read through snapshot registers. The ``snapshot``
command copies both, with every word counted so far, into the snapshot
registers in one cycle, so the two snapshot values always belong to the same
word and software reads them at leisure. Reads have no side effects. The
``clear`` command sets the compared-bit counter, the error counter and the
sync-loss count to zero, and a word still being added is dropped with them.
A write with both commands takes the snapshot first and then clears. The
snapshot registers keep their values until the next snapshot and are zero
after reset. A command written at edge W loads the snapshot registers and
clears the counts at edge W+2, and a read of a register of the checker block
that completes at edge R returns its value of cycle R-2, so a read that starts
after the command write has completed returns the new values. The state, the
``loss`` bit and the sync-loss count are read live, and each shows the effect
of a word at most 4 cycles after the word's sampling edge.

PRBS error events
-----------------

The error vector of each word is carried through the lane's deskew FIFO beside
the word and taken into the lane's window with it, so each error bit stays with
the UI that it marks. The error window of a lane in reference cycle T has bit i
set when the checker found an error in the UI at window position i and that
position is new in T. Each error bit is therefore an event of the reference
cycle in which its UI is delivered, at its window position, like a lane matcher
hit, with the timestamp of that UI. Error events are suppressed with the group
(see `Suppression and hit counters`_). A lane that is not in a LOCKED group
delivers no bits and therefore no error events, while its checker goes on
counting.

A lane that carries only a PRBS signal is placed in a one-lane group with
``marker_mask`` 0 and ``marker_period`` 0. A marker without compared bits hits
in the first valid word that the search compares, so the group locks on that
word, its lane is the reference lane and is never shifted, and the marker
monitor is off. The hit is at the lowest end offset whose window does not reach
back before the lane's first valid word after reset (see `Marker hits`_). That
is offset 0, and the byte phase (1 - L) mod 32 for the effective marker length
L, except in the lane's first word after reset (and its second for L above 32),
where it is offset L - 1 or L - 33 and the byte phase is 0. The first aligned word follows after the settle interval as
for every group. With a valid word in every cycle, the stage-3 register that
first shows LOCKED, loaded 19 edges after the first edge at which the deskew
samples ``enable`` as 1, also carries the first aligned word.

Groups
======

Group g contains the lanes ``first_lane`` to ``first_lane + lane_count - 1``.
A lane belongs to at most one enabled group. A lane in no enabled group delivers
no bits, and its matchers do not hit.

.. list-table:: Group settings (not shadowed)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``enable``
     - 1
     - Start alignment. Clearing it disables the group at once.
   * - ``auto_realign``
     - 1
     - Return to SEARCH after a loss of alignment.
   * - ``first_lane``
     - 4
     - Lowest lane of the group.
   * - ``lane_count``
     - 5
     - Number of lanes, 1 to 16.
   * - ``marker``
     - 64
     - Alignment marker.
   * - ``marker_mask``
     - 64
     - Marker bits that are compared (1 compares).
   * - ``marker_len``
     - 7
     - Marker length, 8 to 64. A value below 8 acts as 8 and one above 64 as
       64.
   * - ``marker_period``
     - 16
     - Marker repetition in aligned words. 0 turns the marker monitor off.

The settings of a group are written while it is disabled. A write to the
settings of an enabled group is ignored, except that clearing ``enable`` takes
effect. Setting ``enable`` is refused when the lane range leaves the lanes that
exist (``first_lane + lane_count > NUM_LANES``), when ``lane_count`` is 0, or
when the range overlaps an enabled group. Then ``overlap_refused`` is set.
It is also refused when ``marker_period`` is nonzero and below 20, and then
``period_refused`` is set. When both rules are broken, only
``overlap_refused`` is set. A refused enable leaves the group DISABLED, and the
APB write completes without error. The other fields written by the same write
take effect. Both status bits are sticky and write-one-to-clear. The
``enable`` field keeps the value written, so software retries a refused enable
by writing ``enable`` as 0 and then as 1. A group counts as enabled for its own
setting writes while its ``enable`` field is 1, also after a refused enable, so
software writes ``enable`` as 0 before it corrects a refused group and then
writes it as 1. For the overlap check of another group only a group that is
not DISABLED counts. The reference lane is reported as an absolute lane
number.

Alignment
=========

States
------

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - State
     - Code
     - Behaviour
   * - DISABLED
     - 0
     - No search, no aligned words.
   * - SEARCH
     - 1
     - The lanes look for the marker. No aligned words.
   * - SETTLE
     - 2
     - All lanes have hit. The reference lane is chosen and the skew measured.
       No aligned words.
   * - LOCKED
     - 3
     - The aligned stream is delivered. The flag ``lost`` is set after a loss
       of alignment when ``auto_realign`` is 0.

Setting ``enable`` moves the group from DISABLED to SEARCH. The search then
leads to SETTLE and SETTLE to LOCKED, and a failed attempt returns to SEARCH.

Marker hits
-----------

A lane hits at end offset o of one of its ingress words when the ``marker_len``
bits of the lane that end at bit o match the marker. They match when, for each
k below ``marker_len`` with ``marker_mask`` bit k set, marker bit k equals the
k-th of these bits. The window can reach back over the lane's two previous
valid words, and a window that reaches back before the first valid word after
reset does not hit. The hit cycle is the sampling edge of the word that holds o.
When several offsets of one word hit, the lowest one counts. The marker's first
bit lies ``marker_len`` - 1 bits before o, possibly in an earlier word.

Search
------

A search starts in reference cycle S. For an enable or realign written at edge
W, S is W, and after a failed attempt S is the cycle after the failure. Marker hits of reference
cycles S and later count. The first hit on any lane, in cycle t_first, opens
the search window. Each lane of the group must hit in one of the cycles
t_first to t_first+10. A lane that hits again keeps its first hit. The lock
cycle t_lock is the cycle of the first hit of the last lane to hit. A one-lane
group locks on its first hit.

A hit does not count when the lane dropped any of the three valid words
before its hit word (see `Deskew FIFO`_). With the hit word, these are the
most that the lane's FIFO must hold from the word before the marker's first
bit, and the FIFO stores no dropped word, so the rule keeps every counted hit
on words that the lane stored in order. The hit word itself is never dropped,
because a group drops words only while it is held and a search starts in the
cycle of its realign. The lane waits for a later hit instead, usually the
next marker instance, and the group locks later, or the attempt ends with
``error_event`` when the search window closes first. This affects only a
search that a realign command starts within three valid words after a drop.

If some lane has not hit by the end of cycle t_first+10, ``error_event`` is set
and a new search starts in cycle t_first+11.

Settle and reference lane
-------------------------

For lane l, let b_l(t) be the number of bits received on lane l from the first
bit of the marker instance it hit up to and including its word sampled at edge
t. In each cycle t from t_lock+1 to t_lock+16, each lane whose b_l(t) equals
the minimum of b over the group scores one point. The reference lane is the lane with the
most points, and the lowest-numbered such lane on a tie. Scoring over the whole
interval picks the lane that is latest most of the time, so a valid gap on one
lane in one cycle does not choose the wrong lane.

The byte phase p of the group is the offset, in its ingress word, of the first
bit of the reference lane's marker instance.

Skew report and limit
---------------------

At t_end = t_lock+16 the skew of lane l is

``skew_l = b_l(t_end) - b_ref(t_end)``

in UI. It is 0 for the reference lane and positive for a lane whose bits arrive
earlier. The measured value contains the wander of that moment. If any
``|skew_l|`` exceeds 320 (the 256 UI skew limit plus the 64 UI wander
allowance), ``error_event`` is set and a new search starts in cycle t_end+1.
Otherwise the group is LOCKED from cycle t_end+1. When ``enable`` is cleared at
edge t_end+1, the group is DISABLED from that cycle and ``error_event`` is not
set.

The skew registers are updated at each t_end, whether the attempt passed or
failed. Each holds a 10-bit two's complement value, saturated to -512 and 511,
and reads 0 after reset.

Aligned stream
--------------

Number the valid ingress words of the reference lane. Aligned word n of lane l
holds the 32 bits of lane l that were transmitted with bits 0 to 31 of the
reference lane's ingress word n, where two bits are transmitted together when
they lie at the same distance from the first bits of their lanes' marker
instances. The reference lane is not shifted. Bit k of an aligned word is
therefore the same transmitted UI on all lanes of the group, and aligned word
boundaries fall on the reference lane's word boundaries. The locked marker
instance begins at offset p of aligned word m0.

The words of the settle interval are discarded. The stream of the group begins
at bit F(t_end), the frontier at the last settle edge, so the bits that complete
from edge t_lock+17 on are delivered. Windows, histories and the byte stream
begin at that bit, and the first window after the lock is marked ``first``. The
aligned word that holds the stream's first bit is the first aligned word whose
reference cycle is t_lock+17 or later. It is the first aligned word delivered,
and it is marked ``first`` too. When F(t_end) lies inside that word, its bits
below F(t_end) are delivered with the word but are never events.

From then on, as long as the group stays LOCKED, its bits are delivered in
their reference cycles, in order and without loss or duplication, and aligned
word n of all its lanes is delivered together in T(n). A reference cycle with
c = 0 is a gap of the group.

Deskew FIFO
-----------

Each lane holds at most 16 unread words. A lane overflows in reference cycle T
when it holds 17 or more unread words in T, counting its words sampled up to
and including edge T. In LOCKED the overflow is a loss of alignment, and in
SEARCH or SETTLE it ends the attempt as an alignment error (``error_event``,
new search in the next cycle). A LOCKED group with ``auto_realign`` 0 goes on
reading its stored words after the loss, so its word of T is dropped and the
stored words stay. The lane's next words then follow its stored words, and it
overflows again in every cycle in which a word arrives at 16 unread words. In
every other case the word of T is kept, because the group discards its stored
words and the search that starts in T+1 can find a marker that begins in the
word of T. With the PHY inside the limits
below, the FIFO neither overflows nor underflows. The pop rule does not read an
empty FIFO, but an underflow would be treated as a loss of alignment too.

While the group is LOCKED, the unread words of a lane are its valid words that
hold a bit of aligned word n or of a later aligned word, where n is the first
aligned word that the group has not delivered before reference cycle T. The
words of aligned word n therefore still count in T when word n is delivered in
T.

Before LOCKED, a lane holds no unread word until its marker hit. From the hit
on, its unread words are the words from the one before the word holding the
first bit of its marker instance, because that word serves as the previous
word of the first shift. In each SETTLE cycle the group discards the same
number of words from every lane, the smaller of 7 and one less than the
fewest unread words of any of its lanes in that cycle, and the discarded words
stop counting from the next cycle.

What the PHY must guarantee
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Requirement
   * - Rate
     - The lanes of a group carry the same bit rate, at most one word per lane
       per cycle.
   * - Skew
     - 0 to 256 UI between any two lanes of a group.
   * - Wander
     - Over any interval of cycles, the numbers of valid words of two lanes of
       a group differ by at most 2 (64 UI).
   * - Marker
     - The marker appears on all lanes of a group at the same transmitted
       position, every ``marker_period`` words when the monitor is used.

   * - Valid rate
     - During a search, at least 8 valid words in any 10 consecutive cycles on
       every lane, so that a 256 UI skew fits the search window. Once locked,
       gaps may come at any rate within the wander bound.

Behaviour outside these limits is defined by the rules of this document, but
the group will usually fail to align or will lose alignment. A skew above the
limit is refused only when the marker period exceeds (s + 320) / 32 words for
a skew of s UI. With a shorter period the lanes can pair on different marker
instances whose measured skew falls inside the limit.

Marker monitor and loss of alignment
------------------------------------

With ``marker_period`` P nonzero, each lane of a LOCKED group must show the
marker starting at offset p of aligned words m0 + P, m0 + 2P and so on, where
aligned words are counted as valid words of the reference lane. The check
compares ``marker_len`` bits with ``marker_mask`` as in the search, and may
extend into the next two aligned words.

.. list-table:: Causes of a loss of alignment
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - Detection cycle T_d
   * - Marker mismatch on any lane (missing, moved, bit slip)
     - Reference cycle of the aligned word holding the last bit of the
       expected marker.
   * - A lane of the group goes down
     - Reference cycle in which the lane goes down.
   * - FIFO overflow or underflow
     - Reference cycle of the ingress word that did not fit (overflow) or of
       the failed pop (underflow).

On a loss the group's ``loss_event`` status is set (sticky, write-one-to-clear,
interrupt source). The group's events of reference cycles T_d and later are
suppressed and counted (see `Suppression and hit counters`_). Events between a
bit slip and its detection are not suppressed. This includes every event that
completes before T_d, also when its bits lie after the expected marker.

With ``auto_realign`` = 1 the group delivers the bits of T_d with their events
suppressed and returns to SEARCH in cycle T_d+1, which counts as the start S
of the new search. With ``auto_realign`` = 0 the group stays LOCKED with
``lost`` set. Its words keep flowing, and all its events are suppressed and
counted until a realign command restarts the search. While ``lost`` is set
the monitor makes no further checks.

A realign command written at edge W restarts the search of an enabled group in
reference cycle W, from any state other than DISABLED, and clears ``lost``.
The group delivers no bit and no aligned word of reference cycle W or later
until it is LOCKED again. Clearing ``enable`` at edge W returns the group to
DISABLED in the same way and clears ``lost``. The sticky status bits keep their
values. An aligned word whose first bits were delivered before a realign, a
disable or a return to SEARCH is never delivered whole, so no capture entry
holds it (see `Capture buffer`_).

Positions and timestamps
========================

Each group has a UI count that keeps running while the group searches. Let
c_f(T) be 32 times the number of valid words that the group's first lane has
sampled from reset up to and including edge T, and let λ be the skew of the
first lane measured at the last t_end of the group, or 0 when there has been
none since reset. λ changes from reference cycle t_end+1 on. The value
``first_lane_ui(T)`` of the group, 48 bits and wrapping, is:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Group in reference cycle T
     - ``first_lane_ui(T)``
   * - LOCKED, word delivered
     - Index of the first lane's aligned bit 0 of that word, counted in bits
       received on the first lane since reset (the first bit after reset has
       index 0).
   * - LOCKED, no word
     - The index that bit 0 of the next aligned word will have. After a
       delivered word this is that word's value plus 32.
   * - Any other state
     - ``c_f(T) - λ``

While the group stays LOCKED the value advances by exactly 32 for each
delivered word. When the first lane of a group held lost drops words (Deskew
FIFO), the words it drops are not counted, so until the group leaves LOCKED
the value is lower than the received-bit index of the first rows by 32 for
each dropped word. A new lock counts every received bit again.

At the arm cycle Ta (arm, or rearm while ``segmented`` is 0, see `Arm
states`_) each group g takes the anchor ``A_g = first_lane_ui(Ta)``. For a locked group that is the index of bit 0 of
the group's first aligned word at or after Ta, so UI 0 of a timestamp is that
bit.

Let n be the first aligned word that the group has not delivered before
reference cycle T, so that ``first_lane_ui(T)`` is the index of its bit 0 in
both LOCKED rows of the table. The word offset of the group is
e(T) = F(T-1) - 32n, 0 to 31, which is the offset in word n of the first bit
not delivered before T. The position of group g at window position i of
reference cycle T is

``U_g(T,i) = first_lane_ui(T) - A_g + e_g(T) + max(0, i - s_g(T))``

modulo 2^48. A group outside LOCKED has s = 32, e = 0 and phase 0, so its
position is ``first_lane_ui(T) - A_g`` at every i. A LOCKED group in a gap
(s = 32) has the position of the next bit at every i. In steady state s and e
are 0, and the position is ``first_lane_ui(T) - A_g + i``.

The positions from s up name their own bits. A position below s names a bit
delivered in an earlier cycle and takes the position of the first new bit, so
positions never decrease while the group stays LOCKED. The timestamp of an
event at window position i of reference cycle T on group g is ``U_g(T,i)``. For
a group that has been LOCKED since Ta, ``U_g(T,i)`` modulo 32 is the aligned
offset of position max(i, s). Positions can step at the change into LOCKED,
because the value before it is an estimate, and a group armed before its first
lock can show timestamps that wrap below zero by up to the first lane's lead.
Software that needs clean timestamps arms after the groups it uses are LOCKED.

Lane matchers
=============

Matcher m (0 to ``4 * NUM_LANES - 1``) belongs to lane m div 4. Its settings are shadowed.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``pattern``
     - 64
     - Pattern, bit k compared with window bit k.
   * - ``mask``
     - 64
     - Bits that are compared (1 compares).
   * - ``length``
     - 7
     - Window length, 8 to 64. A value below 8 acts as 8 and one above 64 as
       64.
   * - ``not_equal``
     - 1
     - Hit on a difference instead of on equality.

The window at position i of reference cycle T is the ``length`` bits of the
lane's aligned stream that end with the bit at window position i. Window bit k,
with k = 0 the earliest, is compared with pattern bit k for each k below
``length`` whose mask bit is set. In equal mode the matcher hits when all
compared bits are equal, and in not-equal mode when at least one compared bit
differs. A matcher whose mask has no set bit within its length never hits in
either mode, which includes every matcher left at its reset value.

History advances by the c new bits of each cycle, so a window spans group gaps
and can reach over three aligned words. A window that reaches back before the
first bit of the group's stream after lock does not hit. The matcher produces a
32-bit hit vector per reference cycle in which bit i is a hit of the window
ending at position i. Only windows that end on a new bit are compared, so bits
below s are 0 and each window is compared once.

Chained lane pairs
------------------

Matchers 4l + 2k (the head) and 4l + 2k + 1 (the tail) of lane l, for k = 0
and 1, form a pair. The ``chain`` bit of the tail's setup joins them into one
matcher of 65 to 128 bits. It is shadowed with the rest of the setup and is
reserved in the setup of an even matcher.

While the active setup of the tail has ``chain`` set, the tail compares 64 bits
whatever its ``length`` holds. The head length Lh is the head's ``length``
taken as 1 to 64, where 0 acts as 1 and a value above 64 as 64. The pair window
at position i is the 64 + Lh bits that end with the bit at position i.

* The newest 64 bits of the window are compared with the tail's pattern and
  mask, exactly as a 64-bit matcher compares its window.
* The oldest Lh bits, which end 64 UI before the end of the window, are
  compared with the head's pattern and mask as a matcher of length Lh compares
  its window.

The pair differs when a compared bit of either half differs. The tail's
``not_equal`` selects the mode, so an equal pair hits when neither half
differs and a not-equal pair hits when either half does. The head's
``not_equal`` is ignored. A pair in which neither half has a compared bit
never hits. A window that reaches back before the first bit of the group's
stream does not hit, so a pair hits only once the group has delivered 64 + Lh
bits ending at the hit.

The pair's hits appear in the tail's hit vector and are counted by the tail's
hit counter. The head's hit vector stays zero, so its counter does not count.
The setup of both halves is taken at the same commit and applies to whole
windows from the commit cycle on, as for a single matcher. Both halves are
compared on the aligned history and never on an earlier result of the head, so
a window that straddles the commit is compared entirely under the new setup.

For example, a head of length 1 with mask 1 and pattern 1, chained to a tail
with mask and pattern all ones, hits at a position when the 65 bits ending
there are all ones. Its head bit lies 64 UI before the bit at that position.

Group matchers
==============

Byte stream of a group
----------------------

Bytes are framed by the group's marker, so they begin at the offsets that are
congruent to p modulo 8. In each aligned word each lane completes four bytes,
which end at the offsets

``e_i = ((p + 7) mod 8) + 8 i``, for i = 0 to 3.

When p mod 8 is not 0, the byte that ends at e_0 began in the previous aligned
word. Within a lane the completed bytes of a word are numbered 0 to 3 in the
order of e_i.

A group of N lanes completes 4N bytes per aligned word. Byte j of the group
word (j = 0 to 4N-1) is byte ``j div N`` completed by lane
``first_lane + (j mod N)``, and it ends at offset ``e_(j div N)``. The
de-striped stream of the group is these bytes in order of j, word after word,
each byte with its bits in time order. A byte is delivered in the reference
cycle of its last bit, at that bit's window position. The frontier is common to
the lanes of a group, so bytes of different lanes that end on one bit are
delivered together. A byte that began before the first bit of the group's
stream is invalid.

For example, with N = 2 and p = 3 the bytes end at offsets 2, 10, 18 and 26.
Byte 0 is the first lane's byte ending at offset 2 (it began at offset 27 of
the previous word), byte 1 is the second lane's byte ending at offset 2, byte 2
is the first lane's byte ending at offset 10, and byte 7 is the second lane's
byte ending at offset 26.

Matching
--------

Each of the 8 group matchers has the fields of a lane matcher and a ``group``
field (2 bits) that binds it to one group, all shadowed. Its length is in whole
bytes. It is taken as 8 to 64 as for a lane matcher and then rounded down to a
multiple of 8.

At byte j of a group word the window is the ``length`` bits of the
de-striped stream ending with the last bit of byte j. The compare is the one of
a lane matcher. The window can reach back over two previous group words, and a
window that contains an invalid byte does not hit.

A hit at byte j is an event of the reference cycle in which the byte's last
bit is delivered, at that bit's window position. Bytes of different lanes that
end at one position are simultaneous, so several byte hits can fall on one
position. The group matcher's 32-bit hit vector has bit i set when at least one
of its byte hits ends at position i, and the sequencer sees that as one
occurrence. The hit counter of a group matcher adds all byte hits.

Chained group pairs
-------------------

Group matchers 2k (the head) and 2k + 1 (the tail) form a pair, joined by the
``chain`` bit of the tail's setup as for lane matchers. While the tail's active
setup has ``chain`` set, the tail compares 64 bits, and the head length Lh is
the head's ``length`` taken as 8 to 64 and rounded down to whole bytes, so a
pair compares 72 to 128 bits. The head follows the tail's ``group`` and its own
``group`` is ignored.

At byte j of a group word the pair window is the 64 + Lh bits of the
de-striped stream that end with the last bit of byte j. Bytes j-7 to j are
compared with the tail's pattern and mask, and the Lh / 8 bytes that end with
byte j-8 with the head's, each as a single group matcher compares its window.
A window that contains an invalid byte does not hit, and a window of a
one-lane group can reach back over four earlier group words. The mode, the
rule for a pair without compared bits and the counters are those of a lane
pair. The pair's byte hits are those of the tail, at the window positions of
the bytes' last bits, and the tail's hit counter adds them.

Dictionary
==========

Tables and lookup
-----------------

The dictionary holds four tables, one for each pattern length L of 16, 32, 48
and 64 bits. Each table has 512 entries as two halves of 256. An entry holds a
valid bit, a pattern of L bits and an 11-bit pattern ID. A pattern can only sit
at one of its two candidate slots, ``h0(P)`` in half 0 and ``h1(P)`` in half 1.

The dictionary searches the de-striped stream of one group (``dict_group``) at
four byte positions per cycle (``dict_position[0..3]``, 6 bits each, default 0,
1, 2 and 3). Both settings are shadowed. Lookup port k takes byte
``dict_position[k]`` of each group word in the reference cycle in which the
byte's last bit is delivered, forms the windows of 2, 4, 6 and 8 bytes that end
with that bit, and looks each one up in the table of its length. A table hits
when a valid entry holds a pattern equal to the window. The port reports the
longest length that hits, with its ID, as an event at the window position of
the byte's last bit. A window that contains an invalid byte does not hit, and a
position of 4N or more gives no hits. The four ports work independently and can
name the same position.

The bytes of a position follow the current ``first_lane`` and ``lane_count`` of
the dictionary group, because the group settings are not shadowed. A group that
is disabled and enabled again with another ``lane_count`` is searched in the
byte order of its new N from the first bit of its new stream, without a commit,
and a position of 4N or more for the new N gives no hits.

Hashes
------

Let w be the window or pattern, bit 0 the earliest, of length L. Then

* ``fold8(w)`` is the XOR of the window's consecutive 8-bit chunks. Its bit
  i is the XOR of ``w[8c + i]`` over c = 0 to L/8 - 1.
* ``fold7(w)`` is the XOR of consecutive 7-bit chunks of the window without
  its first bit, the last chunk padded with zeros. Its bit i is the XOR of
  ``w[1 + 7c + i]`` over all c with ``1 + 7c + i <= L - 1``.
* ``h0(w) = fold8(w)``.
* ``h1(w) = fold8(w) XOR (fold7(w) << 1)``, 8 bits, with bit 0 of the shifted
  term 0.

Both folds of the whole window would keep its parity, so their XOR would reach
only the 128 even indexes. Leaving the first bit out of ``fold7`` gives
``h1(w)`` the parity of ``w[0]``, and all 256 indexes are reachable.

For L = 16 and w = 0x1234, ``fold8`` is 0x34 XOR 0x12 = 0x26. Without its first
bit the window is 0x091A, whose 7-bit chunks are 0x1A, 0x12 and 0x00, so
``fold7`` = 0x08, and ``h1`` = 0x26 XOR 0x10 = 0x36.

Commands
--------

The insert engine takes one command at a time from the register file. The
fields ``dict_table`` (0 to 3 for 16 to 64 bits), ``dict_pattern`` (64 bits,
bits at and above L ignored) and ``dict_id`` are written first, and the write
of ``dict_op`` starts the command. The engine sets ``dict_busy`` while it
works, and on completion writes ``dict_result`` and ``dict_moves`` and sets the
``dict_done`` interrupt status.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Command
     - Action
   * - Insert
     - If the pattern sits in either candidate slot, whatever its ID, nothing
       changes and the result is *present*. Otherwise the entry is placed in
       the free slot ``(0, h0)`` or, if that is taken, ``(1, h1)``, with 0
       moves. When both are taken, a cuckoo path is searched as described
       below.
   * - Delete
     - The entry holding the pattern is made invalid and the result is *done*.
       If neither candidate slot holds it, the result is *not found*.
   * - Clear
     - All entries of the four tables are made invalid. The result is *done*.

.. list-table:: Result codes
   :header-rows: 1
   :widths: 15 20 65

   * - Code
     - Name
     - Meaning
   * - 0
     - done
     - The command succeeded.
   * - 1
     - present
     - Insert refused, the pattern is already in the table.
   * - 2
     - failed
     - Insert found no path, and the table is unchanged.
   * - 3
     - not found
     - Delete found no such pattern.

A path starts at a candidate slot S_0 of the new entry. The occupant of S_i
would move to its own alternate slot S_(i+1), the slot of its pattern in the
other half. Step i (1 to 32) reads S_i. When S_i is free, the path has i moves.
When S_i equals one of S_0 to S_(i-1), the path revisits a slot and is
rejected. When S_32 is taken, the path is too long and is rejected. The path
from ``(0, h0)`` is tried first. When it is rejected, the path from
``(1, h1)`` is tried, and when both are rejected the insert fails. No entry is
written while paths are searched.

A path that succeeds is executed backwards. The occupant of S_(i-1) is written
to S_i, then the occupant of S_(i-2) to S_(i-1), and so on, and at last the new
entry is written to S_0. Each write overwrites the source of the move before
it, so an entry sits in at least one slot in each cycle, and two slots
hold the same entry for a while. ``dict_moves`` reports the steps read over
the paths tried, from 0 to 64, for a failed insert as well as a placed one.

Lookups keep running during a command. A lookup may see the table before or
after each write, but does not miss an entry that was present before the command
and is present after it. Commands change the tables for lookups of all
reference cycles that begin after ``dict_busy`` has fallen.

Cross-trigger inputs
====================

Input i takes its value for reference cycle n either from its pin, sampled at
edge n, or from receive link i of the cross-trigger link (see `Release`_), and
gives an event of reference cycle n at window position 31. Its settings are
shadowed, and the setup of cycle n is the one committed at a commit cycle Tc of
n or earlier.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``enable``
     - 1
     - The input produces events.
   * - ``invert``
     - 1
     - Complement the input.
   * - ``edge_detect``
     - 1
     - Event on a rising edge only.
   * - ``source``
     - 1
     - 0 takes the pin ``xtrig_in[i]``, 1 takes receive link i.
   * - ``link_mask``
     - 4
     - The peer's trigger outputs that count when ``source`` is 1.

Let v(n) be the value of the source that the setup of cycle n selects. For the
pin, v(n) is ``xtrig_in[i]`` sampled at edge n. For the link, v(n) is the OR
over k of bit k of the released value r_i(n) of link i for cycle n AND bit k of
``link_mask``. Let x(n) be v(n), complemented when ``invert`` is set for
reference cycle n. With ``edge_detect`` = 0 the event is x(n). With
``edge_detect`` = 1 it is x(n) AND NOT x(n-1), where x(n-1) is v(n-1) of the
same source (the pin sampled at edge n-1, or r_i(n-1) with the ``link_mask``
of cycle n), complemented when ``invert`` is set for cycle n, whether or not
the input was enabled then. Each source thus keeps a previous value of its own.
A commit that changes ``invert`` gives no edge by itself, and a commit that
changes ``source`` gives an edge only when the new source rises at Tc. The pin
sample and the released value before the first ones after reset count as 0.

Cross-trigger link
==================

Each instance keeps a link time LT, an 8-bit cycle count. A sync pulse that
every instance samples at a known edge aligns the link times of the
instances. A trigger is sent with the link time of its output edge as its tag,
and every receiving instance releases it into its cross-trigger input at the
cycle whose link time is the tag plus the link latency L. A trigger whose
outputs pulse at edge t in one instance is therefore an event of reference
cycle t + L in every receiving instance with the same link time, and a level
that completes on it pulses its output at edge t + L + 18. The delay between the
instances does not enter, as long as it is at most L - 1 cycles.

LT(e) denotes the link time held after rising edge e. It is 0 in reset and
after edge R, and it advances by 1 modulo 256 at every edge, except at the load
edge of an aligning pulse. synced(e) denotes the ``synced`` flag after edge e.

Sync pulse
----------

``sync_in`` is a timed input. It is sampled straight into a flop without a
synchronizer, and it must meet the input timing of every other input (see
`Ports`_). The system must distribute it with the clock, as the system
reference of a deterministic-latency serial link is distributed, so that each
instance samples a given pulse at one fixed edge on every power-up. A constant
difference between the edges at which two instances sample one pulse is
cancelled by their ``sync_load`` values. Pulses must be low for at least one
sample between them, and periodic pulses must come a multiple of 256 cycles
apart. A pulse that misses the input timing can be taken one edge early or
late, and then the link times of the instances differ by a cycle. A later
pulse taken at the right edge sets ``sync_error`` when it is checked, and an
offset that stays shows in the message ages (see `Ages`_).

A pulse is a rising edge of the samples. Let q(s) be ``sync_in`` sampled at
edge s. A pulse is sampled at edge s when q(s) = 1 and q(s-1) = 0, where the
sample before the first one after reset counts as 0. A pulse wider than one
cycle is therefore one pulse. Edge s+1 is the load edge of the pulse, and its
pulse time P is LT(s) + 1 modulo 256, the value that LT takes at the load edge
without a load.

A pulse sampled at edge s is taken under the settings held after edge s. While
``sync_enable`` is 0, pulses are ignored. While it is 1, each pulse aligns, is
checked, or both:

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - ``continuous``
     - synced(s)
     - Pulse sampled at edge s
   * - 0 (one-shot)
     - 0
     - Aligns.
   * - 0 (one-shot)
     - 1
     - Is checked.
   * - 1 (continuous)
     - 0
     - Aligns.
   * - 1 (continuous)
     - 1
     - Is checked and aligns.

An aligning pulse loads the link time at its load edge, so LT(s+1) =
``sync_load``. The load changes the link time when P differs from
``sync_load``. A checked pulse with P different from ``sync_load`` sets the
``sync_error`` bit of ``LINK_EVENTS`` and interrupt status bit 18 at edge s+2.
The first alignment after reset or after ``sync_enable`` is set is never
checked. Every pulse taken while ``sync_enable`` is 1 loads its P into
``pulse_time`` at its load edge.

synced(e) is 1 when ``sync_enable`` was 1 after edge e-1 and either synced(e-1)
was 1 or the pulse sampled at edge e-1 aligned. The flag therefore rises at the
load edge of the first aligning pulse and falls at edge W+1 when a write
clears ``sync_enable`` at edge W. A write that sets ``sync_enable`` at edge W
lets the pulse sampled at edge W align.

Transmit
--------

The link outputs are registered at the same edge t as ``trig_valid``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value after edge t
   * - ``xlink_tx_valid``
     - 1 when synced(t) is 1 and any bit of ``trig_valid`` is 1 after edge t
   * - ``xlink_tx_mask``
     - the four ``trig_valid`` bits after edge t when ``xlink_tx_valid`` is
       1, otherwise 0
   * - ``xlink_tx_tag``
     - LT(t) when ``xlink_tx_valid`` is 1, otherwise 0

An instance sends at most one message a cycle, and none while it is not synced
or in reset. A trigger at the load edge of an aligning pulse is sent with the
new link time, and one at the edge at which ``synced`` rises is sent.

Receive
-------

Each cross-trigger input i has receive link i, with the inputs
``xlink_rx_valid[i]``, ``xlink_rx_mask[i]`` and ``xlink_rx_tag[i]`` and the
enable ``rx_enable[i]``. A message is a sample of ``xlink_rx_valid[i]`` as 1.
No register lies between the inputs and the ring, so a message sampled at edge
a is judged at edge a on LT(a), the link time after any load at that edge. Its
age is LT(a) minus its tag, modulo 256. The message is on time when its age is
at most L - k, with the release pipeline k = 1, that is at most L - 1. The
enable and L are taken as held after edge a-1, and synced as synced(a).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Message sampled at edge a
     - Outcome
   * - ``rx_enable[i]`` 0
     - Ignored. Not counted, no age taken.
   * - Enabled, synced(a) 0
     - Dropped and counted. No age taken.
   * - Enabled, synced(a) 1, age L or more
     - Late. Dropped and counted, age taken.
   * - Enabled, synced(a) 1, age at most L - 1
     - On time. Its mask is ORed into slot (tag + L) modulo 64 of the ring
       of link i at edge a, and its age is taken.

A tag ahead of the link time gives an age near 256 and is late. A message with
a mask of 0 is judged like any other and releases nothing.

Release
-------

Each receive link has a ring of 64 slots of 4 bits. The released value r_i(n)
of link i for reference cycle n is the slot LT(n-1) + 1 modulo 64, which is
read in cycle n-1 and loaded into the release register at edge n, at the stage
of a pin sample. The slot is cleared at that edge. Without a load at edge n
the slot is LT(n) modulo 64. An on-time message of tag T is therefore released
in the cycle n with LT(n) = T + L modulo 256, between 1 and L cycles after its
sampling edge.

For two instances with the same link time, a trigger at edge t of the sender
is sampled at edge t + d by the receiver, where d is the delay of the link in
cycles (1 or more), with the age d. It is on time for d up to L - 1 and is
released in reference cycle t + L for every such d, so the delay of each
message may differ from the last. Messages that reach one slot are merged by
OR and released together.

Clears and drops
----------------

A load that changes the link time at edge s+1 clears every ring at that edge
and drops every message that the rings hold, since their slots belong to the
old time. This includes the slot P that is read for the release register at
edge s+1, so the released value of every link for reference cycle s+1 is 0. A
message sampled at edge s is judged on the old time and, when on time, is
written at edge s and dropped at edge s+1. A message sampled at the load edge
itself is judged on the new time. A load that leaves the link time unchanged
clears nothing.

A write that clears ``rx_enable[i]`` at edge W leaves the messages sampled up to
edge W to be judged as on an enabled link. The ring of link i is cleared at
edge W+1 and stays empty while the link is disabled, and r_i(n) is 0 for n of
W+1 and later. The messages that the disable clears are not counted.

A dropped message counts 1, and at a clear by a load each occupied slot counts
1, so messages merged into one slot count once. Each link has a 16-bit drop
count that saturates at 65,535. The drops of edge a are in the count, set the
link's ``drop`` bit of ``LINK_EVENTS`` and set interrupt status bit 19 at edge
a+2. A ``clear_drops`` command written at edge W sets the count to the drops
of edge W-1, so the drops of edge W-1 and later are counted after the clear.

Ages
----

Each link keeps the smallest and the largest age of the messages judged while
it is enabled and synced, on time or late, since its ages were cleared, and
``age_seen`` shows whether there was any. The age of a message sampled at edge
a is in ``min_age`` and ``max_age`` from edge a+1. A ``clear_ages`` command
written at edge W clears them at edge W+1, where they keep only a message
sampled at edge W. Reset clears them too.

With link times aligned, the age of a message is the delay of its link in
cycles. When the link time of the receiver runs c cycles ahead of the sender's,
every age on that link grows by c and every age on the link back shrinks by c.
With equal delays both ways, half the difference between the ages of the two
directions is therefore the error of ``sync_load``.

Settings and reads
------------------

The link settings (``sync_enable``, ``continuous``, ``sync_load``,
``rx_enable`` and L) are not shadowed. A write at edge W applies to the pulse
sampled at edge W and later pulses, and to the messages sampled at edge W+1 and
later. L can be written only while every ``rx_enable`` bit is 0, and only with
a value of 2 (k + 1) to 63. Any other write of ``LINK_LATENCY`` is refused with
``pslverr`` and leaves L unchanged, so no message meets two values of L.
Instances that listen to one sender must have one L for their releases to
coincide.

A read that completes at edge W returns the status of the link as it was after
edge W-3, so ``link_time`` reads LT(W-3).

Reset
-----

A reset of the instance clears its link time, rings, drop counts, ages and
release registers, leaves it unsynced with ``sync_enable`` and every
``rx_enable`` at 0, and holds its link outputs at 0. Messages and pulses that
arrive during the reset are ignored. A reset of one instance alone leaves its
peers as they are. They keep their link time and ``synced``, their messages
to the instance that was reset are ignored until software enables its links
again, and it sends nothing until it is synced again. After software sets its
``sync_enable`` again, the next pulse aligns it, while peers in one-shot mode
only check that pulse. Periodic pulses a multiple of 256 cycles apart therefore
bring it back to the common link time without moving the others.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Pulse sampled at edge s and a message in the same cycle
     - The message of edge s is judged on the old time. When the load changes
       the link time it is dropped at edge s+1 with the rest of the ring. A
       message of edge s+1 is judged on the new time.
   * - Pulse during a release
     - A load that changes the link time at edge s+1 gives the release value 0
       for cycle s+1 and counts the message of slot P as dropped. Releases from
       edge s+2 on follow the new time. A load that does not change it has no
       effect on releases.
   * - Trigger in the cycles around a load
     - A trigger up to edge s carries the old time, and one at edge s+1 or
       later the new time. In the first alignment nothing is sent before edge
       s+1.
   * - Link disabled with messages in its ring
     - The ring is cleared at edge W+1 without counting, and nothing more is
       released.
   * - Load that changes the link time at edge W+1 of such a disable
     - The ring is cleared and its messages are not counted.
   * - ``sync_enable`` cleared with messages in the rings
     - ``synced`` falls at edge W+1. The rings keep their messages and release
       them on time, and new messages are dropped while unsynced.
   * - Commit that changes ``source`` in the cycle of a release
     - The release of cycle Tc is taken under the new setup. With ``source``
       set to 1 at Tc it is an event of cycle Tc, and with ``source`` set to 0
       at Tc it is lost, because the slot is cleared as always.
   * - Write of L while a link is enabled, or of a value outside 2 to 63
     - Refused with ``pslverr``. L keeps its value.
   * - Write of ``rx_enable`` and a message at the completion edge W
     - The message is judged under the old enable.
   * - Checked pulse that is off, in continuous mode
     - ``sync_error`` is set and the pulse aligns, clearing the rings.
   * - Reset of one instance alone
     - See `Reset`_. An APB transfer in the first cycle after the reset is an
       ordinary access to the reset state.
   * - Drop or ``sync_error`` in the cycle of a W1C clear of its bit
     - The bit stays set.
   * - Drop count at 65,535
     - Stays there until ``clear_drops``.

Suppression and hit counters
============================

In a reference cycle in which a group is suppressed (from T_d of a loss until
the next search or disable), the hit vectors of the lane matchers of its lanes,
of the group matchers bound to it, the dictionary hits of the ports when it is
the dictionary group, and the PRBS error vectors of its lanes are forced to
zero before they reach the sequencer and the hit counters. Hit and error
vectors hold only the positions that are new in their cycle, so every hit is
counted once. The group's 32-bit suppressed counter adds the number of set bits
removed (lane and group matcher vector bits, and one per dictionary port hit).
Removed PRBS error bits are not added, because the checker's own error counter
counts them.

Each lane matcher has a 32-bit hit counter that adds the number of set bits in
its hit vector after suppression, and each group matcher one that adds its
byte hits after suppression. Counters count whether the sequencer is armed or
not, and saturate at 2^32 - 1. A counter adds the hits of reference cycle T at
edge T+11, and a clear command written at edge W sets it to the hits of
reference cycle W - 10, so the hits that meet the clear are kept and those of
cycle W - 11 and before are dropped. Reads and the clear commands are described
in `Counters`_.

Sequencer
=========

Level settings
--------------

Levels 0 to ``final_level`` are used. The fields below are shadowed.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``selector[0..3].kind``
     - 3
     - 0 lane matcher, 1 group matcher, 2 dictionary, 3 cross-trigger input,
       4 PRBS lane. Codes 5 to 7 are refused.
   * - ``selector[0..3].index``
     - 6
     - Matcher, input or lane number. A value beyond the kind's range is
       refused.
   * - ``selector[0..3].dict_id``
     - 11
     - ID value for a dictionary selector.
   * - ``selector[0..3].dict_id_mask``
     - 11
     - ID bits compared for a dictionary selector.
   * - ``truth_table``
     - 16
     - Row r is the level's condition for ``{s3, s2, s1, s0} = r``.
   * - ``count``
     - 32
     - Occurrences needed to complete. 0 acts as 1.
   * - ``min_distance``
     - 32
     - Minimum distance in UI from an advance entry.
   * - ``max_distance``
     - 32
     - Maximum distance in UI from the entry. 0 is no maximum.
   * - ``timeout``
     - 32
     - Cycles allowed in the level. 0 is no timeout.
   * - ``restart_level``
     - 3
     - Level entered after a timeout, a passed maximum or, in continuous mode,
       a trigger of this level. A level above
       ``final_level`` is entered as programmed, the levels above
       ``final_level`` then advance like any other, and level 7 acts as
       final.
   * - ``distance_group``
     - 2
     - Group whose positions measure the level's distances and timestamps.

The global settings are ``final_level`` (3 bits) and ``continuous`` (1 bit,
0 is single-shot).

Selectors and condition
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Kind
     - Index
     - Selector true at position i of reference cycle T
   * - Lane matcher
     - 0 to 63
     - Bit i of the matcher's hit vector.
   * - Group matcher
     - 0 to 7
     - Bit i of the matcher's hit vector.
   * - Dictionary
     - ignored
     - Some port hits at i with ``(id & dict_id_mask) == (dict_id &
       dict_id_mask)``. A port reports only its longest hit, so a shorter
       pattern behind a longer one is not seen.
   * - Cross-trigger
     - 0 to 3
     - The input has an event in T, at every i.
   * - PRBS lane
     - 0 to ``NUM_LANES - 1``
     - Bit i of the lane's PRBS error window after suppression.

The condition of level L at position i is

``cond_L[i] = truth_table[{s3,s2,s1,s0}] AND (b[i] OR i == 31)``,

where row 0 always counts as false and b[i] is true when any of the level's
selectors that is not a cross-trigger input is true at i. A cross-trigger input
alone therefore makes at most one occurrence per cycle, at position 31, and
together with bit-exact selectors it qualifies their positions. A selector that
is not used is best pointed at a matcher that never hits (mask 0) and left out
of the true rows.

A selector *appears* in the truth table when its bit is 1 in some row r other
than 0 that is true. The span of a selector is given below, from the setup
taken at the same commit.

.. list-table:: Selector spans
   :header-rows: 1
   :widths: 45 55

   * - Selector
     - Span in UI
   * - Lane matcher, not a chained tail
     - Its effective ``length``, 8 to 64 (also for a chained head)
   * - Chained lane tail
     - 64 + Lh, 65 to 128
   * - Group matcher, not a chained tail, or the dictionary
     - 64
   * - Chained group tail
     - 64 + Lh, 72 to 128
   * - Cross-trigger input or PRBS lane
     - 0

The effective minimum distance of level L is

``S_L = max(min_distance, 8, largest span of the appearing selectors)``.

It keeps the pattern that completes a level from overlapping the one that
completed the level before, and it limits a cycle to four advances.

Processing
----------

The sequencer has the state L (current level), E (entry position on the
distance group of L), the entry kind (ADVANCE or BOUNDARY), the occurrence count
c, the entry cycle te, a pending restart and the stopped flag. It handles the
events of one reference cycle at a time, in window position order from 0 to 31,
whatever their group. Events of different groups at one position are
simultaneous for it. Each clock cycle is a reference cycle, including cycles in
which no group delivers a bit. g denotes the distance group of the current
level, and all arithmetic on positions is modulo 2^48 with d compared unsigned.

::

   at the start of reference cycle T (armed, not stopped):
     if restart pending, or timeout[L] != 0 and T - te >= timeout[L]:
       L = restart_level[L]; kind = BOUNDARY
       E = U_g(T, 0); c = 0; te = T; restart pending = no
     for i = 0 to 31:
       d = U_g(T, i) - E
       if max_distance[L] != 0 and d > max_distance[L]:
         restart pending = yes; end of cycle T
       if cond_L[i] and (kind == BOUNDARY or d >= S_L):
         c = c + 1
         if c >= max(count[L], 1):
           report level L complete at i, group g, timestamp U_g(T, i)
           if L == final_level or L == 7:
             trigger
             single-shot: stopped = yes; end of cycle T
             continuous:  restart pending = yes; end of cycle T
           else:
             L = L + 1; kind = ADVANCE
             E = U_g(T, i) on the new level's group; c = 0; te = T

A few consequences follow.

* A BOUNDARY entry has no minimum distance, so a level entered at a boundary
  can count an occurrence at position 0. An ADVANCE entry needs d of at least
  S_L, which is at least 8. A position is at most one UI above the one before
  it, so each level completes at most once per cycle, and at most four levels
  advance in one cycle.
* A passed maximum ends the level's counting for the rest of the cycle, and a
  restart, by a maximum or after a continuous trigger, takes effect at the
  start of the next cycle. The cycles of a group follow its frontier, so a
  restart can land inside an aligned word, and later bits of that word are
  counted again (see the examples). The number of triggers that one transmitted
  stream gives, and the events lost after a passed maximum, can therefore depend
  on the valid gaps of the lanes. For the same reason up to five completions,
  and two of one level, can fall in one aligned word.
* A level entered in cycle te that has not completed by the end of cycle
  te + timeout - 1 restarts at the boundary of cycle te + timeout. A
  completion in the last cycle wins.
* d is the same at every position at or below the start s of the distance
  group, and at all 32 positions in a cycle in which that group has no new bit
  (s = 32), where the position is the next UI. An ADVANCE entry in such a cycle
  needs later bits to reach S_L.
* A negative d (a position that stepped back at a relock) is a very large
  unsigned number, so it meets any minimum and passes any maximum.
* E keeps the value it was given at the entry, also when the group delivered
  no bit in that cycle and U_g was the estimate before a lock, and d is
  formed anew at every position after the position steps. After a step back, d
  is negative up to the position at which U_g(T,i) reaches E again and then
  counts up from 0. An occurrence before that position therefore meets the
  minimum, and one after it needs d of at least S_L again. A set maximum has
  passed at the first negative d, so the level restarts at the next boundary.
  A step forward adds to d at every position. A timeout counts reference
  cycles, so no step of a position moves it. The rule is taken per position
  because the sequencer sees positions and no lock state, and it keeps every
  distance equal to the difference of the two timestamps that a report would
  carry.

Arm, disarm, rearm and commit
-----------------------------

Arm (or rearm) in reference cycle Ta takes the position anchors, enters level 0
as a BOUNDARY entry at Ta (E = U_g(Ta, 0), c = 0, te = Ta) and clears the
stopped flag. With the new anchors E is the word offset e of the distance group
at Ta, which is 0 when its frontier lies on a word boundary or the group is not
LOCKED. A rearm while ``segmented`` is 1 keeps the anchors (see `Arm states`_).
Events of reference cycles Ta and later are processed. Disarm in cycle Td stops
the processing from Td on, and completions of earlier cycles still reach the
outputs. A commit in cycle Tc while armed and not stopped enters level 0 as a
BOUNDARY entry at Tc (E = U_g(Tc, 0)), with the anchors unchanged. The commands
and their outcomes in each state are listed in `Arm states`_.

Examples
--------

In the first examples the frontier of distance group 0 lies on a word boundary
in every cycle shown, so each cycle delivers a whole aligned word, s = 0 and
position i is aligned offset i. U(T,0) = 1000, each level has count 1, no
maximum and no timeout, and the selectors not named point at a matcher that
does not hit.

*Four advances in one cycle, minimum met to the UI.* Levels 0 to 3 each select
one lane matcher of length 8 with only truth-table row 1 true, and
``min_distance`` is 0, so S = 8. ``final_level`` is 3. In cycle T the level-0
matcher hits at position 2, the level-1 matcher at 9 and 10, the level-2
matcher at 18 and the level-3 matcher at 26.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 64

   * - Position
     - Level
     - d
     - Outcome
   * - 2
     - 0
     - (boundary)
     - Completes. Level 1 entered with E = 1002.
   * - 9
     - 1
     - 7
     - Below S = 8, not counted (missed by one UI).
   * - 10
     - 1
     - 8
     - Completes (met exactly). E = 1010.
   * - 18
     - 2
     - 8
     - Completes. E = 1018.
   * - 26
     - 3
     - 8
     - Completes. Trigger at offset 26, timestamp 1026.

All four reports belong to reference cycle T, and a trigger output naming level
3 pulses after edge T+18.

*Restart in the next cycle.* Level 1 has ``max_distance`` 40 and
``restart_level`` 0, and level 0 completes at position 20 of cycle T, so
E = 1020. In cycle T+1 (U(T+1,0) = 1032) d is 12 + i. A level-1 hit at
position 28 (d = 40) still counts. At position 29 d = 41 passes the maximum, so
nothing more counts in T+1, and level 0 is entered at the boundary of T+2 with
E = 1064. A level-0 hit at position 0 of T+2 completes level 0, because a
boundary entry has no minimum.

*Gap of the distance group.* Level 0 completes at position 30 of cycle T, so
E = 1030 and level 1 has S = 8. Group 0 has no new bit in T+1 (s = 32), so
U(T+1,i) = 1032 and d = 2 at every position, and a level-1 event from another
group in T+1 does not count. In T+2 (U = 1032 + i) a level-1 hit at position 6
(d = 8) completes the level.

*Step back at a relock.* Level 1 has S = 24 and no maximum. Level 0
completes at position 3 of cycle T, in which group 0 is not LOCKED and
U(T,i) = 128, so E = 128. The group locks with its stream starting on a word
boundary at UI 127, and all 32 positions of T+1 are new. In T+1 d is negative at
position 0, 0 at position 1 and 16 at position 17, so a level-1 hit at 17 does
not count and one at 26 (d = 25) completes the level with timestamp 153. A
level-1 hit at position 0 of T+1 would have completed it there.

*Cross-trigger with a matcher.* Level 0 has s0 = cross-trigger input 0 and
s1 = lane matcher 5, rows 1, 2 and 3 true, and count 3. Input 0 has one event
in cycle T. With no hit of matcher 5, the level counts one occurrence (position
31). With hits of matcher 5 at positions 4 and 9 of T, it counts occurrences at
4, 9 and 31 and completes at 31.

The last two examples place the frontier inside a word. Group 0 has lanes 0
and 1, and lane 1 leads lane 0 by 8 UI. After a valid gap of lane 1 it is one
word late, so in every later cycle c = 32 and the phase is 8. Cycle T then
holds bits 8 to 31 of aligned word n-1 at positions 0 to 23 and bits 0 to 7 of
word n at positions 24 to 31, and word n-1 is delivered in T.

*Frontier inside a word.* Level 0 completes on an event whose last bit is bit
3 of word n. The event lies at position 27 of T, at aligned offset
(8 + 27) mod 32 = 3. In T ``first_lane_ui`` is the index of bit 0 of word n-1,
e = 8 and s = 0, so the timestamp is ``first_lane_ui(T) - A + 8 + 27``, the
position of bit 3 of word n. Position 27 is at or above 32 - 8, so the
trigger's UI lies beyond the word delivered in T, and the capture's trigger
entry is the first entry of T+1 or later, which holds word n.

*Restart inside an aligned word.* The sequencer is continuous with
``final_level`` 0 and ``restart_level`` 0, and level 0 selects a lane matcher
of length 8 whose pattern ends at bits 3 and 20 of word n. The hit at bit 3
(position 27 of T) triggers, and the restart is pending for the rest of T. Cycle
T+1 holds bits 8 to 31 of word n and begins with a BOUNDARY entry, so the hit at
bit 20 (position 12 of T+1) triggers again. With the frontier on word
boundaries both hits lie in the one cycle of word n, and the second falls after
the first trigger in the same cycle, so the same stream gives one trigger.

Trigger outputs
===============

Output k has the shadowed settings ``enable`` and ``level`` (3 bits). Each
completion of that level in reference cycle T, while ``enable`` is set for
cycle T, gives one pulse.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value for a completion of reference cycle T at position i
   * - ``trig_valid[k]``
     - High between edges T+18 and T+19.
   * - ``trig_offset[k]``
     - ``(phase_g(T) + max(i, s_g(T))) mod 32``
   * - ``trig_timestamp[k]``
     - ``U_g(T,i)``
   * - ``trig_group[k]``
     - g, the level's ``distance_group``

A completion carries the level's distance group and its position on that
group, whatever the group of the event that completed the level. A completion
at a position below s of g, which an event of another group or a cross-trigger
input can give, takes the offset and position of the first new bit of g. In a
cycle in which g has no new bit (s = 32) both name the next bit of g, whose
offset is the phase. In steady state (s = 0, phase 0) the offset is i, and for
a group LOCKED since Ta the offset is always the timestamp modulo 32. A level
completes at most once per cycle, so an output never has two pulses for one
cycle. Two outputs may name one level. Each pulse sets the trigger interrupt
status bit of its output.

Capture and DMA
===============

Capture buffer
--------------

The capture buffer holds 2,048 entries. One entry is written for each
reference cycle in which at least one group delivers an aligned word. An entry
holds the aligned words of all lanes in that cycle (0 for a lane that
delivered none), a lane-valid mask, per-group flags, the reference cycle
relative to arm, and a trigger marker.

Capture is used when ``capture_enable`` is set at arm. The settings
``capture_enable``, ``segment_count``, ``pretrigger_depth`` and ``dma_base``
are read at arm, and writing them at other times affects the next arm.

The buffer is divided into S segments (S = ``segment_count``, 1, 2, 4, 8, 16
or 32) of E = 2,048 / S entries. Segment s owns the RAM entries s E to
s E + E - 1. Capture starts in segment 0 with the first entry of reference
cycle Ta or later, where Ta is the cycle of the arm. The i-th entry written to
a segment since it began (i from 0) is written to RAM entry s E + (i mod E),
so a segment is written circularly within its own entries. With S = 1 the
buffer is one segment of 2,048 entries.

The entry of a sequencer trigger (see `Processing`_) of reference cycle T is
the first entry whose reference cycle is T or later. When the trigger's
distance group delivered an aligned word in T and the completion lies at a
position i of 32 - phase or more, the trigger's UI lies beyond that word, and
the entry is the first entry whose reference cycle is T+1 or later.
When the distance group is LOCKED in T, the trigger's UI therefore lies in the
first word of that group at or after the trigger entry, which the records show
by their group-valid bits. The exception is a word that is never delivered
whole, because its group was realigned, disabled or returned to SEARCH while
the word was partly delivered. A trigger whose UI lies in such a word has no
captured word, and the next word of its group in the records is the first word
after the next lock, with its group-first bit set.

A segment's trigger is the first trigger of cycle Ta or later whose entry lies
in the segment, also in continuous mode, and its trigger marker is set. A
segment ends when E - D entries have been written from its trigger entry on,
the trigger entry included, where D is ``pretrigger_depth``. The next entry is
the first one of the next segment. The capture ends when segment S - 1 ends. A
segment then holds its trigger entry, the entries after it and up to D entries
before it.

A trigger whose entry lies in a segment that already has its trigger, or in a
segment that has ended, is not captured. It still drives the trigger outputs
and is counted in ``TRIGGERS_NOT_CAPTURED``. Because segments follow each
other in time, a trigger belongs to the segment that holds its entry, which is
the next segment when the previous one ended between the trigger's entry and
its decision. Triggers whose entry comes after the last entry of the capture
are neither captured nor counted.

When fewer than D entries were written to a segment before its trigger entry,
the segment holds only those. The entries held by a segment are the smaller of
D and the entries written before the trigger entry, plus E - D.
``capture_count`` reports the sum of the entries held by the drained
segments.

D may be 0 to E - 16 (2,032 at S = 1, 48 at S = 32). The trigger of reference
cycle T is decided in cycle T + 16, 12 cycles after an entry of cycle T reaches
the write stage and 11 cycles after one of cycle T+1, and the margin of 16
keeps the entries written in that time from overwriting the oldest pre-trigger
entries. For the same reason the last entry of a segment is known before it is
written. A write of ``pretrigger_depth`` above E - 16 for the current
``segment_count``, or of ``segment_count`` with a value that is not a power of
two from 1 to 32 or whose E - 16 is below the current ``pretrigger_depth``,
completes with ``pslverr`` and leaves the register unchanged. Software
therefore lowers D before it raises S.

Older entries of a segment are overwritten while it waits for its trigger, so
the drained records are in time order, but they are continuous only where a
segment's trigger came within D entries of the end of the previous segment. A
gap shows as a step in the records' reference-cycle field.

Segment table
-------------

When a segment ends, its row of the segment table is stored. The table has 32
rows, one per segment, and a row holds the values below. The rows are read
through ``SEGMENT_INDEX`` and the registers that follow it, and a row of a
segment that has not ended reads 0.

.. list-table:: Segment table row
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - ``entries_held``
     - Entries held by the segment, E - D to E.
   * - ``oldest_entry``
     - RAM entry of the oldest entry held, s E to s E + E - 1.
   * - ``offset``
     - UI offset of the segment's trigger.
   * - ``timestamp``
     - 48-bit UI timestamp of the segment's trigger.
   * - ``group``
     - Distance group of the segment's trigger.

The offset, timestamp and group are those of the completion report of the final
level that was the trigger, so they equal the values that a trigger output
naming that level carries. The trigger's UI lies in the first word of that
group at or after the segment's trigger entry (see `Capture buffer`_).
``segments_ended`` counts the ended segments of the capture. The end of every
segment sets the ``segment_done`` interrupt status bit.

The table, ``segments_ended`` and the S and D of a capture stay as they are
through its drain and until an arm starts a new capture, which clears the
table and ``segments_ended`` and sets ``TRIGGERS_NOT_CAPTURED`` to 0. An arm
that starts no capture changes none of them.

Capture state
-------------

``CAPTURE_STATUS`` shows the capture state. It is IDLE after reset and after a
capture is abandoned, RUNNING while a capture runs, DRAINING from the end of a
capture until the last write response of its drain, and DONE from then until
the next arm.

A segment ends with its last entry, the entry that completes the E - D
entries from its trigger entry. Tl denotes the reference cycle of the last
entry of a segment, and the capture ends with the last entry of segment
S - 1. Arm, rearm and disarm act on the capture at reference cycle W of their
completion edge, like every other command. An entry of a cycle before W
therefore still belongs to the capture that was running, and a segment has
ended before the command when its Tl is earlier than W. The ended segments of
a capture are always drained. A segment whose last entry has not been written
yet, for example one without a trigger, counts as ending after every command.

A rearm acts on the capture as an arm only while the ``segmented`` control
state is 0, which it is after every arm with ``capture_enable`` = 0 or S = 1.
After an arm with ``capture_enable`` = 1 and S above 1, and until the next arm
or disarm, a rearm acts on the sequencer alone. It changes nothing in the
capture, and the capture and its triggers keep Ta and the time origin of the
arm (see `Arm states`_). The word arm in this section includes every rearm
that acts as an arm.

The capture state, the table and the counts change at fixed edges, given in
the following table.

.. list-table:: Edges at which the capture status changes
   :header-rows: 1
   :widths: 45 55

   * - Cause
     - Edge and new value
   * - End of segment s below S - 1, last entry of cycle Tl
     - Tl + 5. Row s stored, ``segments_ended`` = s + 1, and the next entry
       is the first of segment s + 1. The ``segment_done`` event is in cycle
       Tl + 5, so its status bit reads 1 from edge Tl + 6.
   * - End of segment S - 1 (end of the capture), last entry of cycle Tl
     - Tl + 5. Row S - 1 stored, ``segments_ended`` = S, and DRAINING with
       ``capture_count`` of the drain. ``segment_done`` as above.
   * - Trigger of cycle T taken by a segment
     - None in the status. The segment's end is known from cycle T + 18.
   * - Trigger of cycle T not captured
     - T + 17. ``TRIGGERS_NOT_CAPTURED`` + 1, saturating at 2^32 - 1.
   * - Arm of cycle W while IDLE or DONE, or while RUNNING with no segment
       ended before W
     - W + 5. RUNNING if ``capture_enable`` is set, with the table,
       ``segments_ended`` and ``TRIGGERS_NOT_CAPTURED`` cleared. IDLE if not,
       with the table and both counts unchanged. ``capture_count`` 0 and
       ``capture_skipped`` 0 in both cases.
   * - Arm of cycle W while RUNNING with a segment ended before W
     - W + 5. DRAINING with ``capture_count`` of the drain, and
       ``capture_skipped`` 1. The segment in progress is dropped.
   * - Arm of cycle W after the capture ended before W
     - W + 5. ``capture_skipped`` 1, nothing else changes.
   * - Disarm of cycle W while RUNNING with no segment ended before W
     - W + 5. IDLE, the capture is abandoned.
   * - Disarm of cycle W while RUNNING with a segment ended before W
     - W + 5. DRAINING with ``capture_count`` of the drain. The segment in
       progress is dropped.
   * - Last write response of a drain
     - DONE, see `AXI bursts`_.

With S = 1 the only segment ends with the capture, so the rows that name a
segment ended before W apply only to a capture that has ended before W, and
the table reduces to the one of the release without segments.

A read of ``CAPTURE_STATUS``, ``SEGMENT_STATUS`` or ``TRIGGERS_NOT_CAPTURED``
that completes at edge R returns the value of cycle R - 3, the first cycle of
its access phase. A read of a table row returns the row selected by
``SEGMENT_INDEX`` in cycle R - 4, as stored and counted in that cycle, so a row
stored at edge Tl + 5 is read by a transfer that completes at edge Tl + 9 or
later. Before edge W + 5 the status still shows
the previous state, so a capture that ends before W can change it to DRAINING
in that time. The register file refuses an arm or rearm when the state is
DRAINING in the last wait state of the write, which is cycle W - 2 (see the
register map).

A trigger of cycle T is considered by a capture when T is Ta or later and T is
at most W - 16 for the first arm or disarm of cycle W after Ta. A considered
trigger is taken by the segment that holds its entry when that segment has no
trigger yet, and otherwise counted as not captured, as long as its entry lies
in the capture. A trigger of cycle W - 15 or later meets the capture after the
command, so it is neither taken nor counted by the capture that was running.
It cannot have ended a segment before W, because the last entry of a segment
comes at least 15 cycles after the trigger's cycle.

.. list-table:: Commands that meet a capture, for segments whose last entry is of cycle Tl
   :header-rows: 1
   :widths: 22 18 60

   * - Command
     - Cycle W
     - Outcome
   * - arm
     - W <= Tl of every segment
     - No segment has ended. The running capture is abandoned without a
       drain. A new capture starts with the first entry of cycle W or later
       if ``capture_enable`` is set. ``capture_skipped`` reads 0 from edge
       W + 5.
   * - arm
     - Tl < W for some segment below S - 1, W <= Tl for segment S - 1
     - The write completes without error and acts on the sequencer as usual.
       The ended segments drain, the segment in progress is dropped, the arm
       starts no capture, and ``capture_skipped`` reads 1 from edge W + 5.
   * - arm
     - Tl < W <= Tl + 6 for segment S - 1
     - The write completes without error and acts on the sequencer as usual.
       The capture drains, the arm starts no capture, and
       ``capture_skipped`` reads 1 from edge W + 5.
   * - arm
     - the state reads DRAINING in cycle W - 2
     - Refused with ``pslverr``. Nothing in that write takes effect. At
       S = 1 this is W >= Tl + 7 until the drain ends, and at S above 1 also
       every W >= W' + 7 after an arm or disarm of cycle W' that ended the
       capture.
   * - disarm
     - W <= Tl of every segment
     - The running capture is abandoned without a drain. The state reads
       RUNNING up to edge W + 5 and IDLE from it.
   * - disarm
     - Tl < W for some segment
     - The ended segments drain and the segment in progress is dropped. The
       state reads DRAINING from edge W + 5, or from edge Tl + 5 when the
       capture has ended.
   * - rearm with ``segmented`` = 1
     - any
     - No effect on the capture, which goes on in its current segment with
       its own Ta. Refused like an arm while the state reads DRAINING.

An arm while the state is IDLE or DONE starts a capture with the first entry
of cycle W or later if ``capture_enable`` is set, and sets
``capture_skipped`` to 0 from edge W + 5. A capture runs until its last
segment ends, a disarm or the next arm. A single-shot sequencer stops at a
trigger, also at one that is not captured, so with segments it is rearmed
after each ``segment_done`` to fill the next segment. A continuous sequencer
fills the segments without software.

Host records
------------

The drain starts when the capture ends, or when an arm or disarm ends it with
ended segments. It writes the ended segments in order from segment 0, each
segment's entries oldest first from its ``oldest_entry`` for its
``entries_held``, as one record each, in a gap-free stream of 16-byte beats
from ``dma_base`` upwards. Within a segment the RAM entry after s E + E - 1 is
s E. The records of one segment follow those of the previous one without a
gap in the stream, and each segment's trigger entry has its trigger marker
set. The S, D, ``dma_base`` and table of the capture being drained are kept
until the drain ends, whatever is written to the settings and whatever arm
comes in that time. A record is ``B = ceil(NUM_LANES / 4) + 1`` beats long (5 beats, 80
bytes, at 16 lanes).

.. list-table:: Lane beats of a record (beats 0 to B-2)
   :header-rows: 1
   :widths: 25 75

   * - Beat bits
     - Content
   * - ``[32q + 31 : 32q]`` of beat i
     - Aligned word of lane 4i + q, offset 0 in the lowest bit. Lanes at and
       above ``NUM_LANES`` are 0.

.. list-table:: Metadata beat (beat B-1)
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Content
   * - ``[15:0]``
     - Lane-valid mask, bit l set when lane l delivered a word.
   * - ``[19:16]``
     - Group valid, bit g set when group g delivered a word.
   * - ``[23:20]``
     - Group first, bit g set for the first delivered word of group g after a
       lock.
   * - ``[27:24]``
     - Group lost, bit g set in every cycle in which group g is suppressed,
       whether or not it delivered a word.
   * - ``[30:28]``
     - 0
   * - ``[31]``
     - Trigger marker, set in the trigger entry of each segment only.
   * - ``[79:32]``
     - Reference cycle of the entry minus Ta of the arm that started the
       capture, modulo 2^48.
   * - ``[127:80]``
     - 0

The host buffer must hold ``capture_count`` x B x 16 bytes.

AXI bursts
----------

``dma_base`` must be 256-byte aligned, and a write with any of its low 8 bits
set completes with ``pslverr`` and leaves the register unchanged. Burst b
starts at ``dma_base + 256 b`` and carries 16 beats, except the last burst,
which carries the remaining beats. Records run across burst boundaries.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Value
   * - ``m_axi_awid``
     - 0
   * - ``m_axi_awlen``
     - 15, or the remaining beats minus 1 for the last burst
   * - ``m_axi_awsize``
     - 4 (16 bytes)
   * - ``m_axi_awburst``
     - 1 (INCR)
   * - ``m_axi_awlock``
     - 0
   * - ``m_axi_awcache``
     - 0011 in binary (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``
     - 000
   * - ``m_axi_wstrb``
     - all ones
   * - ``m_axi_wlast``
     - High on the last beat of each burst

Bursts are issued in address order, and their data follow in the same order.
The first beat of a burst is not presented before the burst's address
handshake. A burst is outstanding from its address handshake until its
response handshake, and at most 32 bursts are outstanding. Out of reset
``m_axi_bready`` is high at all times, and a response that matches no
outstanding burst is ignored. While draining, the DMA keeps ``m_axi_wvalid``
high in at least 90% of the cycles in which the memory is ready, against a
memory with 500 ns write-response latency and random backpressure. This holds
for a drain of several segments too, because the move from one segment to the
next leaves no gap in the beat stream.

A response of SLVERR or DECERR is counted in ``dma_error_count`` (32 bits,
saturating, cleared when a drain starts) and sets the ``drain_error``
interrupt status. The drain continues with the next beats. When the response
of the last burst has been received, the capture is done and ``drain_done`` is
set.

Registers
=========

Access rules
------------

Registers are 32 bits wide at word-aligned byte addresses, and ``pprot`` is
ignored. A transfer completes with ``pslverr`` in the following cases, and then
has no effect:

* an address that is not mapped or not word-aligned (``paddr[1:0]`` not 0),
  where a read returns 0
* a write to a read-only register
* a write with any ``pstrb`` bit low
* a refused value or command, which is a selector kind of 5 to 7, a selector
  index beyond its kind's range (``4 * NUM_LANES`` lane matchers, 8 group
  matchers, 4 cross-trigger inputs, ``NUM_LANES`` PRBS lanes), a PRBS
  ``polynomial`` of 6 or 7, disarm written together with arm or rearm, a pre-trigger depth above
  E - 16 for the current segment count, a segment count that is not a power
  of two from 1 to 32 or whose E - 16 is below the current pre-trigger depth,
  a DMA base that is not 256-byte aligned, arm or rearm while a drain runs, a
  dictionary command while the engine is busy, or a link latency outside 2 to
  63 or written while a receive link is enabled

Reads have no side effects. Command bits read as 0. A shadowed register reads
back its shadow value, which is the value last written and not necessarily the
active one. Transfers take wait states, and the write of a register takes
effect at the edge at which its transfer completes.

The register map follows.

.. include:: registers.rst

Shadow and commit
-----------------

The lane matchers, the group matchers, the dictionary search setup, the
sequencer levels and global settings, the trigger outputs and the cross-trigger
inputs are shadowed. Lanes, groups, capture and DMA settings, the link
settings, interrupt enables and commands are not. Dictionary contents change only through its commands.

A commit command written at edge W has the commit cycle Tc = W. Events of
reference cycle Tc or later are evaluated under the new setup, and events of
earlier cycles under the old one. This holds at all stages, so a matcher
window of cycle Tc uses the new pattern on history from before Tc, and a
completion of cycle Tc - 1 reaches its output under the old output settings.
The commit therefore takes effect between two cycles, and each group switches
at its own frontier F(Tc - 1). A window or byte that ends on a bit delivered in
Tc or later is compared under the new setup, also when that bit lies inside an
aligned word whose earlier bits were compared under the old one.
Each unit loads its active copy when the commit, delayed to the unit's stage,
arrives there. The commit is in flight until the last stage has loaded, at
most 24 cycles after W. A write to a shadowed register, or a second commit,
that arrives while a commit is in flight is held with ``pready`` low until the
first commit completes, and then proceeds. Other registers are not held.

A command or an unshadowed setting written at edge W acts on reference cycle W
and later, with three exceptions. The lane settings ``invert`` and ``msb_first``
may apply to the word sampled at edge W or only from edge W+1 on, the
counter clears follow the rule in `Suppression and hit counters`_, and the link
settings and commands follow `Settings and reads`_.

Arm states
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - DISARMED
     - Reset state. No events are processed, no capture runs.
   * - RUNNING
     - Armed. The sequencer processes events.
   * - STOPPED
     - Armed after a single-shot trigger. No further reports until rearm.

.. list-table:: Command outcomes
   :header-rows: 1
   :widths: 18 22 60

   * - Command
     - State
     - Outcome
   * - arm
     - any
     - RUNNING from cycle W, new anchors, level 0. Capture starts if enabled
       and no capture has ended before W (see `Capture state`_). Refused
       while the capture state reads DRAINING.
   * - rearm, ``segmented`` = 0
     - RUNNING, STOPPED
     - Same as arm.
   * - rearm, ``segmented`` = 1
     - RUNNING, STOPPED
     - RUNNING from cycle W and level 0 as a BOUNDARY entry at W, as at a
       commit, with the anchors of the arm unchanged. The capture is not
       affected. Refused while the capture state reads DRAINING.
   * - rearm
     - DISARMED
     - Ignored.
   * - disarm
     - any
     - DISARMED from cycle W. A running capture is abandoned unless its last
       entry is of a cycle before W. A drain continues.
   * - commit
     - DISARMED
     - Loads the setup.
   * - commit
     - RUNNING
     - Loads the setup and enters level 0 at Tc.
   * - commit
     - STOPPED
     - Loads the setup and stays STOPPED.

A write that sets disarm together with arm or rearm is refused with
``pslverr``.

The control state ``segmented`` is set by an arm at which ``capture_enable``
is 1 and ``segment_count`` is above 1, cleared by every other arm and by a
disarm, and 0 after reset. A rearm while it is 0 acts as an arm and sets or
clears it in the same way. A disarm clears it in cycle W of the command, and
an arm or a rearm acting as one gives it the new value in cycle W + 1, so that
the rearm's own cycle still sees the old value.
In a build without capture it is always 0. It keeps the time origin of a
segmented capture, so that every row's timestamp and every record's cycle
field are counted from the arm while a single-shot sequencer is rearmed for
each segment.

Interrupts
----------

The interrupt status bits are sticky, and each has an enable bit. ``irq`` is
the OR of the status bits whose enable is set. A status bit is cleared by
writing 1 to it, and an event in the cycle of the clear wins, so the bit stays
set. The per-group status bits ``loss_event``, ``error_event``,
``overlap_refused`` and ``period_refused`` follow the same rule.

.. list-table:: Interrupt sources
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Set by
   * - ``trigger[k]``
     - A pulse of trigger output k.
   * - ``group_loss[g]``
     - A loss of alignment of group g (``loss_event``).
   * - ``group_error[g]``
     - A failed alignment attempt (``error_event``) or a refused enable
       (``overlap_refused``, ``period_refused``) of group g.
   * - ``seq_stopped``
     - The sequencer stops after a single-shot trigger.
   * - ``dict_done``
     - Completion of a dictionary command.
   * - ``drain_done``
     - The last response of a drain.
   * - ``drain_error``
     - An error response during a drain.
   * - ``prbs_loss``
     - A sync loss of the PRBS checker of any lane (`PRBS checkers`_).
   * - ``segment_done``
     - The end of a capture segment, the cycle its row is stored
       (`Capture state`_).
   * - ``sync_error``
     - A checked link sync pulse that finds the link time off (`Sync
       pulse`_).
   * - ``link_drop``
     - A dropped message on any receive link (`Clears and drops`_).

Counters
--------

Hit counters and suppressed counters are 32 bits and saturate at 2^32 - 1.
Their timing and the effect of a clear are given in `Suppression and hit
counters`_. A read returns a value that the counter held in some cycle
between the setup phase and the completion of the transfer. A counter that
sees no hits for 16 cycles before a read is read exactly. The command
``clear_hit_counters`` clears the lane and group matcher hit counters, and
``clear_suppressed_counters`` the suppressed counters.

Concurrent requests
===================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - W1C clear in the cycle of a new event of the same bit
     - The bit stays set.
   * - Commit while a commit is in flight
     - ``pready`` stays low until the first commit completes, then the second
       completes, and its Tc is its own completion edge.
   * - Shadow write while a commit is in flight
     - Held with ``pready`` low until the commit completes.
   * - Arm or rearm while the capture state reads DRAINING
     - Refused with ``pslverr``. Nothing in that write takes effect.
   * - Arm or rearm in the six cycles after the last entry of a capture
     - The capture drains and the arm starts no capture. The write completes
       without error and sets ``capture_skipped`` (see `Capture state`_).
   * - Dictionary command while the engine is busy (during an insert, or
       during the clear after reset)
     - Refused with ``pslverr``. The running command is not affected.
   * - Lookup during an insert or delete
     - The lookup sees each slot before or after each write. An entry present
       before and after the command is always found.
   * - Counter clear in the cycle of a hit
     - The hits that meet the clear are counted after it (see `Suppression and
       hit counters`_).
   * - Pre-trigger depth above E - 16, or a segment count that would put
       E - 16 below the current depth
     - Refused with ``pslverr``. The register keeps its value, so software
       lowers the depth before it raises the segment count.
   * - Trigger decision and segment end in one cycle
     - Decided by the trigger's entry alone. A trigger whose entry lies in
       the ending segment is counted as not captured, and one whose entry is
       the first of the next segment is that segment's trigger.
   * - Arm or disarm of cycle W and the end of a segment whose last entry is
       of cycle W - 1
     - The segment has ended before the command. Its row is stored at edge
       W + 4, and the command drains it.
   * - Arm or disarm of cycle W and the end of a segment whose last entry
       would be of cycle W or later
     - The segment is dropped, its row is not stored and ``segment_done`` is
       not set.
   * - Arm or disarm of cycle W and a trigger of cycle T
     - Taken or counted by the running capture when T <= W - 16 and its entry
       lies in the capture, ignored otherwise. A trigger of cycle W or later is
       the new capture's.
   * - Rearm while ``segmented`` is 1, in the cycle of a segment end or of a
       trigger decision
     - The capture is not affected. The sequencer enters level 0 at W.
   * - Capture setting (``capture_enable``, ``segment_count``,
       ``pretrigger_depth``, ``dma_base``) written during a segmented capture
       or drain
     - Takes effect at the next arm. The running capture and the drain keep
       their S, D, base and table.
   * - Arm that starts no capture while a segmented drain runs (written
       before the state reads DRAINING in cycle W - 2)
     - The drain keeps its S, D, base and table. ``capture_skipped`` reads 1
       from edge W + 5.
   * - Reset during a segmented capture or drain
     - The capture or drain is abandoned. The state reads IDLE, the table
       reads 0, ``segments_ended``, ``TRIGGERS_NOT_CAPTURED`` and
       ``segmented`` are 0, and ``segment_count`` is 1.
   * - Realign while searching or settling
     - The search restarts from scratch in cycle W. Hits before W are
       forgotten.
   * - Realign of a disabled group
     - Ignored.
   * - Realign in the cycle of a lock or a loss
     - The realign wins and the search restarts in cycle W. A loss still sets
       ``loss_event``.
   * - Group disable during a loss
     - DISABLED from cycle W, ``lost`` cleared, ``loss_event`` kept.
   * - Group disable in cycle t_end+1 of an attempt that fails the skew limit
     - DISABLED from W, ``error_event`` not set.
   * - Group enable that overlaps an enabled group
     - Refused, ``overlap_refused`` set, no ``pslverr``.
   * - Setting written to an enabled group
     - Ignored, no ``pslverr``.
   * - Arm and commit in one write
     - Ta = Tc = W. Level 0 at W under the new setup.
   * - Rearm while RUNNING
     - A new acquisition, as arm, while ``segmented`` is 0. With
       ``segmented`` = 1 a restart of the sequencer at level 0 only.
   * - Arm while armed
     - A new acquisition.
   * - Disarm with arm or rearm in one write
     - Refused with ``pslverr``. Nothing in that write takes effect.
   * - Commit in the cycle of a trigger
     - A completion of a cycle before Tc fires under the old setup. From Tc
       the sequencer starts at level 0 under the new one.
   * - Timeout and completion in the last cycle of the timeout
     - The completion wins.
   * - Passed maximum and timeout in one cycle
     - One restart at the start of the next cycle to the same target.
   * - Reset during an APB transfer
     - ``pready`` stays low, and the transfer completes after reset as an
       access to the reset state.
   * - Reset during a drain
     - The drain is abandoned. The memory side must be reset too.
   * - Two trigger outputs naming one level
     - Both pulse.
   * - Several byte hits of one group matcher at one position
     - One occurrence in the sequencer, each byte in the hit counter.
   * - PRBS ``snapshot`` and ``clear`` in one write
     - The snapshot takes the counts first, then the counters are cleared.
   * - PRBS ``clear`` or ``snapshot`` while a word is being added
     - Words sampled up to edge W are in the snapshot and are cleared, later
       words are counted after the clear.
   * - PRBS error word over the threshold, lane down and a ``LANE_CONFIG``
       change of ``invert`` or ``msb_first`` together
     - One sync loss.
   * - PRBS sync loss in the cycle of a W1C clear of ``loss`` or
       ``prbs_loss``
     - The bit stays set.
   * - ``PRBS_CONFIG`` write in the cycle of a sync loss
     - A loss of a word sampled up to edge W is counted, then the checker
       restarts. The restart itself is no loss.
   * - ``clear`` in the cycle of a sync loss
     - A loss of a word sampled up to edge W is cleared with the count, a later
       one is counted after it.
   * - Error counter at 2^48 - 1 or sync-loss count at 65,535
     - Stays there until a clear. The compared-bit counter wraps.
   * - Reset
     - Every checker OFF, counters and snapshots zero.
   * - Commit that sets or clears ``chain`` while a window straddles it
     - The whole window is compared under the new setup (see `Chained lane
       pairs`_).
   * - Selector of a PRBS lane, or a kind code of 5 to 7
     - Refused with ``pslverr`` when the lane index is ``NUM_LANES`` or more,
       and for every index with a code of 5 to 7.
   * - Events of several groups at one position
     - Simultaneous for the sequencer.
   * - Commit while the frontier of a group lies inside an aligned word
     - The group switches at its frontier F(Tc - 1). Windows and bytes that
       end on bits delivered in Tc or later use the new setup.
   * - Restart or continuous re-entry while the frontier of the distance
       group lies inside an aligned word
     - Takes effect at the start of the next cycle, inside that word. The
       later bits of the word can complete levels again.
   * - Realign, disable or return to SEARCH while an aligned word is partly
       delivered
     - Events of the delivered bits stand. The word is never delivered whole
       and no capture entry holds it.
   * - Lane setting written while its group is enabled
     - Takes effect from edge W or W+1 and will usually cause a loss of
       alignment.
   * - Capture or DMA setting written while armed or draining
     - Takes effect at the next arm.
   * - Disarm during a drain, or after the last entry of a capture
     - The drain continues to its end.
   * - Disarm in the cycle of a completion
     - Completions of reference cycles before W reach the outputs, later ones
       do not occur.

Trigger-only build
==================

With ``DICT_EN`` = 0 and ``CAPTURE_EN`` = 0 the dictionary, the capture buffer
and the DMA are not built. The AXI outputs stay at 0 with ``m_axi_bready``
low. Their interrupt status bits stay 0. The register windows of units that are
not built answer every access with ``pslverr`` (see the register map).
A dictionary selector is always false, and arm starts no capture. The lane
and group matchers, the sequencer, the trigger outputs and the cross-trigger
link behave as in the full build, with the same 18-cycle latency.
