=========
Test plan
=========

Phonolite-TRIG is verified unit by unit and as a whole block against the
interface specification. The expected values of every test come from a model
or a hand-worked result written from the specification, never from the RTL.
Where a model and the specification disagree, the specification decides.

Approach
========

Three units have testbenches with their own reference models. The deskew
bench drives the lane ingress and the deskew with the PHY lane model
(``pho_phy_lane.svh``) and compares every ingress word, down flag, aligned
word, group flag, status value, skew report and event pulse with the alignment
model (``pho_ref_align.svh``). The alignment model is checked on its own
against the transmitted bit positions by ``deskew_model``. The sequencer
bench feeds events at stage 8 and compares the level reports at stage 16 with
the bit-serial sequencer model (``pho_ref_seq.svh``), and its directed tests
also compare the model with hand-worked results. The insert engine bench sends
dictionary commands to ``pho_dict_insert`` and, after each command, compares
the result, the move count, the number of writes and every table slot with the
insert model (``pho_ref_dict_insert.svh``). At every edge of a command it also
checks that each entry present before and after the command is in one of its
two candidate slots. Its directed tests build cuckoo paths of a known shape and
check the results and moves worked out by hand.

The lane matchers, the group matchers, the dictionary lookup, the event merge
with the trigger outputs, the capture buffer with the DMA, the register file
and the RAM wrappers have unit tests with small models inside the bench. The
group bench drives the aligned words of groups that lock, realign and are
disabled, and compares the group matcher hits and the stream sent to the
dictionary with a byte-serial model. The dictionary bench streams library
patterns through ``pho_dict_top``, with a behavioural insert engine or with the
RTL one, and accepts either a hit or a miss only for a pattern whose command,
or a clear, has not yet settled. The capture bench drives aligned words and
triggers into ``pho_capture_top``, answers the AXI4 master with random
backpressure, error responses and responses that match no burst, and compares
every record in host memory, the counts and the drain rate with a model of the
capture. Its segmented tests also compare every row of the segment table and
the count of triggers not captured.

The link bench drives the cross-trigger link unit (``pho_xlink`` with its ring
``pho_xlink_ring``) and compares after every edge the transmitted message, the
released value of each receive link, the link time, ``synced``,
``pulse_time``, every drop count and age and the sticky events with the link
model (``pho_ref_xlink.svh``). Messages reach each link through a delay that
keeps their order, so a message can wait behind the one before it. A second
top, ``tb_xlink_top``, reaches the unit through the APB port of a 4-lane
``pho_trig_top`` without dictionary and capture, and reads every link register
and interrupt bits 18 and 19 against the same model. The two-instance
testbench (``tb_xlink2``) is a test configuration and not a shipped build. It
connects two 4-lane instances without dictionary and capture both ways through
link delay models (``pho_link_delay.svh``), checks each instance with its own
top-level reference model, and lets each instance sample the shared sync pulse
at its own skew, which the tests cancel with ``sync_load``.

The top-level testbench drives the ports of ``pho_trig_top`` through the PHY
lane models, an APB host and an AXI4 memory model (``pho_axi_mem.svh``). It
predicts every trigger output, transfer timing, PSLVERR, counter, status and
skew value, every dictionary result and the captured image in host memory with
the transaction-level reference model (``pho_ref_top.svh``). That model
combines the alignment, matcher and sequencer models with the de-striping and
group matcher model (``pho_ref_group.svh``), the dictionary model with its own
insert engine and bit-serial lookup (``pho_ref_dict.svh``) and the capture and
drain model (``pho_ref_capture.svh``) and the link model, and shares no code
with the RTL. The transmit port of the link is looped back to the receive links
through one delay model per link, or the tests drive a receive link as a peer
would. The transmit port is compared with the model after every edge of every
test, and must be 0 in reset. The
memory model accepts bursts with random ready, gives each write response 288
cycles (about 500 ns) after the last beat of its burst, and can return SLVERR,
DECERR and responses that match no burst. It records every beat and counts
every protocol violation, including more than 32 bursts outstanding. A PHY
lane set to a skew of S UI before its first bit delays every bit by exactly S
UI against a lane set to 0. The lane counts the fill bits it has sent and never
takes them back, so a later setting can only raise the delay to the new value,
and a lower setting has no effect.

The stimulus, the checks and the tests of the top-level testbench are methods
of the class ``pho_top_tests``, declared inside ``tb_top``, because Verilator
inlines a module task at every call site and keeps a class method as one
function. A new test is a task in a ``tb_top_*.svh`` file that is included in
that class, with a line in ``run_test`` that calls it under its ``+test``
name. An initial or always block cannot stand in a class, so a monitor and the
state it writes are declared in ``tb_top.sv``, after the block that calls
``run_test``. The team simulator seeds each process by its position in the
module, and a process declared earlier would change the random draws of every
test. The test process and the AXI memory reseed their own generators from
``+seed``, so that every build of one simulator, with or without coverage,
draws the same stimulus from one seed.

The random setups of ``test_random`` and of the regression mix can always
trigger. The first selector of every level is a live lane matcher, every
truth table row in which it is true and no never-hitting selector is true is
set, and a window that the matcher hits is forced on its lane every 6 to 12
cycles while the model's sequencer is at that level and its group is locked
and not lost. The other selectors, counts, distances and timeouts stay random,
with distances and timeouts long enough for the count of windows. Groups
without auto realign that were lost to a slip are realigned before the rearm.
``test_random`` fails when no window was placed, when a level up to the final
level never completes in the model, or when nothing completes after the
rearm.

Bound checker modules (``dv/checkers.f``) carry the assertions of each unit
and are bound in every simulation that contains the unit. Mutants drawn into
``dv/mutants.tsv`` are one-line faults applied to copies of the RTL, and each
row names the test that must catch it.

