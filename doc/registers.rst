Register map
------------

The address space is split into blocks, one per unit. Every register is one
32-bit word. Addresses in the tables are byte addresses, and the offsets of a
repeated block are added to its base. Bits not listed in a table are reserved,
read as 0 and ignore writes. Every address that no table lists answers with
``pslverr``. The group matcher window exists in every build. In a build
without the dictionary (``DICT_EN`` = 0) every access to the dictionary window
(0x5000 to 0x5FFF), and in a build without capture (``CAPTURE_EN`` = 0) every
access to the capture window (0x6000 to 0x6FFF), answers with ``pslverr``.

In the access column, RW registers read back what was written, RO registers
refuse writes, WO registers hold commands and read as 0, and W1C bits are
sticky status bits cleared by writing 1. All reset values are 0 except those
of ``ID``, ``BUILD``, ``DICT_POSITION``, ``SEGMENT_COUNT`` and
``LINK_LATENCY``.

Transfer timing
~~~~~~~~~~~~~~~

``pready`` is asserted in the third cycle of the access phase, so every
transfer has two wait states, and ``pslverr`` and ``prdata`` are valid in that
cycle. The only exception is the commit hold. If a commit completes at edge W,
a write to a shadowed register or another commit that would complete before
edge W+21 keeps ``pready`` low and completes at edge W+21. Units therefore load
their active copy at edge W+21 at the latest (stage 20). Reads and writes of
registers that are not shadowed are never held. A transfer whose access phase
is in progress when the internal reset ends at edge R is served as if its setup
phase were the cycle after edge R, so it completes at edge R+4.

The following writes are refused with ``pslverr`` and have no effect:

* a write with any ``pstrb`` bit low (reads ignore ``pstrb``)
* a write to an RO register
* a ``SELECTn`` value with a kind of 5, 6 or 7, or whose index is beyond its
  kind (lane matcher index of ``4 * NUM_LANES`` or more, group matcher index of
  8 or more, cross-trigger index of 4 or more, PRBS lane index of
  ``NUM_LANES`` or more)
* a ``PRBS_CONFIG`` value with a ``polynomial`` of 6 or 7
* a ``CONTROL`` value with ``disarm`` together with ``arm`` or ``rearm``
* a ``CONTROL`` value with ``arm`` or ``rearm`` while the capture state is
  DRAINING
* a ``DICT_COMMAND`` value with a nonzero ``op`` while the dictionary is busy
* a ``PRETRIGGER_DEPTH`` value above E - 16 for the current
  ``segment_count`` S (E = 2,048 / S, so 2,032 at S = 1), where the whole word
  is compared, so a value with reserved bits set is refused too
* a ``SEGMENT_COUNT`` value other than 1, 2, 4, 8, 16 or 32 (the whole word
  is compared), or one whose E - 16 is below the current ``pretrigger_depth``
* a ``DMA_BASE_LO`` value with any of bits 7:0 set
* a ``LINK_LATENCY`` value outside 2 to 63, where the whole word is compared,
  or any ``LINK_LATENCY`` write while a bit of ``rx_enable`` is 1

The capture state and the dictionary busy flag come from other units and can
change while a transfer waits. Both refusals take the state of the last wait
state, the cycle before ``pready`` is asserted, which is cycle W - 2 for a
transfer that completes at edge W. A capture can end in the cycles before the
state reads DRAINING, and an arm that is not refused for that reason is
described in `Capture state`_.

A write to the setup of an enabled group is not refused. It completes without
error and changes only the ``enable`` bit of ``GROUP_CONFIG``, so the other
setup registers of the group keep their values until it is disabled. A group
counts as enabled here while its ``enable`` field is 1, also after a refused
enable (see Groups in the interface specification).

Global registers
~~~~~~~~~~~~~~~~