Every test in ``dv/*/tests.list`` runs under both simulators with assertions
on, and the tests marked ``+random_init`` start from random flop values.
The longer runs in ``dv/top/long_tests.list`` are kept outside CI, and so is
``make regress``. It runs the top-level mix of ``tb_top_regress.svh`` at many
seeds under both simulators. Each seed draws one to four groups of any size,
random matchers, group matchers and levels that select lane matchers, group
matchers, the dictionary and inputs, and a capture with random settings. The
traffic then takes random slips, stopped lanes, commits, counter clears and
dictionary inserts and deletes, and every finished capture is checked and
followed by the next. The knobs are plusargs (``cycles``, ``step_min``,
``step_max``, ``dict_percent``, ``commit_percent``, ``slip_percent``,
``stop_percent``, ``capture``), and the seeds take four knob sets in turn.
With ``held_percent`` a group is drawn without auto realign at that rate, and
``drop_percent`` gives the share of steps in which a lane of such a group stops
until its other lanes drop words. A realign then lands while they still drop,
a few cycles after the lane comes back or 10 to 90 cycles later. Before the
first two kinds, a group without a marker period also gets the marker forced
on all its lanes about where the realign lands. Every realign of the mix that follows a
drop is counted by the valid words between the lane's last dropped word and
the realign edge, as ``drop_realign_near`` (0 to 3 words) or
``drop_realign_late``, and ``drop_marker`` counts those whose forced marker
has its hit word after the realign with the drop among the three words before
it. The fourth knob set raises ``drop_percent`` to 40, ``held_percent`` to 80
and ``settle_stop_percent`` to 30, because a forced marker needs a held group
without a marker period (a third of the groups) and an overflow in SETTLE needs
a lane stopped in the settle of a realign. ``make regress`` fails when no seed
reaches one of these counters, except the overflow in SEARCH, which cannot
occur because a searching lane holds at most 14 unread words.
With ``prbs_percent`` each lane of the drawn groups sends a PRBS sequence at
that rate, with its group's marker still inserted. A free lane can also get a
one-lane group with ``marker_mask`` 0 and no marker, and the other free lanes
send a sequence outside every group. Each sequence, polarity, lock count,
loss threshold and error rate is drawn per lane. Thresholds of 0 to 4 are
exceeded by the marker words and by bursts of errors within 16 UI, and one
checker in twenty expects the other polarity and never locks. Single errors
are flipped at drawn UIs, never on a marker UI, so that no group loses its
alignment to them. A quarter of the selectors after s0 select a PRBS lane and
are never quiet, so the levels still complete on s0. At drawn steps a
``snapshot``, a ``clear`` or both are written to a lane and its registers are
read back, the checker of a lane is restarted or disabled, or the polarity
and bit order of a lane outside every group are changed. The settings and
snapshots must read exactly. The state, ``loss`` and the sync-loss count may
read any model value from 16 cycles before the setup phase, but not from
before the lane's last write, to the completion. Every lane is read after a
last snapshot at the end. ``make regress`` sets ``prbs_percent`` to 40 and also
fails when no seed reaches a counter of the mix's PRBS line (locks, each cause
of sync loss, restarts, counted error bits, error events, suppressed and
outside error bits, each command, completions on a PRBS selector and locks of
the one-lane group).
With ``segment_percent`` a capture of the mix takes 2 to 32 segments at that
rate, and a single-shot sequencer is rearmed after each segment end. The table
of every finished capture is read back. With ``xlink_percent`` a seed runs the
link at that rate, with draws from a generator of its own so that the other
draws of the seed stay the same. It draws L, the sync mode and load, the looped
links and the link sources of the inputs, and the traffic then takes sync
pulses, ``sync_enable`` cleared and set, new link delays, changes of L and of
the mode, and link commands with the registers read back. ``make regress``
sets ``segment_percent`` to 50 and ``xlink_percent`` to 60, and also fails when
no seed reaches a counter of the segment line (``SEGMENT_COUNTERS`` in
``dv/top/regress.py``) or of the link line (``XLINK_COUNTERS``).
Dictionary commands during traffic use IDs with bit 10 set, which no level
selects, so that a lookup that may go either way during a command cannot
change a trigger. A failing seed is kept as a named test in
``dv/top/long_tests.list`` and listed in ``dv/known_issues.list`` until it is
fixed. The optimized Verilator model is built before the seeds start, holding
the lock file named by ``REGRESS_LOCK`` if it is set.

Testbenches
===========

.. list-table::
   :header-rows: 1
   :widths: 20 24 26 30

   * - Testbench
     - Unit under test
     - Reference
     - Tests
   * - ``tb_deskew``, ``tb_deskew_lanes4``
     - ``pho_lane_ingress``, ``pho_deskew_top``
     - ``pho_ref_align``
     - ``deskew_random``, ``deskew_phases``, ``deskew_limits``,
       ``deskew_pairing``, ``deskew_slip``, ``deskew_reset``,
       ``deskew_markers``, ``deskew_overflow``, ``deskew_drop_gap``,
       ``deskew_enable_pair``, ``deskew_ingress_gap``,
       ``deskew_realign_drop``, ``deskew_lanes4``, ``deskew_frontier``,
       ``deskew_frontier_lanes4``, every ``deskew_fifo_`` and
       ``deskew_drop_realign_`` test; every test checks the frontier window
       and its group fields against the frontier that the bench forms from
       the lane records
   * - ``tb_deskew_model``
     - the alignment model
     - transmitted bit positions
     - ``deskew_model``
   * - ``tb_match``, ``tb_match_lanes4``
     - ``pho_lane_match_array``
     - bit-serial matcher in the bench
     - ``match_random_1``, ``match_random_2``, ``match_lanes4_1``,
       ``match_random_init_4``, ``match_steady_8``,
       ``match_steady_chain_lanes4_9``
   * - ``tb_merge``, ``tb_merge_lanes4``
     - ``pho_event_merge``, ``pho_trig_io``, ``pho_event_merge_counter``
     - cycle model in the bench
     - ``merge_random_1``, ``merge_dense_2``, ``merge_sparse_3``,
       ``merge_lanes4_4``, ``merge_random_init_5``
   * - ``tb_seq``
     - ``pho_seq_top``
     - ``pho_ref_seq``, hand-worked results
     - ``seq_random``, ``seq_random_2``, ``seq_random_3``,
       ``seq_four_advances``, ``seq_counts``, ``seq_expiry``, ``seq_modes``,
       ``seq_xtrig``, ``seq_group_bytes``, ``seq_restart_min``,
       ``seq_overlap``, ``seq_gap_positions``, ``seq_position_steps``,
       ``seq_reset``, ``seq_restart_above_final``, ``seq_wide_counts``
   * - ``tb_group``, ``tb_group_lanes4``
     - ``pho_destripe``, ``pho_group_match_top``
     - byte-serial model in the bench
     - ``group_random_1``, ``group_random_2``, ``group_random_3``,
       ``group_lanes4_1``, ``group_random_init_5``, ``group_steady_9``,
       ``group_steady_lanes4_10``
   * - ``tb_dict``
     - ``pho_dict_top`` with a behavioural insert engine (``dict.f``) or with
       ``pho_dict_insert`` (``dict_engine.f``)
     - lookup rules in the bench
     - ``dict_random_1``, ``dict_fill_2``, ``dict_lanes1_3``,
       ``dict_lanes16_4``, ``dict_random_init_5``,
       ``dict_engine_random_6``, ``dict_engine_fill_7``,
       ``dict_clear_edge_8``, ``dict_engine_clear_edge_9``,
       ``dict_windows_10``, ``dict_windows_lanes1_11``,
       ``dict_windows_lanes16_12``
   * - ``tb_dict_insert``
     - ``pho_dict_insert``
     - ``pho_ref_dict_insert``, hand-worked results
     - ``dict_insert_results``, ``dict_insert_cycle``,
       ``dict_insert_moves32``, ``dict_insert_moves33``,
       ``dict_insert_delete_clear``, ``dict_insert_busy``,
       ``dict_insert_reset``, ``dict_insert_random``,
       ``dict_insert_random_2``, ``dict_insert_random_3``
   * - ``tb_capture``, ``tb_capture_lanes4``
     - ``pho_capture_top``, ``pho_capture_buffer``, ``pho_axi_dma``
     - capture model and AXI4 memory in the bench
     - ``capture_basic``, ``capture_short``, ``capture_disarm``,
       ``capture_errors``, ``capture_rate``, ``capture_reset``,
       ``capture_random``, ``capture_lanes4``, ``capture_long``,
       ``capture_cycle_wrap``, ``capture_end_commands``, ``capture_beyond``,
       every ``capture_segment_`` test
   * - ``tb_regs``, ``tb_regs_trig_only``
     - ``pho_regs``
     - register map model in the bench
     - ``regs_directed``, ``regs_random``, ``regs_random_3``,
       ``regs_features``, ``regs_trig_only``, ``regs_trig_only_random``,
       ``regs_trig_only_features``
   * - ``tb_ram``
     - ``pho_ram_1r1w``, ``pho_ram_1p``
     - memory array in the bench
     - ``ram_random``, ``ram_random_init``
   * - ``tb_xlink``
     - ``pho_xlink``, ``pho_xlink_ring``
     - ``pho_ref_xlink``
     - every ``xlink_`` test but the ``xlink_top_`` tests
   * - ``tb_xlink_top``
     - ``pho_trig_top``, 4 lanes, without dictionary and capture
     - ``pho_ref_xlink``
     - ``xlink_top_registers_15``, ``xlink_top_registers_17``
   * - ``tb_xlink2``
     - two ``pho_trig_top`` instances of 4 lanes without dictionary and
       capture, linked both ways
     - ``pho_ref_top`` for each instance, ``pho_link_delay``
     - every ``xlink2_`` test
   * - ``tb_top``
     - ``pho_trig_top``, 16 lanes
     - ``pho_ref_top``, ``pho_axi_mem``
     - ``top_smoke``, ``top_skew_limit``, ``top_skew_beyond_limit``,
       ``top_four_advances``, ``top_commit_trigger``, ``top_bit_slip``,
       ``top_stopped_lane``, ``top_marker_phases``, ``top_timebase_slip``,
       ``top_reset_traffic``, ``top_first_window``, ``top_arm_timestamp``,
       ``top_random``,
       ``top_random_init``, ``top_restart_above_final``,
       ``top_regress_stop_level``, ``top_status_disarm_level``,
       ``top_status_disarm_running``, every ``top_group_`` test but
       ``top_group_lanes4``, every ``top_dict_`` test, every
       ``top_capture_`` test, every ``top_plan_`` test, every
       ``top_drop_realign_`` test, every ``top_relock_`` test, every
       ``top_chain_`` test, every ``top_segment_`` test, every
       ``top_xlink_`` test, ``top_random_xlink``, every ``top_latency_``
       test, ``top_capture_trigger_beyond``, ``top_restart_next_cycle``
   * - ``tb_top_lanes4``
     - ``pho_trig_top``, 4 lanes
     - ``pho_ref_top``, ``pho_axi_mem``
     - ``top_group_lanes4`` and a ``top_lanes4_`` test for every ``tb_top``
       test. Group sizes, lane numbers and dictionary positions follow
       ``NUM_LANES``, so ``top_lanes4_group_sizes`` splits the four lanes
       into two groups in every way, ``top_lanes4_dict_range`` places its
       second group on lanes 2 and 3, and ``top_lanes4_dict_placement``
       streams two entries a word instead of four.
   * - ``tb_top_trig_only``
     - ``pho_trig_top`` without dictionary and capture
     - ``pho_ref_top``
     - ``top_trig_only``, ``top_trig_only_dict_false``,
       ``top_trig_only_segment`` and a ``top_trig_only_`` test for every
       ``tb_top`` test but the ``top_dict_``, ``top_capture_``,
       ``top_plan_capture_`` and ``top_segment_`` tests, which need the units
       that this build leaves out

.. list-table:: Bound checkers
   :header-rows: 1
   :widths: 40 60

   * - Checker
     - Bound to
   * - ``pho_deskew_checker``
     - ``pho_deskew_top``
   * - ``pho_lane_match_checker``
     - ``pho_lane_match_array``
   * - ``pho_merge_checker``
     - ``pho_event_merge``
   * - ``pho_seq_checker``
     - ``pho_seq_top``
   * - ``pho_trig_io_checker``
     - ``pho_trig_io``
   * - ``pho_regs_checker``
     - ``pho_regs``
   * - ``pho_group_match_checker``
     - ``pho_group_match_top``
   * - ``pho_dict_checker``
     - ``pho_dict_lookup_port``
   * - ``pho_dict_insert_checker``
     - ``pho_dict_insert``
   * - ``pho_capture_checker``
     - ``pho_capture_top``
   * - ``pho_axi_checker``
     - ``pho_axi_dma``
   * - ``pho_xlink_checker``
     - ``pho_xlink``

Coverage of the specification
=============================

The tables name the tests whose code checks each rule. A rule marked "not
covered" has RTL that no test checks yet.

Lane ingress
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - ``msb_first`` bit reversal and ``invert``, in all four combinations
     - ``deskew_random``, ``deskew_reset``, ``top_smoke``,
       ``top_skew_limit``, ``top_marker_phases``
   * - Valid gaps are skipped by bit counts, windows and histories
     - ``deskew_random``, ``deskew_limits``, ``deskew_pairing``,
       ``top_random``
   * - Lane down after ``down_limit`` + 1 low samples, cleared by a valid
       sample, with 0 disabling it
     - ``deskew_random``, ``deskew_slip``, ``deskew_overflow``,
       ``top_stopped_lane``
   * - Low count starting at reset for a lane that never sends
     - ``top_plan_lane_down``
   * - ``down`` readable in ``LANE_STATUS``
     - ``top_plan_lane_down``
   * - A lane low for longer than the gap count holds (511 cycles) stays
       down, also under a limit lowered or set again late
     - ``top_plan_gap_saturation``, with a lane outside every group low for
       over 1,000 cycles from reset and a lane of a locked group stopped
       for 900 cycles
   * - Lane setting written while its group is enabled acts from W or W+1
     - ``top_plan_lane_setting``, with a valid gap of the lane at W, so
       that the words from W+1 on must use the new setting
   * - PHY and cross-trigger inputs ignored during reset
     - ``deskew_reset``, ``merge_random_1``, ``top_reset_traffic``

Groups and alignment
--------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Enable starts SEARCH, clearing ``enable`` returns to DISABLED at once
     - ``deskew_random``, ``deskew_markers``, ``deskew_pairing``
   * - Enable refused for a range beyond ``NUM_LANES``, a ``lane_count`` of
       0 or an overlap (``overlap_refused``)
     - ``deskew_pairing``
   * - Enable refused for a period of 1 to 19 (``period_refused``), 20
       accepted, retry by writing 0 then 1
     - ``deskew_pairing``
   * - Two enables in one cycle, one moving onto the other's old range
     - ``deskew_pairing``
   * - Writes to an enabled group ignored except clearing ``enable``
     - ``deskew_random``, ``regs_directed``
   * - A lane in no enabled group delivers no words
     - ``deskew_pairing``, ``deskew_phases``
   * - Marker compare with mask, ``marker_len`` from 8 to 64 and its clamp
     - ``deskew_markers``, ``deskew_random``
   * - Search window of t_first to t_first+10, a lane that misses it gives
       ``error_event``
     - ``top_plan_search_window``, a lane hitting at t_first+10 and at
       t_first+11 in alternate rounds, and a lane without the marker. The
       realign is placed just after the later lane passes a marker instance,
       so that every round has the intended outcome.
   * - Reference lane by settle score, lowest lane on a tie
     - ``deskew_random``, ``deskew_phases``, ``deskew_limits``, and
       ``deskew_model`` for the scoring and ties of the model itself
   * - Byte phase p, all 32 values
     - ``deskew_phases``, ``top_marker_phases``
   * - Skew limit of 320 UI, locks at 256 UI with gaps, refused at 321 UI
     - ``deskew_limits``
   * - Lanes exactly 256 UI apart without wander lock with exactly that skew
       in the skew registers, with no valid gap and with gaps common to the
       lanes of the group
     - ``top_skew_limit``, ``top_lanes4_skew_limit`` and
       ``top_trig_only_skew_limit``, which compare every lane's register with
       the model and with the lags of the PHY lanes and need 20 triggers
   * - The largest skew that locks (320 UI measured) locks, and 321 UI sets
       ``error_event``, starts a new search and updates the skew registers,
       with a marker period of 24 words, longer than (321 + 320) / 32
     - ``top_skew_beyond_limit``, ``top_lanes4_skew_beyond_limit`` and
       ``top_trig_only_skew_beyond_limit``, with no wander. Three rejected
       attempts are checked. A word that the rejected group delivers is
       caught by the hit counter of its dense matcher, which must stay at
       zero, because its triggers can fall in cycles that group 0 also
       triggers.
   * - Wrong pairing on a short period measured over the limit
     - ``deskew_pairing``
   * - Skew report at each t_end, passed or failed, 0 after reset
     - ``deskew_limits``, ``deskew_reset``, ``deskew_random``, every
       ``top_`` test
   * - Skew report saturated to -512 and 511
     - ``top_plan_skew_extreme`` reads 511 with a lane at 16 unread words,
       the reference lane at 1 and marker phases 0 and 31 at t_end. This is
       the largest skew a settle measures without an overflow (32 x 15 + 31
       UI), so the clamp itself is not reached. A larger value needs a lane
       over the FIFO limit at t_end, and the specification does not say
       whether that attempt still updates the skew. A skew of -512 UI needs
       a lane 16 words behind the reference lane, and a lane that falls
       behind for more than half of settle scores most often and becomes the
       reference lane itself.
   * - Aligned words in order, without loss or duplication, each bit the same
       transmitted UI on all lanes
     - every ``deskew_`` test
   * - First delivered word at t_lock+17 or later, marked ``first``
     - every ``deskew_`` test
   * - Stream starting at F(t_end), inside an aligned word when a lane is
       late for its word at t_end, with windows and histories beginning at
       that bit
     - ``top_latency_relock_wander`` and the same test on the 4-lane and
       trigger-only builds
   * - Reference cycle T(n) is the latest sampling over the group
     - every ``deskew_`` test, every ``top_`` test
   * - Each bit delivered in the reference cycle of the latest sampling of
       its copies over the group, with advances of 0 to 32 bits and
       frontiers inside aligned words
     - ``top_latency_wander_gap``, ``top_latency_wander_random``,
       ``top_latency_steady`` and the same tests on the 4-lane and
       trigger-only builds, against the PHY's sampling records, and the
       injected patterns of the ``top_group_`` tests and the placed errors of
       the ``top_prbs_`` tests
   * - Realign, disable or return to SEARCH while an aligned word is partly
       delivered, with the events of the delivered bits standing and the word
       never captured
     - ``top_partial_realign``, ``top_partial_disable``, ``top_partial_loss``
       and the same tests on the 4-lane and trigger-only builds. The frontier
       lies 8 bits into every aligned word, and the realign, the disable or a
       lane going down with ``auto_realign`` set lands while bits 0 to 7 of
       word N are delivered. A pattern ending at bits 0 to 7 of word N
       triggers 18 cycles after the latest sampling of its last bit, with its
       offset and timestamp, and one ending at bits 8 to 31 gives no trigger
       and no hit. In the builds with capture the drained records hold word
       N-1 in the entry before the trigger entry and never hold word N, and
       the next word of the group is the first after the next lock, marked
       first. The trigger entry is that word in the 4-lane build, and the
       entry of cycle T+1 of a second group in the default build.
   * - Marker monitor, loss at the detection cycle, period 0 turns it off
     - ``deskew_slip``, ``deskew_markers``, ``top_bit_slip``
   * - Loss by a down lane
     - ``deskew_slip``, ``top_stopped_lane``
   * - FIFO overflow while LOCKED is a loss
     - ``deskew_overflow``, ``deskew_fifo_17``
   * - FIFO limit: 16 unread words hold without a flag, 17 are an overflow
     - ``deskew_fifo_16``, ``deskew_fifo_17``, ``top_plan_fifo_16``,
       ``top_plan_fifo_17``
   * - The word of the overflow cycle is lost and the stored words stay, in
       LOCKED and in a group held lost
     - ``top_plan_unread_locked`` (auto-realign), ``top_plan_unread_held``
       (held lost by the overflow) and ``top_plan_unread_lost`` (held lost
       by a bit slip first), each with 15, 16, 17 and 18 unread words and
       with the 17th word in a cycle with and without a delivered word. The
       captured words around the overflow are compared.
   * - A marker hit does not count when the lane dropped its hit word or one
       of the three valid words before it, and the lane waits for a later
       hit
     - ``top_drop_realign_0`` to ``top_drop_realign_3`` and
       ``deskew_drop_realign_0`` to ``deskew_drop_realign_3``, with 0 to 3
       lane words between the last dropped word d and the realign. Each test
       places the marker with its first bit in d, with its last bit in d,
       with its first bit in d+1, and with its first bit in d+2 so that the
       hit lies in d+3 (the last word that the drop refuses) or in d+4. The
       test works out from the rule whether each hit falls in the search and
       whether it counts, and requires the model to ignore exactly the
       refused hits and to lock on the placed marker only when its hit
       counts. With 3 words between, every hit of the search lies in d+4 or
       later, so those tests show that the rule refuses no more than it
       must. The top-level tests compare the captured words, the triggers
       and the hit and suppressed counters with the model, and the deskew
       tests compare every aligned word, flag, status value and skew report.
   * - FIFO overflow in SEARCH or SETTLE is an alignment error
     - ``top_plan_settle_overflow`` and ``top_plan_unread_settle`` in SETTLE,
       with 15, 16, 17 and 18 unread words. In SEARCH a lane holds at most 14
       unread words before the search window closes, which
       ``top_plan_unread_search`` reaches with the later lane hitting on the
       last cycle of the window and one cycle after it.
   * - FIFO underflow
     - asserted impossible by ``pho_deskew_checker``
   * - ``auto_realign`` = 1 searches again from T_d+1
     - ``deskew_slip``, ``top_bit_slip``
   * - ``auto_realign`` = 0 holds ``lost`` until a realign
     - ``deskew_slip``, ``deskew_overflow``, ``top_bit_slip``,
       ``top_stopped_lane``
   * - Realign while searching or settling restarts the search
     - ``deskew_markers``
   * - Realign of a locked group, of a disabled group (ignored), and in the
       cycle of a loss
     - ``deskew_random``, ``deskew_pairing``, ``deskew_slip``
   * - Realign in the cycle of a lock
     - ``top_plan_realign_lock``, at t_end - 1, t_end and t_end + 1
   * - Disable while settling
     - ``deskew_markers``
   * - Disable during a loss clears ``lost`` and keeps ``loss_event``
     - ``top_plan_disable_loss``, one cycle before the loss and 1, 6 and 30
       cycles after it
   * - Disable in the loss cycle itself
     - ``top_plan_disable_loss_cycle``. The group is DISABLED in cycle W, so
       no loss is detected and ``loss_event`` stays clear. Only a realign is
       given the rule that a loss in its cycle still sets ``loss_event``.
   * - ``first_lane_ui`` in every state, through searches
     - every ``deskew_`` test, ``top_timebase_slip``, every ``top_relock_``
       test against the PHY's records from each relock to its first word

Lane matchers
-------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Masked compare at all 32 offsets in equal and not-equal mode
     - ``match_random_1``, ``match_random_2``, ``match_lanes4_1``,
       ``match_random_init_4``
   * - ``length`` clamped below 8 and above 64
     - ``match_random_1``, ``match_random_2``
   * - A mask without a set bit in the length never hits, in either mode
     - ``match_random_1``, ``match_random_2``
   * - Window over gaps and advances of 1 to 32 bits, reaching back up to
       159 bits
     - ``match_random_1``, ``match_random_2``, ``match_chain_5``
   * - Hits only at positions from the window's start up, none in a gap
     - ``match_random_1``, ``match_random_2``, ``match_chain_5``
   * - No hit for a window reaching before the stream's first bit, with the
       stream starting in a partial window or in a cycle without a new bit
     - ``match_random_1``, ``match_random_2``
   * - Whole words and gaps only, as in steady state
     - ``match_steady_8``, ``match_steady_chain_lanes4_9``
   * - Hits at stage 7, new setup from the windows of Tc on
     - ``match_random_1``, ``match_random_2``
   * - ``NUM_LANES`` = 4
     - ``match_lanes4_1``

Group matchers
--------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Bytes framed on p, end offsets e_i and de-striped order
     - every ``group_`` test, ``top_group_phases_small``,
       ``top_group_phases_wide``, ``top_group_phases_whole``,
       ``top_group_lanes4``
   * - Length in whole bytes, window over two group words, invalid bytes
     - every ``group_`` test, ``top_group_windows``
   * - Several byte hits at one offset give one occurrence, and the hit
       counter adds every byte hit
     - every ``group_`` test, ``top_group_bytes``, sequencer side in
       ``seq_group_bytes``
   * - Hits of a suppressed group forced to zero and counted
     - ``top_group_bytes``
   * - Frontier windows of every advance from 0 to 32 bits, bytes handled in
       the cycle of their last bit at its window position, every first_end,
       column turn and start column, no hit in an old column, and a stream
       that begins inside a word
     - every ``group_`` test but ``group_steady_9`` and
       ``group_steady_lanes4_10``
   * - Windows on word boundaries only (start 0, phase 0), as before the
       frontier windows
     - ``group_steady_9``, ``group_steady_lanes4_10``

Chained matchers
----------------

The model evaluates a chained pair bit by bit as one window of 64 + Lh bits
of the lane's aligned stream, or of 64 + Lh bits ending with a byte of the
group's de-striped stream, and takes nothing from the structure of the RTL.
Every test compares the triggers at their cycle, offset, timestamp and
latency of 18 and reads every hit counter against the model. The tests also
check that the model itself sees each placed window hit where the stimulus put
it, so that a test cannot pass on a window that never arrived.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - ``chain`` in bit 12 of MATCH_CONFIG on odd matchers, reserved on even
       ones, shadowed
     - ``top_chain_lane_offsets``, ``top_chain_group_small``
   * - Lane pair window of 64 + Lh bits at every offset, over five aligned
       words with valid gaps, with Lh of 1, 36 and 64 and the tail's
       ``length`` ignored
     - ``top_chain_lane_offsets``
   * - Head length 0 acting as 1 and values above 64 acting as 64
     - ``top_chain_lane_offsets``, ``top_chain_span``, ``top_random``
   * - Group pair of 8 + Lh/8 bytes at every byte phase on groups of 1, 2, 3
       and 16 lanes (1, 2, 3 and 4 in the 4-lane build), head lengths
       rounded down to whole bytes, the head following the tail's group
     - ``top_chain_group_small``, ``top_chain_group_two``,
       ``top_chain_group_whole``
   * - Not-equal mode set by the tail alone, a pair with no compared bit
       never hitting, a head mask alone deciding
     - ``top_chain_not_equal``
   * - Hits on the tail's hit vector and HIT_COUNT, none on the head's
     - every ``top_chain_`` test, through the counter reads of the final
       checks
   * - Commit setting or clearing ``chain`` while windows arrive, one in the
       middle of a window and one in the cycle of a chained hit
     - ``top_chain_commit``, ``top_random``
   * - No hit for a window that reaches back before the group's first
       delivered word, the first hit at bit 64 + Lh - 1 after it, also after
       a loss and realign in the middle of a pattern
     - ``top_chain_realign``
   * - Span of 64 + Lh for a chained tail, minimum distance met to the UI
       and missed by one at 128 and at 65 UI (head length 1)
     - ``top_chain_span``
   * - Random setups and the regression mix with chained lane and group pairs
       (``+chain_percent``, 25 unless set)
     - ``top_random``, ``top_lanes4_random``, ``top_trig_only_random``,
       ``make regress``

Dictionary
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Lookup of the 2, 4, 6 and 8-byte windows at four byte positions,
       longest hit reported with its ID
     - every test of ``tb_dict``, ``top_dict_lengths``, ``top_dict_ports``
   * - Invalid bytes and positions of 4N or more give no hit
     - ``top_dict_invalid``, ``top_dict_range``, and every test of
       ``tb_dict``, where only ``dict_lanes16_4`` and
       ``dict_windows_lanes16_12`` have no position of 4N or more
   * - A position's byte placed in window column (c - turn) mod 4, looked up
       only in a new column, reported at its window position, and placed by
       the lane count of a group taken at a lock or a commit from its first
       window
     - every test of ``tb_dict``, with hits at every turn and start column
       and in the first window of a lock required by ``dict_windows_10``,
       ``dict_windows_lanes1_11`` and ``dict_windows_lanes16_12``
   * - ``h0`` and ``h1`` of the worked example (0x1234 gives 0x26 and 0x36)
     - every test of ``tb_dict`` on the RTL hash, ``dict_insert_results``
       and ``top_dict_lengths`` on the models
   * - ``h1`` reaches all 256 indexes of half 1
     - ``dict_insert_results``, odd indexes in ``top_dict_present``
   * - Insert results done, present and failed, delete results done and not
       found, clear
     - ``dict_insert_results``, ``dict_insert_cycle``,
       ``dict_insert_moves33``, ``dict_insert_delete_clear``,
       ``top_dict_present``, ``top_dict_failed``
   * - A cuckoo path that revisits a slot is rejected and the other
       candidate's path is tried
     - ``dict_insert_cycle``, ``dict_insert_moves32``, ``top_dict_failed``
   * - A path whose S_32 is taken is rejected, ``dict_moves`` from 0 to 64
     - ``dict_insert_moves32``, ``dict_insert_moves33``,
       ``top_dict_failed``
   * - Lookups during an insert or delete never miss an entry present before
       and after
     - ``dict_engine_random_6``, ``dict_engine_fill_7``,
       ``top_dict_relocation``, and every ``dict_insert_`` test on the
       candidate slots
   * - Clear after reset with busy set, command while busy refused
     - ``dict_insert_busy``, ``dict_insert_reset``, ``top_dict_reset``,
       ``top_dict_relocation``
   * - No hit until the clear after reset has finished, a stale entry in the
       slot cleared last looked up in every word through the fall of busy
     - ``dict_clear_edge_8``, and ``dict_engine_clear_edge_9`` with the
       engine's own clear order
   * - At least 99% of random patterns placed at 40% occupancy of each table
     - ``dict_insert_random``, ``dict_insert_random_2``,
       ``dict_insert_random_3``, ``top_dict_placement``
   * - Hits of the dictionary group suppressed and counted
     - ``top_dict_lost``
   * - Byte order following the current ``first_lane`` and ``lane_count`` of
       the dictionary group after it is enabled again with another
       ``lane_count`` and no commit
     - ``top_dict_reenable_order``
   * - Dictionary selector with ``dict_id`` and ``dict_id_mask``
     - ``seq_group_bytes``, ``seq_random``, ``top_dict_lengths``,
       ``top_dict_ports``, ``top_dict_present``, ``top_dict_invalid``

Merge, positions and counters
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Events and positions at stage 8, positions relative to the arm anchor
     - ``merge_random_1``, ``merge_dense_2``, ``merge_sparse_3``,
       ``merge_lanes4_4``
   * - Position base from the frontier UI, with start, phase and the
       popped-word flag of the window, and start 32 outside LOCKED
     - ``merge_random_1``, ``merge_dense_2``, ``merge_sparse_3``,
       ``merge_lanes4_4``
   * - Anchor taken at arm and at rearm while armed, not at an ignored rearm
     - ``merge_random_1``, ``merge_sparse_3``
   * - UI 0 of a timestamp is bit 0 of the first aligned word at or after Ta
     - ``top_arm_timestamp``, every ``top_`` test
   * - Positions from the word offset and start of the distance group, and
       the offset equal to the timestamp modulo 32, with frontiers inside
       aligned words
     - ``top_latency_wander_gap``, ``top_latency_wander_random``,
       ``top_capture_trigger_beyond``
   * - A completion below the start of its distance group, from an event of
       another group or a cross-trigger input, reporting the offset and
       timestamp of the group's first new bit
     - ``top_frontier_below_start`` and the same test on the 4-lane and
       trigger-only builds
   * - Positions across the 48-bit wrap
     - ``merge_random_1``, ``seq_gap_positions``
   * - Lane matcher hits of a lost group suppressed from T_d
     - ``merge_random_1``, ``merge_dense_2``, ``top_bit_slip``,
       ``top_stopped_lane``
   * - Events between a slip and its detection not suppressed
     - ``top_bit_slip``, ``top_timebase_slip``
   * - Suppressed counter adds the removed bits
     - ``merge_random_1``, ``top_bit_slip``
   * - Hit counter adds hits after suppression at edge T+11, armed or not
     - ``merge_random_1``, ``merge_dense_2``, ``merge_sparse_3``
   * - Clear at edge W keeps the hits of reference cycle W-10 and later
     - ``merge_random_1``, ``merge_dense_2``
   * - Saturation at the largest count
     - ``merge_random_1`` on 16-bit and 20-bit copies of
       ``pho_event_merge_counter``, and the proof ``merge_counter`` of
       ``make formal`` on the 32-bit counter with addends of 1 to 16 bits,
       which starts from any count.
   * - Counter read within the transfer window, exact after 16 quiet cycles
     - every ``top_`` test

Cross-trigger inputs
--------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Event of the sampling cycle, ``enable``, ``invert`` and
       ``edge_detect``
     - ``merge_random_1``, ``top_random``
   * - Sample before the first one after reset counts as 0
     - ``merge_random_1``
   * - Edge detect across a commit that changes ``invert``, with x(n-1)
       complemented under the setting of cycle n
     - ``top_plan_xtrig_invert``

Cross-trigger link
------------------

The unit tests compare the link with ``pho_ref_xlink`` after every edge. The
top-level tests check every trigger that a release causes at its cycle,
offset and timestamp, so that an on-time message of a trigger at edge t must
pulse the receiving level's output at edge t + L + 18. The two-instance tests
do the same across the two instances and read the link registers of both
against their models.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Link time 0 after reset, advancing by 1 modulo 256, and ring slots
       wrapping through 63 while messages wait
     - ``xlink_wrap_2``, every ``xlink_`` test through the link time read
       after each edge
   * - A pulse is a rising edge of the samples, a wide pulse aligns once, and
       ``pulse_time`` takes P at the load edge
     - ``xlink_wide_7``, ``xlink2_wide_pulse``, ``top_xlink_sync``
   * - In one-shot mode the first pulse after reset or after ``sync_enable``
       is set aligns without a check, and later pulses are only checked
     - ``xlink_oneshot_5``, ``top_xlink_sync``, ``xlink2_skew``
   * - ``sync_enable`` set at the edge that samples the pulse and one edge
       after it, messages before the first alignment
     - ``xlink_oneshot_5``
   * - In continuous mode every pulse is checked and aligns
     - ``xlink_continuous_6``, ``xlink2_wide_pulse``, ``top_xlink_sync``
   * - A checked pulse off the link time sets ``sync_error`` at edge s + 2
       and interrupt status bit 18
     - ``xlink_oneshot_5``, ``xlink_continuous_6``, ``top_xlink_registers``,
       ``xlink_top_registers_15``
   * - A load that changes the link time clears every ring and counts each
       occupied slot once, messages merged in a slot and a mask of 0
       included, and the release of cycle s + 1 is 0
     - ``xlink_continuous_6``, ``xlink2_realign``, ``top_xlink_sync``
   * - A load that keeps the link time clears nothing, with pulses a multiple
       of 256 cycles apart
     - ``xlink2_wide_pulse``, ``top_xlink_sync``
   * - Pulse and message in one cycle, a message at the load edge, and
       triggers around the load edge sent with the old and new time
     - ``xlink2_realign``, ``xlink_continuous_6``
   * - ``synced`` falls at W + 1 after ``sync_enable`` is cleared, and
       messages while unsynced are dropped and counted
     - ``top_xlink_registers``, ``top_xlink_sync``, ``xlink_oneshot_5``
   * - Valid, mask and tag of the transmit port registered with
       ``trig_valid``, and nothing sent while unsynced or in reset
     - every ``xlink_`` test, every ``top_`` test through the transmit port
       monitor
   * - Age of every value up to L - 1 on time and of L or more late, a tag
       ahead of the link time late, on every link and several values of L
     - ``xlink_ages_1``, ``top_xlink_delays``
   * - Release in the cycle whose link time is the tag plus L, whatever the
       delay of the message up to L - 1, with delays that change from one
       message to the next
     - ``xlink_jitter_3``, ``top_xlink_delays``, ``xlink2_skew``,
       ``top_random_xlink``
   * - At the smallest L of 2 only a delay of 1 is on time
     - ``xlink2_min_latency``
   * - All four outputs sent in one message, and four links released in one
       cycle
     - ``xlink_four_4``
   * - Messages of one slot merged by OR, and counted once when a load
       clears them
     - ``xlink_continuous_6``
   * - A disabled link ignores its messages, and a disable clears its ring at
       W + 1 without counting, also at the edge of a load
     - ``xlink_disable_8``, ``xlink_meet_16``
   * - Drop count of 16 bits saturating at 65,535, the ``drop`` bit of
       ``LINK_EVENTS`` and interrupt status bit 19 at edge a + 2
     - ``xlink_saturate_10``, ``xlink_clear_9``, ``top_xlink_registers``,
       ``xlink_top_registers_15``
   * - ``clear_drops`` keeping the drops of edge W - 1, and ``clear_ages``
       keeping the message of edge W, also at the edge of a load
     - ``xlink_clear_9``, ``xlink_meet_16``
   * - ``min_age``, ``max_age`` and ``age_seen`` from edge a + 1
     - every ``xlink_`` test, ``xlink2_skew``
   * - Ages both ways equal the link delays with the times aligned, and show
       the error of a ``sync_load`` that is off until a corrected load
     - ``xlink2_skew``, ``xlink2_miscalibrated``
   * - Sync skews of two instances cancelled by ``sync_load``
     - ``xlink2_skew``, and every ``xlink2_`` test at bring-up
   * - L refused with ``pslverr`` while a link is enabled or outside 2 to
       63, and taken with the links disabled
     - ``top_xlink_delays``, ``top_xlink_registers``,
       ``xlink2_latency_change``, ``xlink_top_registers_15``,
       ``regs_directed``
   * - Link registers read as after edge W - 3
     - ``xlink_top_registers_15``, ``xlink_top_registers_17``,
       ``top_xlink_registers``, and every ``xlink2_`` test
   * - ``source`` and ``link_mask`` of ``XTRIG_CONFIG``, with ``invert`` and
       ``edge_detect`` on a release of two successive cycles
     - ``top_xlink_edges``
   * - Commit that changes ``source`` in the cycle of a release and next to
       it, and commits that keep it
     - ``top_xlink_commit_release``
   * - Reset in mid-traffic, with messages and a high ``sync_in`` during the
       reset, and the first pulse after it
     - ``xlink_reset_11``
   * - Reset of one instance alone, with a read in the first cycle after it,
       and the next periodic pulse aligning it while its peer only checks
     - ``xlink2_reset_one``
   * - Random settings, pulses, delays and commands
     - ``xlink_random_12``, ``xlink_random_13``, ``xlink_random_long_18``,
       ``top_random_xlink``, ``top_lanes4_random_xlink``,
       ``top_trig_only_random_xlink``, ``make regress``
   * - An on-time message released exactly once in the cycle of its tag
       plus L, a late or dropped one never
     - the proof ``xlink_ring`` of ``make formal``, and every ``xlink_`` test

Sequencer
---------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Lane matcher, group matcher, dictionary and cross-trigger selectors,
       random truth tables
     - ``seq_random``, ``seq_random_2``, ``seq_random_3``
   * - Row 0 false, a cross-trigger alone counts once per cycle at position
       31, with matchers it qualifies their positions
     - ``seq_xtrig``
   * - Events of several groups at one offset are one occurrence
     - ``seq_group_bytes``
   * - Counts above 32, exactly 32 in one cycle, count 0 acting as 1
     - ``seq_counts``
   * - Count of 1,024 or more
     - ``top_plan_count`` (1,024, 1,025, 4,099 and 65,537)
   * - Effective minimum from ``min_distance``, 8 and the span of appearing
       selectors
     - ``seq_four_advances``, ``seq_overlap``
   * - Four advances in one cycle, minimum met to the UI and missed by one
     - ``seq_four_advances``, ``top_four_advances``
   * - No minimum after a boundary entry
     - ``seq_restart_min``, ``seq_modes``
   * - Passed maximum, restart at the next boundary to ``restart_level``
     - ``seq_expiry``, ``top_restart_above_final``
   * - Timeout, with a completion in the last cycle winning
     - ``seq_expiry``
   * - Passed maximum and timeout in one cycle
     - ``top_plan_max_timeout``
   * - Distance group without a new bit, next UI at every position
     - ``seq_gap_positions``, ``seq_random``
   * - Restart and continuous re-entry at the start of the next cycle,
       landing inside an aligned word, so that one transmitted stream gives
       a second trigger
     - ``top_restart_next_cycle`` and the same test on the 4-lane and
       trigger-only builds
   * - Commit while a group's frontier lies inside an aligned word, each
       group switching at its own frontier
     - ``top_frontier_commit`` and the same test on the 4-lane and
       trigger-only builds
   * - Arm with the distance group's frontier inside a word, E = U_g(Ta, 0)
     - ``top_frontier_arm`` and the same test on the 4-lane and trigger-only
       builds
   * - Negative distance and positions that step at a relock
     - ``seq_gap_positions``
   * - Minimum, maximum and timeout of a level entered before a step of its
       group's position and compared after it, back and forward, single-shot
       and continuous, with the entry in a gap and in a word
     - ``seq_position_steps``, ``seq_random`` (steps of up to 40 UI either
       way at the first word after a gap)
   * - Minimum, maximum and timeout of a level entered before a loss of its
       distance group, or in the last settle cycle, and compared after the
       relock, with the position stepping back or forward at the lock, in
       single-shot and continuous mode
     - ``top_relock_back_single``, ``top_relock_back_continuous``,
       ``top_relock_forward_single``, ``top_relock_forward_continuous``, and
       the same tests on the 4-lane and trigger-only builds
   * - Single-shot and continuous modes
     - ``seq_modes``, ``seq_expiry``
   * - Arm, rearm while running or stopped, rearm while disarmed ignored,
       disarm
     - ``seq_modes``, ``seq_four_advances``, ``seq_random``
   * - Commit while disarmed, running and stopped, and arm with commit
     - ``seq_modes``
   * - Disarm in the cycle of a completion
     - ``top_plan_disarm_completion``, one cycle before, in and after it
   * - Completion group and timestamp on the level's ``distance_group``
     - ``seq_gap_positions``, ``top_marker_phases``
   * - ``level`` and ``stopped`` status
     - every ``seq_`` test, ``regs_directed``
   * - ``level`` after a single-shot trigger, through a commit while
       stopped, after the disarm, and after a commit or rearm while disarmed
     - ``top_status_disarm_level``, with trigger words begun at levels 0, 1
       and 3, and ``top_regress_stop_level``
   * - ``level`` 0 after reset and while disarmed after a disarm from a
       running level
     - ``top_status_disarm_running``, from levels 1, 2 and 3
   * - Reset in mid-traffic
     - ``seq_reset``

Trigger outputs
---------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Pulse, offset, timestamp and group at stage 18 for an enabled output
     - ``merge_random_1``, every ``top_`` test
   * - No pulse from a disabled output
     - ``merge_random_1``, ``top_commit_trigger``
   * - Two outputs naming one level both pulse
     - ``top_commit_trigger``
   * - Output settings change between the completions of Tc - 1 and Tc
     - ``merge_random_1``, ``top_commit_trigger``
   * - Each pulse sets the trigger interrupt status of its output
     - ``merge_random_1``, ``regs_directed``

Capture and DMA
---------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - One entry per cycle with a delivered word, trigger entry and marker
     - every ``capture_`` test, ``top_capture_basic``,
       ``top_capture_wrap``, ``top_capture_commit``, ``top_capture_slip``
   * - Trigger entry of cycle T+1 when the trigger's UI lies beyond the word
       its distance group delivered in T, shown by the group-valid bits of
       the drained records
     - ``top_capture_trigger_beyond`` and the same test on the 4-lane build.
       Every ``top_capture_`` and ``top_segment_`` test that drains, in the
       default and 4-lane builds, derives each segment's trigger entry, the
       record of its group's word and its table row from the trigger pulses
       and the PHY's sampling records
   * - 2,048 - D entries from the trigger entry on, ``capture_count``
     - every ``capture_`` test, ``top_capture_depth``
   * - Trigger with fewer entries before it than the pre-trigger depth, whose
       window of D entries would reach back past RAM index 0 to the end of
       the RAM, and trigger entries at the last RAM index and at index 0
     - ``capture_short``, ``top_capture_basic``, ``top_capture_wrap``,
       ``top_capture_ram_wrap``. Every arm and rearm starts writing at RAM
       index 0, so a capture with fewer than D entries before its trigger
       never wraps the RAM itself.
   * - Largest pre-trigger depth of 2,032, a larger value refused
     - ``capture_basic``, ``capture_short``, ``capture_errors``,
       ``top_capture_depth``, ``top_capture_registers``
   * - Entries of cycles in which only a group other than group 0 delivers a
       word, with the trigger from that group
     - ``top_capture_groups``, ``top_lanes4_capture_groups``
   * - Disarm before the end abandons the capture
     - ``capture_disarm``, ``top_capture_basic``
   * - Record layout and metadata beat
     - every ``capture_`` test, every ``top_capture_`` test but
       ``top_capture_registers``
   * - Reference cycle of an entry 65,536 and 131,072 cycles after arm,
       where its low 16 bits carry
     - ``capture_cycle_wrap``
   * - Burst addresses and fields, ``wlast`` on the last beat, no burst
       across 4 KB, ``dma_base`` alignment refused
     - every ``capture_`` test and every ``top_capture_`` test but
       ``top_capture_registers`` for the addresses and fields,
       ``top_capture_registers`` for the alignment
   * - At most 32 outstanding bursts, unmatched responses ignored
     - asserted by ``pho_axi_checker`` in every simulation with the DMA
       and checked by ``pho_axi_mem`` and the capture bench, exactly 32 at
       the peak required by ``top_capture_rate``, unmatched responses in
       ``capture_errors``, ``capture_random``, ``top_capture_bresp``
   * - Drain keeps ``m_axi_wvalid`` high in at least 90% of ready cycles
       against 500 ns write responses and random backpressure
     - ``capture_rate``, ``capture_random``, ``top_capture_rate``
   * - SLVERR and DECERR counted, ``drain_error`` and ``drain_done``
     - ``capture_errors``, ``capture_random``, ``top_capture_bresp``
   * - Arm or rearm while a drain runs refused
     - ``top_capture_basic``, ``top_plan_capture_arm_end``
   * - Arm, rearm and disarm in each cycle from Tl - 3 to Tl + 8 around the
       last entry of a capture: the capture drains exactly when Tl < W, and
       ``capture_skipped`` reports an arm that starts no capture
     - ``capture_end_commands`` on the capture unit alone, and
       ``top_plan_capture_arm_end`` at the top level, which also checks the
       refusal from Tl + 7 on
   * - ``CAPTURE_STATUS`` edges: W + 5 after an arm or disarm, Tl + 5 at the
       end of a capture, a read showing the status of its first access cycle,
       and a disarm at Tl - 1 and Tl (abandoned) and Tl + 1 and Tl + 2
       (drained)
     - ``top_plan_capture_disarm_status``, and every ``capture_`` and
       ``top_capture_`` test for each status read
   * - Reset during a drain
     - ``capture_reset``, ``top_capture_reset_drain``

The segmented tests compare every host record, every row of the segment table,
``segments_ended``, ``TRIGGERS_NOT_CAPTURED`` and each status read with the
capture model. The top-level tests also check that each segment's records hold
exactly one trigger record and that the rows' timestamps and the records'
reference cycles share the time origin of the arm.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - S of 1, 2, 4, 8, 16 and 32, each segment written circularly within its
       own E entries
     - ``capture_segment_counts``, ``capture_segment_counts_lanes4``,
       ``top_segment_continuous_2``, ``top_segment_continuous_4``,
       ``top_segment_continuous_32``, and the proof ``capture_segments``
   * - Segments written around their own entries several times before the
       trigger, with trigger entries on the first and the last entry of a
       segment
     - ``capture_segment_wrap``, ``top_segment_wrap``
   * - A segment ends when E - D entries from its trigger entry on are
       written, and the next entry is the first of the next segment
     - every ``capture_segment_`` and ``top_segment_`` test
   * - D of 0 and of E - 16 at every S
     - ``capture_segment_counts``, ``capture_segment_counts_lanes4``, and
       E - 16 with S of 2, 4 and 32 in ``top_segment_continuous_2``,
       ``top_segment_continuous_4`` and ``top_segment_continuous_32``
   * - A segment with fewer than D entries before its trigger entry holds
       only those
     - ``capture_segment_short``, ``top_segment_wrap``
   * - A second trigger in a segment is not captured and counts in
       ``TRIGGERS_NOT_CAPTURED``, in single-shot and continuous mode
     - ``capture_segment_counts``, ``top_segment_continuous_2``,
       ``top_segment_continuous_4``, ``top_segment_continuous_32``,
       ``top_segment_early_rearm``, ``top_segment_wrap``
   * - A trigger decided after its segment ended is counted when its entry
       lies in the ended segment and taken by the next segment otherwise,
       and a trigger after the last entry of the capture is neither
     - ``capture_segment_lag``, with a trigger in every cycle of a
       segment's post-trigger part
   * - A trigger whose UI lies after the word that its distance group popped
       in its cycle takes the first entry of the next cycle or later, also
       after a gap, in the arm cycle and at the last entry of a segment
     - ``capture_beyond``, ``capture_segment_beyond``, and mixed with other
       triggers in ``capture_random``, ``capture_lanes4`` and every
       ``capture_segment_`` random test
   * - Trigger of cycle W - 16 considered by a capture ended by an arm or
       disarm of cycle W, and those of W - 15 to W - 1 neither taken nor
       counted, also after a capture that ended by itself
     - ``capture_segment_commands``
   * - Arm in the cycle after a trigger of a cycle without an entry
     - ``top_segment_arm_after_gap_1``, ``top_segment_arm_after_gap_4``
   * - Commit before, in and after the cycle of the event that decides a
       segment's trigger
     - ``top_segment_commit``
   * - Segment table rows, ``segments_ended``, rows of segments that have not
       ended reading 0, and ``SEGMENT_INDEX`` of five bits
     - every ``capture_segment_`` and ``top_segment_`` test,
       ``top_segment_registers``
   * - ``segment_done`` at Tl + 5 and interrupt status bit 17
     - ``top_segment_continuous_2``, ``top_segment_continuous_4``,
       ``top_segment_continuous_32``, ``top_segment_rearm``,
       ``regs_directed``
   * - Single-shot sequencer rearmed after each ``segment_done``, and rearms
       before a segment ends stopping on triggers of its post-trigger part
     - ``top_segment_rearm``, ``top_segment_early_rearm``
   * - Rearm of a segmented capture acting on the sequencer alone and keeping
       Ta, a rearm while ``segmented`` is 0 acting as an arm, and
       ``segmented`` lasting through the drain until the next arm or disarm
     - ``capture_segment_commands``, ``top_segment_rearm_after_arm``
   * - An arm with segments ended drains them with the settings of their
       capture, drops the segment in progress and sets ``capture_skipped``
     - ``capture_segment_commands``, ``top_segment_late``
   * - Disarm with segments ended drains them, and one with none ended
       abandons the capture
     - ``capture_segment_commands``, ``top_segment_disarm``
   * - Arm, disarm and rearm one cycle before, in and after the cycle of a
       segment's last entry
     - ``top_segment_command_end``, ``capture_segment_commands``
   * - Table and counts kept through the drain and by an arm that starts no
       capture, cleared by an arm that starts one, and settings written
       during a drain taken by the next arm
     - ``capture_segment_commands``, ``top_segment_late``,
       ``top_segment_disarm``
   * - Arm and segmented rearm during a segmented drain
     - ``capture_segment_commands``
   * - Records in time order, a gap showing as a step in the reference
       cycle
     - every ``capture_segment_`` and ``top_segment_`` test, through the
       records compared with the model
   * - Drain of 32 segments adds no cycle without a beat to that of one full
       buffer
     - ``capture_segment_rate``
   * - Reset in mid-capture and in mid-drain, with a read in the first cycle
       after it
     - ``capture_segment_reset``, ``top_segment_reset``
   * - Random S, D, delivery, triggers and commands
     - ``capture_segment_random``, ``capture_segment_lanes4``,
       ``top_segment_regress``, ``make regress``

Registers, commit, arm and interrupts
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Reset values, access types and read-back over the whole map
     - ``regs_directed``, ``regs_random``, ``regs_random_3``
   * - Unmapped, reserved-window and misaligned addresses, read data 0
     - ``regs_directed``, ``regs_random``
   * - Writes refused for a partial strobe or a read-only register
     - ``regs_directed``, ``regs_random``
   * - ``pprot`` ignored
     - ``top_plan_pprot``
   * - Two wait states on every transfer
     - ``regs_directed``, ``regs_random``, every ``top_`` test
   * - Selector index beyond its kind refused, highest legal index accepted
     - ``regs_directed``, ``regs_trig_only``
   * - Disarm with arm or rearm refused, nothing takes effect
     - ``regs_directed``
   * - Command pulses in cycle W, ``armed``, command bits read as 0
     - ``regs_directed``
   * - Shadowed registers read back the shadow value
     - ``regs_directed``
   * - Shadow write or second commit held until W+21, other registers not
       held, ``commit_busy`` from W to W+19
     - ``regs_directed``, ``top_commit_trigger``
   * - Commit delivered to every unit at Tc
     - ``match_random_1``, ``merge_random_1``, every ``seq_`` test,
       ``top_commit_trigger``
   * - Group setup frozen while enabled, ``enable`` passed through
     - ``regs_directed``
   * - Realign pulse for a 1, nothing for a 0
     - ``regs_directed``
   * - W1C status, an event in the clear cycle wins, writing 0 clears nothing
     - ``regs_directed``
   * - ``seq_stopped`` set only by the rising edge of the stopped flag
     - ``regs_directed``
   * - ``irq`` from enabled status bits, one cycle after the status
     - ``regs_directed``
   * - ``CAPTURE_STATUS`` read returns the first cycle of the access phase
     - ``regs_directed``
   * - ``DICT_STATUS`` result and moves taken from the engine from the edge at
       which its busy falls, a command accepted in the next cycle
     - ``regs_directed``
   * - ``segment_count`` other than a power of two from 1 to 32, or whose
       E - 16 is below D, and ``pretrigger_depth`` above E - 16 refused, so
       that S is raised only after D is lowered
     - ``regs_directed``, ``top_segment_registers``
   * - ``SEGMENT_STATUS`` and ``TRIGGERS_NOT_CAPTURED`` reads return the
       first cycle of the access phase, and a row read follows
       ``SEGMENT_INDEX`` of cycle R - 4
     - ``regs_directed``, every ``top_segment_`` test
   * - ``segmented`` taken at arm from the settings of that cycle
     - ``regs_directed``
   * - Reset values of the segment registers, partial strobes refused, and
       read-only and unmapped addresses among them
     - ``top_segment_registers``, ``top_segment_reset``
   * - Every capture address, the segment registers included, answered with
       ``pslverr`` in the build without capture
     - ``regs_trig_only``, ``top_trig_only_segment``
   * - ``LINK_LATENCY`` of 0, 1, 64 and above refused, 2 and 63 taken, and a
       write refused while any ``rx_enable`` bit is set
     - ``regs_directed``, ``top_xlink_registers``, ``xlink_top_registers_15``
   * - ``LINK_COMMAND`` bits pulsing ``clear_ages`` and ``clear_drops`` of
       their own link once, a write without a command bit pulsing nothing,
       and the register reading 0
     - ``regs_directed``
   * - ``LINK_EVENTS`` bits set by their link pulses and kept by an interrupt
       clear, each W1C cleared, and an event in the clear cycle kept
     - ``regs_directed``, ``xlink_top_registers_15``
   * - Interrupt status bits 17 (``segment_done``), 18 (``sync_error``) and
       19 (link drop), and ``irq`` from them
     - ``regs_directed``, ``regs_trig_only``, ``xlink_top_registers_15``,
       ``top_xlink_registers``, ``top_segment_continuous_2``
   * - Link register reset values and settings read back
     - ``top_xlink_registers``, ``xlink_top_registers_15``
   * - Each selector kind 0 to 7 at index 0, 63 and the limit of its kind,
       ``chain`` kept on odd matchers and reserved on even ones in both
       matcher banks, and the PRBS commands of a lane
     - ``regs_features``, ``regs_trig_only_features``
   * - ``irq`` at the top-level port outside reset
     - ``top_capture_basic``, ``top_capture_bresp``, ``top_trig_only``
   * - ``BUILD`` fields and the map at ``NUM_LANES`` = 4 without dictionary
       and capture
     - ``regs_trig_only``, ``regs_trig_only_random``
   * - Trigger-only build at the top level, AXI outputs idle with
       ``m_axi_bready`` low
     - ``top_trig_only``

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Trigger outputs, ``pready``, ``irq`` and the AXI valids low while the
       internal reset holds
     - every ``top_`` test, ``regs_directed``, ``merge_random_1``,
       ``capture_reset``
   * - First lane words and cross-trigger samples taken at edge R+1
     - every ``top_`` test
   * - Transfer set up in the cycle after edge R
     - ``top_reset_traffic``, ``regs_directed``, ``top_dict_reset``,
       ``top_capture_reset_drain``
   * - Transfer waiting through reset served after it as a new transfer
     - ``top_reset_traffic``, ``regs_directed``
   * - Reset in mid-traffic discards the pipeline
     - ``top_reset_traffic``, ``deskew_reset``, ``seq_reset``,
       ``merge_random_1``, every test of ``tb_dict``, ``dict_insert_reset``,
       ``top_dict_reset``, ``capture_reset``, ``top_capture_reset_drain``
   * - Reset while searching and settling
     - ``deskew_reset``
   * - Start from random flop values
     - every ``regs_`` test, every ``deskew_`` test but ``deskew_model``,
       ``match_random_init_4``, ``merge_random_init_5``,
       ``group_random_init_5``, ``dict_random_init_5``,
       ``ram_random_init``, ``top_random_init``

PRBS checkers
-------------

The PHY lane model can send each of the six sequences from an all-ones start,
inverted or not, or a constant level, through either bit order and polarity,
and flips the bits of chosen transmitted UIs. The checker model
(``pho_ref_prbs.svh``) checks the normalized lane words one bit at a time with
its own generator, which it compares with the first 64 bits of every sequence
given in the specification when it is built. It predicts the state, counters,
snapshots, sticky ``loss`` and ``prbs_loss`` of every lane and the error
vector of every received word, and places each error bit on the aligned
timeline through the alignment model. The tests also check the model against
the PHY records for each placed error. An error placed at offset o of a skewed
lane must give its event in the reference cycle of the latest sampling edge of
its UI over the group's lanes, at the window position of that bit, and that
position must lie at aligned offset o. A group held lost need not carry the
same UI on its lanes for one aligned bit, so while it is held lost the offset
is checked, the error's own copy must have been sampled by the cycle that
delivers it, and the lane's whole error vector of that cycle must be zero.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Each sequence, with and without ``invert``, on lanes of every
       polarity and bit order with valid gaps
     - ``top_prbs_sequences``, ``top_lanes4_prbs_sequences``
   * - Lock after ``lock_count`` good words, restart by a ``PRBS_CONFIG``
       write with the counters kept
     - ``top_prbs_sequences``, ``top_prbs_reset``
   * - No lock on all zeros or all ones under each sequence, with and without
       ``invert`` and with a ``lock_count`` of 1, in a one-lane group and
       outside every group: no compared bit, error, sync loss or completion
       of a level with a PRBS selector, and a lock and a completion once a
       lane switches to a sequence
     - ``top_prbs_constant``, ``top_lanes4_prbs_constant``,
       ``top_trig_only_prbs_constant``
   * - Sync loss on a word over ``loss_threshold``, on lane down and on a
       ``LANE_CONFIG`` change of ``invert`` or ``msb_first``, and no restart
       for an unchanged write
     - ``top_prbs_lane_events``, ``top_prbs_snapshot_clear``,
       ``top_trig_only_prbs_lane_events``
   * - Sticky ``loss``, ``prbs_loss`` and ``irq``, each cleared by W1C
     - ``top_prbs_lane_events``
   * - ``snapshot``, ``clear`` and both in one write while errors flow
     - ``top_prbs_snapshot_clear``, ``top_lanes4_prbs_snapshot_clear``
   * - A read of a snapshot register set up in the cycle after the command
       write completes, or 1 to 3 cycles later, with a bit error in the word
       sampled at the write's edge in some rounds, and the sync-loss count
       after a clear and the state after a restart read the same way
     - ``top_prbs_snapshot_read``, ``top_lanes4_prbs_snapshot_read``,
       ``top_trig_only_prbs_snapshot_read``
   * - Error bit at its aligned offset, timestamp and latency 18 on a skewed
       lane
     - ``top_prbs_first_error``, ``top_lanes4_prbs_first_error``,
       ``top_trig_only_prbs_first_error``
   * - Lane matcher followed by PRBS errors of the same lane, the minimum
       distance met and missed by one UI
     - ``top_prbs_level_pair``, ``top_trig_only_prbs_level_pair``
   * - Error events suppressed with a lost group and not added to
       ``SUPPRESSED_COUNT``
     - ``top_prbs_group_loss``
   * - No events from a lane outside a LOCKED group, which still counts
     - ``top_prbs_outside_group``, ``top_lanes4_prbs_outside_group``
   * - One-lane group with ``marker_mask`` 0 and ``marker_period`` 0
     - ``top_prbs_only_lane``, ``top_lanes4_prbs_only_lane``
   * - Selector kinds 0 to 7 and PRBS indexes up to ``NUM_LANES`` and beyond,
       refused writes leaving the register unchanged
     - ``top_prbs_selector_kinds``, ``top_lanes4_prbs_selector_kinds``
   * - Commit that changes a PRBS selector in a cycle with error events
     - ``top_prbs_commit_error``
   * - Level count of N errors
     - ``top_prbs_count``, ``top_lanes4_prbs_count``,
       ``top_trig_only_prbs_count``
   * - Reset in mid-traffic and a ``PRBS_CONFIG`` write in the first cycle
       after it
     - ``top_prbs_reset``, ``top_trig_only_prbs_reset``
   * - PRBS lanes and selectors in the random tests and the regression mix
     - ``top_random_prbs``, ``top_lanes4_random_prbs``,
       ``top_trig_only_random_prbs``, ``make regress``

RAM wrappers
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - Flop and macro builds of both wrappers, padded widths and depths
     - ``ram_random``, ``ram_random_init``
   * - Read during a write to the same address returns the old word
     - ``ram_random``, ``ram_random_init``

Invariants and corner cases
---------------------------

The acceptance criteria of the block name the following invariants and corner
cases.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Invariant or corner case
     - Tests
   * - Each event appears once, at the model's UI timestamp
     - every ``top_`` test, every ``seq_`` test
   * - Trigger latency of exactly 18 cycles, with no spread
     - every ``top_`` test, and the proofs ``latency_merge`` (stages 0, 3,
       4 and 7 to 8) and ``latency_trig_io`` (stages 16 to 18) of
       ``make formal``
   * - Latency of 18 from the latest sampling edge of the copies of an
       event's last bit in the PHY records, and one trigger for each
       reference cycle with an event, without valid gaps or with gaps
       common to every lane
     - ``top_latency_steady``, ``top_lanes4_latency_steady``,
       ``top_trig_only_latency_steady``
   * - The same after one valid gap leaves lane 1, 8 UI ahead of lane 0,
       one word late
     - ``top_latency_wander_gap``, ``top_lanes4_latency_wander_gap``,
       ``top_trig_only_latency_wander_gap``
   * - The same with random valid gaps, each lane free to fall one word
       behind and 4 to 28 UI ahead of the reference lane
     - ``top_latency_wander_random``, ``top_lanes4_latency_wander_random``,
       ``top_trig_only_latency_wander_random``
   * - The same for the stream start after a lock whose t_end falls with a
       lane late for its word
     - ``top_latency_relock_wander`` and the same test on the 4-lane and
       trigger-only builds
   * - A continuous level restarting to itself inside an aligned word
     - ``top_restart_next_cycle`` and the same test on the 4-lane and
       trigger-only builds
   * - Trigger whose UI lies beyond the aligned word delivered in its cycle
     - ``top_capture_trigger_beyond`` and the same test on the 4-lane build
   * - Deskew FIFOs neither lose nor duplicate words
     - every ``deskew_`` test (``pho_deskew_fifo_checker``), and the proof
       ``deskew_fifo`` of ``make formal``
   * - A dictionary entry is never absent during relocation
     - ``top_dict_relocation``, ``dict_engine_random_6``,
       ``dict_engine_fill_7``, every ``dict_insert_`` test, and the bounded
       check ``dict_relocation`` of ``make formal`` (24 cycles from reset, 4
       entries a half, 4 moves, table 0). It is not a complete proof.
   * - AXI4 payload stable until ready, awlen + 1 beats with WLAST on the
       last, at most 32 bursts outstanding, no 4 KB crossing
     - every ``capture_`` and ``top_capture_`` test (``pho_axi_checker``),
       and the proofs ``axi_dma`` and ``axi_dma_window4`` of ``make formal``.
       The outstanding limit is shown on the window of 4 bursts.
   * - APB4 wait states, ``pready`` and ``pslverr`` rules
     - every ``regs_`` test (``pho_regs_checker``), and the proof
       ``regs_apb`` of ``make formal``
   * - Skew at the limit
     - ``deskew_limits``, ``top_skew_limit``, ``top_skew_beyond_limit``,
       ``deskew_overflow``
   * - Four level advances in one cycle, a distance bound met to the UI
     - ``seq_four_advances``, ``top_four_advances``
   * - Trigger at buffer wrap with less data than the pre-trigger depth
     - ``capture_short``, ``top_capture_wrap`` and ``top_capture_ram_wrap``,
       as given under Capture and DMA
   * - Commit in the cycle of a trigger
     - ``top_commit_trigger``
   * - Bit slip on one lane of an armed group
     - ``top_bit_slip``, ``top_timebase_slip``
   * - Reset alone, in mid-traffic, with an access in the first cycle after
     - ``top_reset_traffic``, ``regs_directed``

Cover points
============

The coverage run must reach 90% of the lines and branches of the RTL and see
each of the following.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Cover point
   * - Ingress
     - Each combination of ``invert`` and ``msb_first``. A lane going down and
       coming back.
   * - Alignment
     - Each byte phase 0 to 31 locked. Each state transition, including a
       search window that expires, a skew over the limit and each cause of
       loss. A FIFO holding 16 unread words. A realign in the cycle of a lock
       and of a loss.
   * - Lane matchers
     - Each clamp of ``length``. A not-equal hit. A window over three aligned
       words. A window blocked by the first word after lock.
   * - Merge
     - A counter clear in a cycle with hits. A saturated counter. A
       suppressed cycle for each group.
   * - Cross-triggers
     - Each combination of ``invert`` and ``edge_detect``. A commit that
       changes ``invert`` under edge detect.
   * - Sequencer
     - Four completions in one cycle. Each selector kind in a true row. A
       restart by maximum and by timeout, and both in one cycle. A completion
       in the last cycle of a timeout. A count of 1,024 or more. A negative
       distance. Each command in each arm state.
   * - Trigger outputs
     - Two outputs pulsing for one completion. A completion at a disabled
       output.
   * - Registers
     - Each PSLVERR cause. A shadow write held at each cycle of a commit
       flight. A W1C clear meeting an event for each status bit.
   * - Reset
     - A reset in each alignment state. A reset during an APB access phase.
       An access in the first cycle after edge R.
   * - Group matchers
     - Several byte hits at one offset. Each byte end offset for p from 0
       to 7.
   * - Chained matchers
     - A lane pair of 65, 128 and a length between. A group pair of 72, 128
       and a length between. A not-equal pair of each kind. A level span
       above 64 and of 128. A commit that sets and one that clears ``chain``,
       and one of them in the cycle of a chained hit.
   * - Dictionary
     - Each result code. A path that revisits a slot. ``dict_moves`` of 64.
       A lookup hit during an insert.
   * - Capture and DMA
     - A trigger before the buffer has wrapped. D of 0 and of 2,032. 32
       outstanding bursts. An error response.
   * - PRBS checkers
     - Lock on each sequence with and without ``invert``. Each state change
       with each of its causes. An error event at every offset, and a
       suppressed one. ``snapshot``, ``clear`` and both, each in a cycle
       with and without a counted word.
   * - Segmented capture
     - Each segment count at an arm. A trigger decided within 15 cycles after
       a segment end, left out of the ended segment and taken by the next
       one. The first and a later trigger not captured. An arm, a disarm and
       a rearm in the cycle of a segment's last entry or the cycle after it.
   * - Cross-trigger link
     - A message judged at an age of L - 2 or less, of exactly L - 1 and of
       exactly L. A drop of each cause. An alignment in each sync mode. A
       commit in the cycle of a release, with and without a change of
       ``source``.
   * - Frontier
     - Each start 1 to 31 of a LOCKED group. An advance that straddles an
       aligned word boundary in a cycle with a pop. A trigger with
       ``beyond_word`` set. A dictionary byte in an old column, which is not
       looked up again. A stream start inside an aligned word. A realign or
       disable while an aligned word is partly delivered. An arm with a word
       offset e above 0 on the distance group of level 0. A restart that
       lands inside an aligned word. A completion below the start of its
       distance group.

Coverage
========

``make coverage`` builds every testbench once with Verilator's line, branch
and covergroup counters, runs every test of ``dv/*/tests.list`` from that
build and merges the data files with ``verilator_coverage``. The three
top-level testbenches are built first, one after another with every job, and
the make variable ``COVERAGE_LOCK`` names a lock file that is held while they
build, so that on a shared machine they wait for other large jobs. The runner
then keeps those builds, builds the unit testbenches and runs the tests side
by side. Only the data files of the tests of the run are merged. A build or
test that fails or does not end in its time limit fails the run, and so does
a passing test without its data file. A failing test of
``dv/known_issues.list`` is reported, and its data is missing from the
figures.

A line or branch of a module counts as reached when any instance in any
build reached it. The figures are given per unit, with the units and their
files as in ``dv/mutate.py``, and the files of ``rtl/`` that belong to no unit
(the package and ``pho_trig_top``) form the unit ``top``. These two files hold
only declarations, instances and continuous assignments, so no build gives them
a counter, and the run prints the unit with nothing to count. A unit without
counters fails the run when one of its files holds a process, function or
task. Bound checkers and
the macro models are not counted, and the top-level testbench keeps its own
and the model's code out of the counts with ``coverage_off`` comments.
Verilator counts the statements of procedural blocks as lines, and the arms
of ``if`` statements and of the conditional operator in procedural code as
branches. Continuous assignments carry no counter, and case items are
counted as lines only. Logic that a build parameter removes is not
elaborated in that build and has no counters there. The target is 90% of the
lines and 90% of the branches in every unit.

The covergroups of the top-level testbench (``tb_top_cover.svh`` and, for the
link, ``tb_top_xlink_ports.svh``) are sampled after the model's update of each
cycle, from the model, the PHY lane models and the AXI memory model, and the
write responses and trigger pulses at the ports. An empty bin
fails the run unless it is listed below with its reason. The covergroups of the
segmented capture and ``cg_frontier_dict`` are built only in the builds that
contain the capture or the dictionary, because Verilator reports random counts
for the bins of a covergroup whose sampling a build removes.