=======  ===============  =============================  =======  ============  ======  ========
Address  Register         Field                          Bits     Reset         Access  Shadowed
=======  ===============  =============================  =======  ============  ======  ========
0x0000   ``ID``           ``id``                         31:0     0x50484F54    RO      no
0x0004   ``BUILD``        ``num_lanes``                  4:0      NUM_LANES     RO      no
\        \                ``dict_en``                    8        DICT_EN       RO      no
\        \                ``capture_en``                 9        CAPTURE_EN    RO      no
0x0008   ``CONTROL``      ``arm``                        0        0             WO      no
\        \                ``disarm``                     1        0             WO      no
\        \                ``rearm``                      2        0             WO      no
\        \                ``commit``                     3        0             WO      no
\        \                ``clear_hit_counters``         4        0             WO      no
\        \                ``clear_suppressed_counters``  5        0             WO      no
0x000C   ``STATUS``       ``armed``                      0        0             RO      no
\        \                ``stopped``                    1        0             RO      no
\        \                ``commit_busy``                2        0             RO      no
\        \                ``level``                      10:8     0             RO      no
0x0010   ``IRQ_STATUS``   see `Interrupt bits`_          19:0     0             W1C     no
0x0014   ``IRQ_ENABLE``   see `Interrupt bits`_          19:0     0             RW      no
0x0018   ``SEQ_CONFIG``   ``final_level``                2:0      0             RW      yes
\        \                ``continuous``                 8        0             RW      yes
=======  ===============  =============================  =======  ============  ======  ========

The ``CONTROL`` bits act together. Each set bit gives a one-cycle pulse in
cycle W after the completion edge W, and ``armed`` is 1 from the arm cycle on
and 0 from the disarm cycle on. A ``rearm`` written while ``armed`` is 0 gives
no pulse. ``stopped`` and ``level`` show the sequencer's stopped flag and
the level that will process the next reference cycle, after any pending
restart. After a single-shot trigger, ``level`` reads the level whose
completion was the trigger until the next arm, rearm or disarm, and a commit
while stopped leaves it unchanged. While the block is disarmed, ``stopped``
reads 0 and ``level`` reads 0, the level that the next arm enters, whatever
state the disarm came from.
Both lag the reference cycle by the pipeline depth, so software reads
them as status, not as a timestamped record. ``commit_busy`` is 1 from cycle W of a commit through cycle
W+19.

Interrupt bits
~~~~~~~~~~~~~~

=====  ==================  ====================================================
Bit    Name                Set by
=====  ==================  ====================================================
3:0    ``trigger[k]``      a pulse of trigger output k
7:4    ``group_loss[g]``   ``loss_event`` of group g
11:8   ``group_error[g]``  ``error_event``, ``period_refused`` or
                           ``overlap_refused`` of group g
12     ``seq_stopped``     the rising edge of the sequencer's stopped flag
13     ``dict_done``       the completion of a dictionary command
14     ``drain_done``      the last write response of a drain
15     ``drain_error``     a SLVERR or DECERR response during a drain
16     ``prbs_loss``       a sync loss of the PRBS checker of any lane
17     ``segment_done``    the end of a capture segment, in the cycle its row
                           is stored
18     ``sync_error``      a checked link sync pulse that finds the link time
                           off
19     ``link_drop``       a dropped message on any receive link
=====  ==================  ====================================================

In a build without the dictionary, ``dict_done`` and its enable bit read as 0
and ignore writes, and so do ``drain_done``, ``drain_error`` and
``segment_done`` and their enable bits in a build without capture.

An event sets its status bit at the end of its cycle, and ``irq`` follows one
cycle later. A status bit is cleared at the completion edge of a write of 1 to
it, unless its event is present in the completion cycle, in which case it
stays set. ``seq_stopped`` is set only by the rising edge, so clearing it while
the sequencer stays stopped leaves it clear. The ``GROUP_EVENTS`` bits follow
the same rule and are separate from the interrupt status, so clearing one
leaves the other set.

Lane registers
~~~~~~~~~~~~~~

The lane block of lane l is at 0x0100 + 0x10 * l, for l below ``NUM_LANES``.

======  =================  ==============  =====  =====  ======  ========
Offset  Register           Field           Bits   Reset  Access  Shadowed
======  =================  ==============  =====  =====  ======  ========
0x0     ``LANE_CONFIG``    ``invert``      0      0      RW      no
\       \                  ``msb_first``   1      0      RW      no
\       \                  ``down_limit``  15:8   0      RW      no
0x4     ``LANE_STATUS``    ``skew``        9:0    0      RO      no
\       \                  ``down``        16     0      RO      no
======  =================  ==============  =====  =====  ======  ========

``skew`` is the signed skew in UI measured at the last alignment attempt, in
two's complement.

Group registers
~~~~~~~~~~~~~~~

The group block of group g is at 0x0200 + 0x40 * g, for g from 0 to 3.