The frontier covergroups (``cg_frontier`` to ``cg_frontier_dict``) place the
frontier of a LOCKED group that is not held lost from the PHY's sampling
records. It is the first UI that the edge has not sampled on every lane of the
group, and its offset is counted from the word boundaries of the reference
lane. A group held lost can carry slipped bits, so its start, word offset and
phase are taken from the model.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Covergroup
     - Bins
   * - ``cg_skew_limit``
     - Spread of the lags that the PHY lanes of a group carry when it locks
       (slips included), exactly 256 UI, below it, and 257 to 320 UI inside
       the wander allowance. Within the PHY limits a lane holds at most about
       10 unread words at the top level, so the FIFO limit of 16 unread words is
       left to the deskew bench.
   * - ``cg_advances``
     - One to four level completions in one cycle, four of them with a
       minimum distance met exactly (the offset difference of two
       consecutive levels equals the later level's effective minimum), and
       any two consecutive completions with a maximum distance met exactly.
   * - ``cg_capture_trigger``
     - Trigger entry with fewer entries before it than the pre-trigger depth,
       written as the first entry after the circular buffer wraps, or with
       the entries held before it spanning the wrap. The buffer position
       counts every entry written since reset. The RTL restarts the write
       index at every arm, so this position is not the RAM index (see
       `Cover bins not reached`_). ``top_capture_ram_wrap`` places trigger
       entries at the last RAM index and at index 0 after the RAM wraps
       within one capture, with D of 2,032 and of 0, and checks the drained
       records against the model.
   * - ``cg_commit_trigger``
     - A commit in a reference cycle whose completion pulses an output.
   * - ``cg_armed_loss``
     - A loss of alignment of a locked group while armed, with no lane of the
       group down. The bit slips of ``top_bit_slip`` cause these.
   * - ``cg_lane_offset``
     - Each offset 0 to 31 of a lane matcher hit that reaches the sequencer.
   * - ``cg_group_offset``
     - Each offset 0 to 31 and each byte position 0 to 3 of a group matcher
       hit, and each byte phase 0 to 7 of the group at a hit.
   * - ``cg_dict_length``
     - The table length of a definite dictionary hit, the longest table that
       holds the window, and each longer table winning over a shorter one
       that also holds it.
   * - ``cg_dict_insert``
     - Insert commands placed with 0, 1, 2 to 31 and exactly 32 moves, and
       the done, present and failed results. ``top_dict_moves`` builds the
       paths of exactly 1 and exactly 32 moves from chosen slots and checks
       the result, the moves and that every moved entry is still present.
   * - ``cg_axi``
     - 32 bursts outstanding at the memory model, and fewer.
   * - ``cg_bresp``
     - OKAY, SLVERR and DECERR write responses accepted at the port.
   * - ``cg_chain_hit``
     - A chained lane pair hitting with a length of 65, of 66 to 127 and of
       128, a chained group pair with 72, 80 to 120 and 128, and a not-equal
       pair of each kind.
   * - ``cg_chain_span``
     - A completion of a level whose span is 65 to 127 and one whose span
       is 128.
   * - ``cg_chain_commit``
     - A commit that sets ``chain`` on a pair, one that clears it, and a
       commit that changes it in a cycle with a chained hit.
   * - ``cg_group_size``
     - Each group size 1 to 16 at a lock. ``top_group_sizes`` locks the
       sizes 9 to 15 with their complements over one PHY domain and checks
       the group status, the injected group matcher hits and the triggers.
       ``top_lanes4_group_sizes`` does the same with sizes 1 to 3.
   * - ``cg_segment_count``
     - Each segment count 1, 2, 4, 8, 16 and 32 at an arm that starts a
       capture.
   * - ``cg_segment_lag``
     - A trigger decided after a segment ended, within 15 cycles of that
       end, in both cases: one whose entry lies in the ended segment and is
       not captured, and one whose entry is the first of the next segment.
   * - ``cg_segment_missed``
     - The first and a later trigger not captured in one capture.
   * - ``cg_segment_command``
     - An arm, a disarm and a rearm in the cycle of a segment's last entry or
       in the cycle after it.
   * - ``cg_xlink_age``
     - A message judged on an enabled and synced link with an age of L - 2 or
       less (``well_on_time``), of exactly L - 1 (``at_limit``) and of exactly
       L (``one_over``).
   * - ``cg_xlink_drop``
     - A drop of a late message (``late``), of a message while unsynced
       (``unsynced``) and of a slot cleared by a load that changes the link
       time (``cleared_by_load``).
   * - ``cg_xlink_sync``
     - An aligning pulse in one-shot mode (``one_shot``) and in continuous
       mode (``continuous``).
   * - ``cg_xlink_commit``
     - A commit in a cycle with a release on an input whose active or
       shadowed ``source`` is the link, keeping ``source`` on every such input
       (``same_source``) or changing it on one (``source_changed``).
   * - ``cg_frontier``
     - Each advance of 0 to 32 bits of a LOCKED group in one cycle
       (``advance``), which holds every start s of 1 to 31 as the advance
       32 - s, the phase on a word boundary and inside an aligned word, and
       an advance that straddles an aligned word boundary in a cycle with a
       pop (``with_pop``). These hold the rule that each bit is delivered in the
       reference cycle of the latest sampling of its copies, with advances
       of 0 to 32 bits and frontiers inside aligned words.
   * - ``cg_frontier_stream``
     - The first bit of the stream after a lock, F(t_end), on a word boundary
       and inside an aligned word (``inside_word``), for the rule of the
       stream starting at F(t_end).
   * - ``cg_frontier_stop``
     - A group leaving LOCKED while its last delivered frontier lies inside
       an aligned word, by a realign command (``realign``), a disable
       (``disabled``) and a return to SEARCH after a loss (``search``), for
       the rule of a word that is partly delivered and never captured.
   * - ``cg_frontier_command``
     - The word offset e on a boundary and inside a word (``inside_word``)
       of level 0's distance group at an arm or a rearm that takes new
       anchors (``cp_arm``), of every LOCKED group at a commit, counted as
       the groups inside a word (``cp_commit``), and of the entered level's
       distance group in the cycle in which a restart or continuous re-entry
       takes effect (``cp_restart``). These hold the rules of an arm with
       E = U_g(Ta, 0), of a commit while a group's frontier lies inside an
       aligned word, and of a restart landing inside an aligned word.
   * - ``cg_frontier_completion``
     - A level completion at a position below the start s of its LOCKED
       distance group with s from 1 to 31 (``below``), and one in a cycle in
       which that group has no new bit (``in_gap``), for the rule of a
       completion below the start of its distance group.
   * - ``cg_frontier_trigger``
     - A pulse at the trigger outputs whose group delivered an aligned word
       in the pulse's reference cycle (18 cycles before the pulse), with
       ``trig_offset`` below that cycle's phase, so that the trigger's UI
       lies beyond the delivered word (``beyond_word``), and one whose UI
       lies in it (``within_word``). These hold the capture entry of T+1.
   * - ``cg_frontier_dict``
     - A cycle with 1 to 31 new bits in which the window of the dictionary
       group holds, below its start, the last bit of a byte of a searched
       position, a byte looked up in an earlier cycle that is not looked up
       again (``not_looked_up``).

Coverage exclusions
-------------------

Each row excludes the lines of a file that contain its source text. A source
text that begins with ``function`` excludes the whole function, one that ends
in ``begin`` excludes the block it opens, and ``A ... B`` stands for the first
line holding B after a line holding A. A row either removes logic that no
build can reach or an ``if`` arm that is reached but that Verilator does not
count. Verilator 5.052 never counts an ``if`` arm whose only statement is a
``return`` (a function of ten calls that returns early in three of them shows
the arm at 0). Such an arm is shown to be reached because its ``else`` arm
counts fewer passes than reach the ``if``.

===================================  ======================================================  ==========================================
File                                 Source text                                             Reason
===================================  ======================================================  ==========================================
``rtl/pho_dict_hash.sv``             ``function automatic masks_t``                          The mask functions only set the
                                                                                             localparams of the XOR trees. They run at
                                                                                             elaboration and have no counters at run
                                                                                             time.
``rtl/pho_prbs_checker.sv``          ``function automatic int unsigned sequence_length``     The sequence functions only set the
                                                                                             localparam prediction matrices and state
                                                                                             masks. They run at elaboration and have
                                                                                             no counters at run time.
``rtl/pho_prbs_checker.sv``          ``function automatic int unsigned sequence_tap``        As above.
``rtl/pho_prbs_checker.sv``          ``function automatic prediction_matrix_t``              As above.
``rtl/pho_prbs_checker.sv``          ``function automatic logic [STATE_W-1:0] state_mask``   As above.
``rtl/pho_regs_apb.sv``              ``APB_RESPOND: begin ... default: begin``               The state is a 2-bit enum whose four
                                                                                             values all have their own arm.
``rtl/pho_dict_insert.sv``           ``STATE_RETIRE: begin ... default: begin``              The state is a 3-bit enum whose eight
                                                                                             values all have their own arm.
``rtl/pho_event_merge_counters.sv``  ``if (lane < NUM_LANES)``                               Every build has an even lane count, so
                                                                                             each lane pair is whole and the condition
                                                                                             always holds.
``rtl/pho_deskew_group_ctrl.sv``     ``consumed_q : consumed_q + CONSUMED_W'(consume)``      The clamp needs more than 56 words
                                                                                             consumed in SETTLE. The count starts at 0
                                                                                             on entry, a searching lane holds at most
                                                                                             14 unread words and SETTLE lasts 16 cycles
                                                                                             of at most one word, so it stays at 30 or
                                                                                             below.
``rtl/pho_seq_distance.sv``          ``at_least(distance[NEAR_W-1:0], over))``               Reached but not counted (a lone
                                                                                             ``return``).