======  ==========================  ===================  =====  =====  ======  ========
Offset  Register                    Field                Bits   Reset  Access  Shadowed
======  ==========================  ===================  =====  =====  ======  ========
0x00    ``GROUP_CONFIG``            ``enable``           0      0      RW      no
\       \                           ``auto_realign``     1      0      RW      no
\       \                           ``first_lane``       7:4    0      RW      no
\       \                           ``lane_count``       12:8   0      RW      no
\       \                           ``marker_len``       22:16  0      RW      no
0x04    ``MARKER_LO``               ``marker``           31:0   0      RW      no
0x08    ``MARKER_HI``               ``marker``           63:32  0      RW      no
0x0C    ``MARKER_MASK_LO``          ``marker_mask``      31:0   0      RW      no
0x10    ``MARKER_MASK_HI``          ``marker_mask``      63:32  0      RW      no
0x14    ``MARKER_PERIOD``           ``marker_period``    15:0   0      RW      no
0x18    ``GROUP_STATUS``            ``state``            1:0    0      RO      no
\       \                           ``byte_phase``       12:8   0      RO      no
\       \                           ``ref_lane``         19:16  0      RO      no
0x1C    ``GROUP_EVENTS``            ``loss``             0      0      W1C     no
\       \                           ``align_error``      1      0      W1C     no
\       \                           ``period_refused``   2      0      W1C     no
\       \                           ``overlap_refused``  3      0      W1C     no
0x20    ``GROUP_REALIGN``           ``realign``          0      0      WO      no
0x24    ``SUPPRESSED_COUNT``        ``count``            31:0   0      RO      no
======  ==========================  ===================  =====  =====  ======  ========

``state`` encodes DISABLED as 0, SEARCH as 1, SETTLE as 2 and LOCKED as 3.
``byte_phase`` and ``ref_lane`` are loaded at each t_end that passes the skew
limit and keep their values otherwise.
The register file passes every ``enable`` write through, and the deskew refuses
an enable that breaks a group rule by reporting ``period_refused`` or
``overlap_refused``. Writing 1 to ``realign`` gives a one-cycle realign pulse
in cycle W, and writing 0 has no effect.

Lane matcher registers
~~~~~~~~~~~~~~~~~~~~~~

The block of lane matcher m = 4 * lane + k is at 0x1000 + 0x20 * m, for m below
``4 * NUM_LANES``.

======  ==================  =============  =====  =====  ======  ========
Offset  Register            Field          Bits   Reset  Access  Shadowed
======  ==================  =============  =====  =====  ======  ========
0x00    ``PATTERN_LO``      ``pattern``    31:0   0      RW      yes
0x04    ``PATTERN_HI``      ``pattern``    63:32  0      RW      yes
0x08    ``MASK_LO``         ``mask``       31:0   0      RW      yes
0x0C    ``MASK_HI``         ``mask``       63:32  0      RW      yes
0x10    ``MATCH_CONFIG``    ``length``     6:0    0      RW      yes
\       \                   ``not_equal``  8      0      RW      yes
\       \                   ``chain``      12     0      RW      yes
0x14    ``HIT_COUNT``       ``count``      31:0   0      RO      no
======  ==================  =============  =====  =====  ======  ========

``chain`` reads 0 and ignores writes in an even matcher.

Sequencer level registers
~~~~~~~~~~~~~~~~~~~~~~~~~

The block of level L is at 0x2000 + 0x40 * L, for L from 0 to 7. The four
selector registers ``SELECT0`` to ``SELECT3`` share one layout.

===============  ===================  ==================  =====  =====  ======  ========
Offset           Register             Field               Bits   Reset  Access  Shadowed
===============  ===================  ==================  =====  =====  ======  ========
0x00 + 0x04 * s  ``SELECTs``          ``kind``            1:0    0      RW      yes
\                \                    ``index``           7:2    0      RW      yes
\                \                    ``dict_id``         18:8   0      RW      yes
\                \                    ``dict_id_mask``    29:19  0      RW      yes
\                \                    ``kind``            30     0      RW      yes
0x10             ``TRUTH_TABLE``      ``truth_table``     15:0   0      RW      yes
0x14             ``COUNT``            ``count``           31:0   0      RW      yes
0x18             ``MIN_DISTANCE``     ``min_distance``    31:0   0      RW      yes
0x1C             ``MAX_DISTANCE``     ``max_distance``    31:0   0      RW      yes
0x20             ``TIMEOUT``          ``timeout``         31:0   0      RW      yes
0x24             ``LEVEL_CONFIG``     ``restart_level``   2:0    0      RW      yes
\                \                    ``distance_group``  9:8    0      RW      yes
===============  ===================  ==================  =====  =====  ======  ========