``rtl/pho_seq_distance.sv``          ``return SEQ_LEFT_W'(signed'(63));``                    Reached but not counted (a lone
                                                                                             ``return``).
``rtl/pho_seq_reduce.sv``            ``if (left <= 0) return '0;``                           Reached but not counted (a lone
                                                                                             ``return``).
``rtl/pho_seq_reduce.sv``            ``SEQ_LEFT_W'(signed'(WORD_W))) return FULL;``          Reached but not counted (a lone
                                                                                             ``return``).
``rtl/pho_seq_reduce.sv``            ``if (left < 0) return '0;``                            Reached but not counted (a lone
                                                                                             ``return``).
``rtl/pho_seq_reduce.sv``            ``(signed'(WORD_W - 1))) return FULL;``                  Reached but not counted (a lone
                                                                                             ``return``).
===================================  ======================================================  ==========================================

Coverage shortfalls
-------------------

No unit is below the target in the run given in the README, so no unit is
listed here. A unit below 90% of its lines or branches is listed with its
reason, and the run reports it without failing.

Cover bins not reached
----------------------

Each row is a bin that no test can fill, with the reason. A listed bin that a
later run reaches is reported as a note.

======================================================  ============================================
Bin                                                     Reason
======================================================  ============================================
``cg_capture_trigger.cp_short_at_wrap.wrap_in_window``  The RTL cannot reach it. Every arm and rearm
                                                        sets the buffer's write index to 0
                                                        (``writes_q`` in ``pho_capture_buffer``), so
                                                        a trigger entry with fewer than D entries
                                                        before it is written below index D, at most
                                                        2,031, and the entries held before it never
                                                        span the end of the RAM. The bin counts
                                                        positions from every entry written since
                                                        reset, which the RAM index does not follow.
                                                        For the same reason the triggers that fill
                                                        ``first_after_wrap`` in ``top_capture_wrap``
                                                        and ``top_lanes4_capture_wrap`` lie at index
                                                        2,015 of the RAM, not at its wrap.