``kind`` is three bits, bits 1:0 being its low bits and bit 30 its high bit.
It encodes a lane matcher as 0, a group matcher as 1, the dictionary as 2, a
cross-trigger input as 3 and a PRBS lane as 4, whose ``index`` is the lane.
``index`` is ignored for the dictionary.

Trigger output and cross-trigger registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======================  =======================  ===============  =====  =====  ======  ========
Address                  Register                 Field            Bits   Reset  Access  Shadowed
=======================  =======================  ===============  =====  =====  ======  ========
0x3000 + 0x4 * k         ``TRIG_OUT_CONFIGk``     ``enable``       0      0      RW      yes
\                        \                        ``level``        10:8   0      RW      yes
0x3010 + 0x4 * i         ``XTRIG_CONFIGi``        ``enable``       0      0      RW      yes
\                        \                        ``invert``       1      0      RW      yes
\                        \                        ``edge_detect``  2      0      RW      yes
\                        \                        ``source``       3      0      RW      yes
\                        \                        ``link_mask``    7:4    0      RW      yes
=======================  =======================  ===============  =====  =====  ======  ========

``source`` selects the pin (0) or receive link i (1), and ``link_mask`` the
peer's trigger outputs that count on the link (see `Cross-trigger inputs`_).

Group matcher registers
~~~~~~~~~~~~~~~~~~~~~~~

The block of group matcher m is at 0x4000 + 0x20 * m, for m from 0 to 7.

======  ==================  =============  =====  =====  ======  ========
Offset  Register            Field          Bits   Reset  Access  Shadowed
======  ==================  =============  =====  =====  ======  ========
0x00    ``PATTERN_LO``      ``pattern``    31:0   0      RW      yes
0x04    ``PATTERN_HI``      ``pattern``    63:32  0      RW      yes
0x08    ``MASK_LO``         ``mask``       31:0   0      RW      yes
0x0C    ``MASK_HI``         ``mask``       63:32  0      RW      yes
0x10    ``MATCH_CONFIG``    ``length``     6:0    0      RW      yes
\       \                   ``not_equal``  8      0      RW      yes
\       \                   ``chain``      12     0      RW      yes
\       \                   ``group``      17:16  0      RW      yes
0x14    ``HIT_COUNT``       ``count``      31:0   0      RO      no
======  ==================  =============  =====  =====  ======  ========

``chain`` reads 0 and ignores writes in an even matcher. ``length`` is
stored as written and the matcher rounds it to whole bytes. ``HIT_COUNT`` adds
the byte hits of the matcher that remain after suppression, so several byte
hits at one offset count separately.

PRBS checker registers
~~~~~~~~~~~~~~~~~~~~~~

The checker block of lane l is at 0x7000 + 0x40 * l, for l below
``NUM_LANES``, in every build.

======  ===================  ==================  =====  =====  ======  ========
Offset  Register             Field               Bits   Reset  Access  Shadowed
======  ===================  ==================  =====  =====  ======  ========
0x00    ``PRBS_CONFIG``      ``enable``          0      0      RW      no
\       \                    ``invert``          1      0      RW      no
\       \                    ``polynomial``      6:4    0      RW      no
\       \                    ``lock_count``      15:8   0      RW      no
\       \                    ``loss_threshold``  21:16  0      RW      no
0x04    ``PRBS_COMMAND``     ``snapshot``        0      0      WO      no
\       \                    ``clear``           1      0      WO      no
0x08    ``PRBS_STATUS``      ``state``           1:0    0      RO      no
0x0C    ``PRBS_EVENTS``      ``loss``            0      0      W1C     no
0x10    ``PRBS_BITS_LO``     ``bits``            31:0   0      RO      no
0x14    ``PRBS_BITS_HI``     ``bits``            63:32  0      RO      no
0x18    ``PRBS_ERRORS_LO``   ``errors``          31:0   0      RO      no
0x1C    ``PRBS_ERRORS_HI``   ``errors``          15:0   0      RO      no
0x20    ``PRBS_LOSS_COUNT``  ``loss_count``      15:0   0      RO      no
======  ===================  ==================  =====  =====  ======  ========

``state`` encodes OFF as 0, SYNC as 1 and LOCKED as 2. ``PRBS_BITS`` and
``PRBS_ERRORS`` are the snapshot registers, and ``PRBS_ERRORS_HI`` holds bits
47:32 of the error count. Each set bit of ``PRBS_COMMAND`` gives a one-cycle
pulse in cycle W after the completion edge W, and writing 0 has no effect.
``loss`` is set by every sync loss of the lane and follows the rule of the
interrupt status bits. ``PRBS_LOSS_COUNT`` is the live sync-loss count.

Dictionary registers
~~~~~~~~~~~~~~~~~~~~

The dictionary block is at 0x5000 and exists only with ``DICT_EN`` = 1.

===============  ===================  ===============  =====  =====  ======  ========
Offset           Register             Field            Bits   Reset  Access  Shadowed
===============  ===================  ===============  =====  =====  ======  ========
0x00             ``DICT_COMMAND``     ``op``           1:0    0      WO      no
0x04             ``DICT_TABLE``       ``table``        1:0    0      RW      no
0x08             ``DICT_PATTERN_LO``  ``pattern``      31:0   0      RW      no
0x0C             ``DICT_PATTERN_HI``  ``pattern``      63:32  0      RW      no
0x10             ``DICT_ID``          ``id``           10:0   0      RW      no
0x14             ``DICT_STATUS``      ``busy``         0      0      RO      no
\                \                    ``result``       9:8    0      RO      no
\                \                    ``moves``        22:16  0      RO      no
0x18             ``DICT_SEARCH``      ``group``        1:0    0      RW      yes
0x1C             ``DICT_POSITION``    ``position[0]``  5:0    0      RW      yes
\                \                    ``position[1]``  13:8   1      RW      yes
\                \                    ``position[2]``  21:16  2      RW      yes
\                \                    ``position[3]``  29:24  3      RW      yes
0x20 + 0x04 * k  ``DICT_HIT_COUNTk``  ``count``        31:0   0      RO      no
===============  ===================  ===============  =====  =====  ======  ========

``op`` encodes insert as 1, delete as 2 and clear as 3. A write of a nonzero
``op`` starts the command with a one-cycle pulse in cycle W after the
completion edge W, and the command takes ``DICT_TABLE``, ``DICT_PATTERN`` and
``DICT_ID`` as they stand at that edge. A write of 0 is no command. It
completes without error even while the dictionary is busy and has no effect.

``busy`` is 1 while a command or the clear after reset runs. It is already 1
in a read that starts in the cycle after the completion of an accepted
command, and the insert engine must raise its own busy flag within two cycles
of the command pulse to keep it so. ``result`` (0 done, 1 present, 2 failed,
3 not found) and ``moves`` are those of the last completed command. The
engine loads them at the edge at which its busy flag falls, so a read that
shows ``busy`` at 0 always shows the result and moves of the command that
ended. A command whose last wait state is the first cycle after that edge is
accepted.

``DICT_HIT_COUNTk`` adds the hits of port k that remain after suppression.
The dictionary hit counters are cleared by ``clear_hit_counters`` together with
the lane and group matcher hit counters, with the same timing.

Capture and DMA registers
~~~~~~~~~~~~~~~~~~~~~~~~~

The capture block is at 0x6000 and exists only with ``CAPTURE_EN`` = 1.