======================================================  ============================================

Checker faults
==============

An assertion of a bound checker is shown to fire by a deliberate one-line bug
in ``dv/checker_faults.tsv``. These are test bugs, applied only to a copy of
``rtl/`` in ``build/mutants`` by ``dv/mutate.py run --checkers``, which
``make mutants MUTANT_ARGS=--checkers`` runs. A row counts as caught only when
its test fails and the log reports a failure of the row's assertion, so a
failure that only the scoreboard sees does not count. Each test passes on the
unchanged RTL. Under C001 the scoreboard passes, because no register read falls
in the first stopped cycle, so only the assertion sees that fault.

.. list-table::
   :header-rows: 1
   :widths: 8 42 25 25

   * - Row
     - Fault
     - Test
     - Assertion
   * - C001
     - The first stopped cycle shows the level that began the trigger word in
       place of the highest level completed in it.
     - ``top_regress_stop_level``
     - ``a_stop_level``
   * - C002
     - After the first stopped cycle the level follows the state loop in place
       of the level held at the trigger.
     - ``top_regress_stop_level``
     - ``a_stop_level_held``

Bounded and unproved results
============================

The proofs of ``make formal`` not listed here are complete on the design's
own parameters. The following hold only within the bound or on the instance
given, and simulation covers the rest.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Result
     - Bound
     - Beyond the bound
   * - A dictionary entry is never absent during relocation
       (``dict_relocation``)
     - Bounded model check of 24 cycles from reset, on a table of 4 entries
       a half with at most 4 moves and commands to table 0 only. The design
       has 256 entries a half, 32 moves and four tables. The unbounded engine
       had not passed frame 4 after 10 minutes.
     - ``top_dict_relocation``, ``top_dict_moves``, every ``dict_insert_``
       test, ``dict_engine_random_6``, ``dict_engine_fill_7``
   * - Deskew FIFO keeps every word, and drops exactly the word of the 17th
       unread word of a held group (``deskew_fifo``)
     - Complete by k-induction of depth 4, on an instance of 4 unread words
       (a ring of 6) with pops of up to 3 words, not on the 16 unread words
       of the design.
     - ``pho_deskew_fifo_checker`` in every ``deskew_`` and ``top_`` test,
       ``top_plan_fifo_16``, ``top_plan_fifo_17``
   * - Merge stage delays (``latency_merge``)
     - Complete by k-induction of depth 10, on a 4-lane instance.
     - every ``merge_`` and ``top_`` test at 16 lanes
   * - Every write of a segmented capture stays in the segment being
       written, which follows the ended segments, no write falls in a drain,
       and each segment end stores and counts its row once
       (``capture_segments``)
     - Complete by PDR with a depth of 20, on a capture buffer of one lane
       at every segment count. The design has up to 16 lanes.
     - every ``capture_segment_`` and ``top_segment_`` test
   * - An on-time link message is released once, in the cycle whose link
       time is its tag plus L, and a late or dropped one never
       (``xlink_ring``)
     - Complete by k-induction of depth 4, on a ring of 16 slots with a link
       time of 5 bits and L of 2 to 15, not on the 64 slots, 8-bit link time
       and L of 2 to 63 of the design.
     - every ``xlink_`` and ``xlink2_`` test, every ``top_xlink_`` test
   * - Equivalence of a sequencer mutant (``seq`` of ``dv/equiv``)
     - Bounded model check of 14 cycles from reset; the induction step does
       not finish. No row of ``dv/known_issues.list`` rests on it.
     - none
   * - Equivalence of a register file mutant on the whole unit (``regs`` of
       ``dv/equiv``)
     - Unproved: the unbounded check had not finished after 25 minutes. The
       register mutants listed as equivalent are proved on smaller configs.
     - none