======  =========================  ====================  ======  ======  ======  ========
Offset  Register                   Field                 Bits    Reset   Access  Shadowed
======  =========================  ====================  ======  ======  ======  ========
0x00    ``CAPTURE_CONFIG``         ``capture_enable``    0       0       RW      no
0x04    ``PRETRIGGER_DEPTH``       ``pretrigger_depth``  10:0    0       RW      no
0x08    ``DMA_BASE_LO``            ``dma_base``          31:0    0       RW      no
0x0C    ``DMA_BASE_HI``            ``dma_base``          63:32   0       RW      no
0x10    ``CAPTURE_STATUS``         ``state``             1:0     0       RO      no
\       \                          ``capture_skipped``   2       0       RO      no
\       \                          ``capture_count``     27:16   0       RO      no
0x14    ``DMA_ERROR_COUNT``        ``dma_error_count``   31:0    0       RO      no
0x18    ``SEGMENT_COUNT``          ``segment_count``     5:0     1       RW      no
0x1C    ``SEGMENT_STATUS``         ``segments_ended``    5:0     0       RO      no
0x20    ``TRIGGERS_NOT_CAPTURED``  ``count``             31:0    0       RO      no
0x24    ``SEGMENT_INDEX``          ``index``             4:0     0       RW      no
0x28    ``SEGMENT_ENTRIES``        ``entries_held``      11:0    0       RO      no
\       \                          ``oldest_entry``      26:16   0       RO      no
0x2C    ``SEGMENT_TRIGGER``        ``offset``            4:0     0       RO      no
\       \                          ``group``             9:8     0       RO      no
0x30    ``SEGMENT_TIMESTAMP_LO``   ``timestamp``         31:0    0       RO      no
0x34    ``SEGMENT_TIMESTAMP_HI``   ``timestamp``         47:32   0       RO      no
======  =========================  ====================  ======  ======  ======  ========

``state`` encodes IDLE as 0, RUNNING as 1, DRAINING as 2 and DONE as 3.
``capture_skipped`` is 1 when the last arm or rearm that completed without
error came after the last entry of the running capture, so that the capture
drained and the arm started none. The edges at which both fields change are
given in `Capture state`_. The settings are read at arm, so a write at other
times affects the next arm, and a refused depth, segment count or base leaves
the register unchanged.

``SEGMENT_COUNT`` holds S, the number of capture segments. ``segments_ended``
counts the ended segments of the capture shown, and ``TRIGGERS_NOT_CAPTURED``
counts, saturating at 2^32 - 1, the triggers whose entry lay in a segment
that already had its trigger (`Capture buffer`_). Both are cleared when an
arm starts a capture. ``SEGMENT_ENTRIES``, ``SEGMENT_TRIGGER`` and the two
timestamp words read the row of the segment table selected by
``SEGMENT_INDEX``, and every field of a row whose segment has not ended
reads 0. A write of ``SEGMENT_INDEX`` applies to every read that starts after
it completes.

Cross-trigger link registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link block is at 0x8000 in every build. Registers 0x20 to 0x3C are
repeated for the receive links i from 0 to 3.

===============  ======================  ===============  =====  =====  ======  ========
Offset           Register                Field            Bits   Reset  Access  Shadowed
===============  ======================  ===============  =====  =====  ======  ========
0x00             ``LINK_SYNC``           ``sync_enable``  0      0      RW      no
\                \                       ``continuous``   1      0      RW      no
\                \                       ``sync_load``    15:8   0      RW      no
0x04             ``LINK_LATENCY``        ``latency``      5:0    63     RW      no
0x08             ``LINK_RX_ENABLE``      ``rx_enable``    3:0    0      RW      no
0x0C             ``LINK_STATUS``         ``synced``       0      0      RO      no
\                \                       ``link_time``    15:8   0      RO      no
\                \                       ``pulse_time``   23:16  0      RO      no
0x10             ``LINK_EVENTS``         ``sync_error``   0      0      W1C     no
\                \                       ``drop``         7:4    0      W1C     no
0x14             ``LINK_COMMAND``        ``clear_ages``   3:0    0      WO      no
\                \                       ``clear_drops``  11:8   0      WO      no
0x20 + 0x04 * i  ``LINK_DROP_COUNTi``    ``count``        15:0   0      RO      no
0x30 + 0x04 * i  ``LINK_AGESi``          ``min_age``      7:0    0      RO      no
\                \                       ``max_age``      15:8   0      RO      no
\                \                       ``age_seen``     16     0      RO      no
===============  ======================  ===============  =====  =====  ======  ========

``latency`` is L, and ``LINK_LATENCY`` accepts a write only while every bit of
``rx_enable`` is 0 and only with a value of 2 to 63. ``link_time`` is the link
time LT and ``pulse_time`` the pulse time P of the last pulse taken while
``sync_enable`` was 1. Bit i of ``drop`` is set by every dropped message of link
i and follows the rule of the interrupt status bits, and it is separate from
``link_drop``, so clearing one leaves the other set. Bit i of each
``LINK_COMMAND`` field gives a one-cycle pulse for link i in cycle W after the
completion edge W, and writing 0 has no effect. ``min_age`` and ``max_age``
read 0 while ``age_seen`` is 0. The timing of every field is given in
`Cross-trigger link`_.
