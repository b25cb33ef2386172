=============
Design review
=============

The architecture was reviewed before design work began, by working concrete
cases through it step by step. The detailed rules of the block were later
reviewed again in the same way. Rows 1 to 9 come from the first review and rows
10 to 15 from the second. The plans for chained matchers and PRBS checkers were
reviewed the same way before their design began, which gave rows 16 to 21, and so were the plans
for segmented capture and the cross-trigger link between instances, which gave rows 22 to 30,
and the plan to deliver each group's aligned stream bit by bit at its frontier, which gave rows 31
to 39. Each row gives the failing case, its severity, the fix now in the specification and the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A lane whose marker starts at ingress bit 12 built its aligned words
       from two ingress words. A hit ending at aligned offset 10 sat in word k
       but its aligned word completed with word k+1, so the latency from the
       carrying word was 18, 19 or 19 plus a gap.
     - high
     - Aligned word boundaries sit on the ingress boundaries of the reference
       lane, which is not shifted. The other lanes are shifted onto it, and
       its marker offset is the byte phase.
     - ``top_marker_phases``
   * - 2
     - In a four-lane group, 0xBC in bytes 0 to 7 gives 8 byte hits at only 2
       offsets, and nothing said whether the sequencer counts 8 or 2.
     - medium
     - The sequencer works on UI positions, so byte hits at one position are
       one occurrence. Hit counters count byte hits.
     - ``top_group_bytes``, ``group_random_1``
   * - 3
     - Pre-trigger depth 2,047 with a full buffer. The trigger is known about
       13 cycles after its entry is written, so the entries written in that
       time overwrote the oldest pre-trigger entries, which then drained as
       history without a flag.
     - high
     - Post-trigger entries are 2,048 minus the depth, and the depth is
       limited to 2,032 (a margin of 16). A larger value is refused with
       PSLVERR.
     - ``top_capture_depth``, ``top_capture_registers``
   * - 4
     - Level "cross-trigger 0 OR matcher 5" with count 3 and one pulse of
       input 0. The input was true at all 32 offsets and completed the level
       within its word.
     - medium
     - The condition vector is ANDed with the positions of the level's
       bit-exact events and position 31, so a cross-trigger input alone makes
       one occurrence per cycle.
     - ``seq_xtrig``
   * - 5
     - Marker period 8 words, lane 1 96 UI behind lane 0 and the search
       started between the two copies of one marker. The lanes locked on
       different marker instances, the measured 160 UI passed, and the group
       ran one period off without a flag.
     - high
     - A nonzero marker period must be at least 20 aligned words, twice the
       search window. A wrong pairing then measures over the limit and the
       search restarts. Enable refuses a shorter period.
     - ``deskew_pairing``, ``deskew_limits``
   * - 6
     - Lane 1 256 UI behind lane 0 with one valid gap on lane 1 just before its
       marker. The measurement gave 288 UI and the group was refused, so the
       limit test depended on the seed.
     - medium
     - The limit check accepts up to 256 UI plus the 64 UI wander allowance.
       The skew report gives the measured value.
     - ``deskew_limits``, ``top_skew_limit``
   * - 7
     - A bit slip on the timebase group realigned it for 64 to 130 cycles. Its
       UI count advanced only on aligned words, so timestamps fell behind and
       maximum-distance checks stopped during the search.
     - medium
     - Each group counts the bits of its first lane, through searches, and
       the count is related to the aligned words again at each lock. The
       sequencer measures distances on the same count.
     - ``top_timebase_slip``
   * - 8
     - The sequencer loop as first drawn held a 32-bit window compare, a 32:1
       select, 6-bit compares and a table select in series, about 3.3 ns
       against a 1.74 ns cycle.
     - high
     - Only narrow values enter the loop. Counts and distances are reduced one
       word ahead to flags and 6-bit targets, and the loop is synthesized
       alone before integration.
     - ``make synth-seq``
   * - 9
     - At 4 lanes the design is still near 200k cells and 92 macros, because
       the sequencer and the dictionary do not shrink with the lane count.
     - medium
     - The whole 4-lane block is laid out first. If it does not close, the
       layout runs unit by unit from one configuration and constraint file,
       and the README says which.
     - ``make pnr``, which lays out the eleven blocks of the 4-lane netlist
       as parts after the whole block left 136 router violations at the pins
       of the dictionary's register files. Every part routes with no
       violation and meets setup and hold at both corners, with its ports
       timed from the clock at one of its own flops. ``make equiv-routed``
       proves every routed part.
   * - 10
     - After a restart, the minimum distance was measured from the restart
       boundary, so an event early in the next word was dropped and a trigger
       was lost.
     - high
     - The minimum distance applies only to a level entered by the previous
       level's advance. A level entered at a boundary has none.
     - ``seq_restart_min``, ``seq_random``
   * - 11
     - A valid gap during alignment made a lane that was not the latest look
       latest at one instant. It became the reference lane and latency was 18
       or 19.
     - high
     - The reference lane is the lane that is latest most often over the
       16-cycle settle interval. Latency is counted from the latest sampling,
       over the group's lanes, of the copies of an event's last bit.
     - ``deskew_random``, ``top_marker_phases``
   * - 12
     - Positions ran backwards when the timebase group had a gap, because the
       offset of another group's event was added to a stale word position.
     - medium
     - Each level measures distance on the level's distance group. In a cycle
       in which that group delivers no bit, the position is the next UI whatever
       the window position.
     - ``seq_gap_positions``, ``seq_random``
   * - 13
     - A minimum distance of 8 let a 64-bit pattern of the next level overlap
       the pattern that completed the level before.
     - medium
     - The effective minimum is the largest of the programmed minimum, 8 and
       the longest span of the selectors in the level's true rows.
     - ``seq_overlap``, ``seq_four_advances``
   * - 14
     - Half the indexes of dictionary half 1 were unreachable, because both
       folds kept the window parity. Insert paths could also run in a cycle.
     - medium
     - The 7-bit fold leaves out the window's first bit. A path that revisits
       a slot is rejected and the other candidate's path is tried.
     - ``dict_insert_results``, ``dict_insert_cycle``
   * - 15
     - A trigger soon after arm carried a negative, wrapped timestamp.
     - medium
     - UI 0 is bit 0 of the group's first aligned word at or after the arm
       reference cycle.
     - ``top_arm_timestamp``
   * - 16
     - PRBS error events taken at the ingress sampling cycle: on a lane that
       leads its group by 96 UI, an error 10 UI after a matcher pattern of the
       same lane arrived before the level of the pattern completed and was
       lost, and in the other order its distance read 106 and passed a
       maximum of 64. Timestamps were off by the lane's lead.
     - high
     - The checker counts on the ingress stream, and its error vector goes
       through the lane's deskew FIFO into its window beside the data, so
       every error event lies at its UI's window position in the reference
       cycle in which that UI is delivered, and is suppressed with the group. A lane outside a LOCKED
       group gives no events but keeps counting.
     - ``top_prbs_level_pair``, ``top_prbs_first_error``,
       ``top_prbs_outside_group``, ``deskew_random``
   * - 17
     - An idle lane sending zeros loaded a zero generator state, predicted
       zeros and locked with no errors, and all ones with ``invert`` did the
       same, so a dead lane reported a bit error ratio of 0.
     - high
     - SYNC locks only from a nonzero generator state.
     - ``prbs_constant_4``, ``top_prbs_constant``
   * - 18
     - A locked checker's lane stopped for 1,000 cycles while the transmitter
       ran on. The frozen generator then predicted a point 32,000 UI behind,
       giving false errors and a false first-error trigger, and a polarity
       write gave 32 false errors.
     - medium
     - A lane going down and a lane setting write that changes ``invert`` or
       ``msb_first`` return the checker to SYNC and count a sync loss.
     - ``prbs_lane_5``, ``top_prbs_lane_events``
   * - 19
     - A 32-bit compared-bit counter saturated after 4.25 hours while the
       error counter ran on. A read of the low half while the carry of a split
       add was pending returned 0 for 2^32, and a read latch gave reads a side
       effect.
     - medium
     - The compared-bit counter has 64 bits and the error counter 48 bits
       with saturation. Each word is added in its own cycle with no carry left
       pending, a snapshot command copies both counters in one cycle, and a
       write with both snapshots first.
     - ``prbs_carry_6``, ``prbs_narrow_carry_10``, ``prbs_narrow_saturate_11``,
       the ``prbs_counts`` proof, ``top_prbs_snapshot_clear``,
       ``top_prbs_snapshot_read``
   * - 20
     - A third selector kind did not fit the two bits of ``kind`` without
       moving released fields, and ``invert`` was ambiguous because O.150
       sends the signals of 2^15 - 1, 2^23 - 1 and 2^31 - 1 inverted.
     - low
     - The third kind bit takes reserved bit 30. Undefined kinds and a PRBS
       lane index of ``NUM_LANES`` or more are refused with ``pslverr``. The
       specification gives test vectors for each sequence and the setting that
       checks each O.150 signal.
     - ``regs_features``, ``top_prbs_selector_kinds``, ``prbs_vectors_1``
   * - 21
     - A chained lane head with a floor of 8 bits made a 65-bit pattern
       (head length 8 with seven mask bits clear) span and reach back 72 UI.
       A level 65 UI after the previous one missed its occurrence, and a
       pattern whose last bit was 65 UI into the group's first word never hit.
     - low
     - A chained lane head takes lengths 1 to 64, so a lane pair's span and
       reach-back equal its length of 65 to 128.
     - ``top_chain_span``, ``top_chain_realign``, ``seq_span_128``,
       ``match_chain_5``
   * - 22
     - Single-shot capture of four segments, filled by rearms. A trigger at
       cycle 1,000 and a rearm at 5,000 took new anchors, so the next row's
       timestamp started near 0 again and the records' cycle field stepped
       back inside segment 1.
     - medium
     - With more than one segment a rearm acts on the sequencer alone. The
       group UI counters and the capture's Ta keep the arm's origin, and the
       sequencer enters level 0 at the rearm's cycle as at a commit restart.
     - ``top_segment_rearm``, ``capture_segment_commands``
   * - 23
     - The final level completes on a cross-trigger input in cycle W - 1,
       which has no entry, and an arm follows at W. The trigger's entry is
       the first entry of the new capture, which took a trigger from before
       its arm.
     - medium
     - A segment's trigger is the first trigger of reference cycle Ta or
       later whose entry lies in the segment.
     - ``top_segment_arm_after_gap_1``, ``top_segment_arm_after_gap_4``
   * - 24
     - Two segments with D = 0 and a rearm on the stop flag soon after the
       trigger. The pattern recurs in the post-trigger part of segment 0, the
       sequencer stops there, and segment 1 waits with nothing to show why.
     - low
     - Software rearms after ``segment_done``, and triggers not captured are
       counted in ``TRIGGERS_NOT_CAPTURED``.
     - ``top_segment_early_rearm``, ``capture_segment_lag``
   * - 25
     - Two segments of 1,024 entries with D = 100. Segment 1's trigger came
       2,000 entries after segment 0 ended, and the entries between them
       were overwritten inside segment 1 while the drained stream was called
       gap-free.
     - low
     - The drained stream is in time order and continuous only when each
       trigger comes within D entries of the previous segment's end, and the
       gap shows in the records' cycle field. The drain keeps the S, D and
       table of its capture when an arm starts no capture.
     - ``top_segment_late``, ``capture_segment_commands``
   * - 26
     - The sync pulse retimed on one of two cards is sampled one edge late on
       some power-ups, so one trigger is released at t + L in one instance and
       t + L + 1 in the other. A one-cycle error of ``sync_load`` could not be
       seen, and a pulse of two cycles aligned twice in continuous mode.
     - high
     - ``sync_in`` is a timed input without a synchronizer, sampled at a
       stated edge, and only its rising edge counts. The pulse time and each
       link's smallest and largest message age are readable.
     - ``xlink2_skew``, ``xlink2_wide_pulse``, ``xlink2_miscalibrated``,
       ``xlink_wide_7``
   * - 27
     - Continuous mode with L = 20. A message at the on-time limit, judged on
       the old link time, reached the ring at the edge of a realigning load and
       either vanished uncounted or was released about 64 cycles late, and a
       trigger between the pulse and the load left with a tag of the old time.
     - medium
     - The load edge is the only boundary. A message is judged on the link
       time of the edge that writes it into the ring, every message judged on
       the old time is dropped and counted, and sending uses the new time from
       the load edge.
     - ``xlink2_realign``, ``xlink_continuous_6``, the ``xlink_ring`` proof
   * - 28
     - Two receivers with link delays 3 and 30 change L from 40 to 50 at one
       edge, and one trigger is released at t + 40 in one and t + 50 in the
       other. Lowering L merged or reordered releases without a drop.
     - medium
     - L can be written only while every receive link is disabled, and
       disabling a link clears its ring.
     - ``xlink2_latency_change``, ``top_xlink_registers``, ``xlink_disable_8``
   * - 29
     - The link time runs from 0 after reset, so the first aligning pulse
       found it different from ``sync_load`` in 255 of 256 cases and set
       ``sync_error`` at every bring-up.
     - low
     - Only a pulse that finds the instance already synced is checked, and
       the first alignment sets ``synced``.
     - ``xlink_oneshot_5``, ``top_xlink_sync``
   * - 30
     - With L at or below the receive path's depth no message is ever on
       time, and an on-time limit formed modulo 256 wraps and releases
       messages about 64 cycles late.
     - low
     - L ranges from 2 to 63 (k + 1 with k = 1), and other values are refused
       with ``pslverr``.
     - ``xlink2_min_latency``, ``top_xlink_registers``
   * - 31
     - Group 0 (lanes 0 to 2, takes 0, 4 and 28) is a level's distance group
       and has start 24 and phase 4 in a cycle in which a matcher of group 1
       completes the level at position 10. The offset (F + i) mod 32 named
       bit 14 of the word, an old bit, while the timestamp named bit 28, the
       first new bit.
     - medium
     - The offset is taken from the clamped position,
       (phase + max(i, s)) mod 32, so it names the same bit as the timestamp,
       and for a group LOCKED since the arm it is the timestamp modulo 32. In
       a gap (s = 32) both name the next bit of the group.
     - ``top_frontier_below_start``, ``top_latency_wander_gap``,
       ``top_latency_wander_random``. A completion below the start is also a
       cover point.
   * - 32
     - Continuous level 0 restarting to itself, after one valid gap has left
       the frontier 8 bits into every aligned word. Matcher hits at bits 3 and
       20 of one aligned word gave two triggers, where the same stream with
       the frontier on word boundaries gives one, and up to five completions
       fell in one aligned word.
     - medium
     - A restart and a continuous re-entry take effect at the start of the
       next cycle. The specification states that the count of triggers of one
       transmitted stream, and the events lost after a passed maximum, can
       depend on lane gaps, and that at most four levels advance per cycle.
     - ``top_restart_next_cycle``
   * - 33
     - With the frontier inside a word, a commit split an aligned word between
       two setups and a cross-trigger event at position 31 fell inside an
       aligned word, where the requirements speak of a commit at a word
       boundary and of word-granular inputs.
     - medium
     - The word of a group for the commit, the sequencer and the
       cross-trigger inputs is the set of bits it delivers in one cycle. A
       commit takes effect between two cycles, so each group switches at its
       own frontier, and cross-trigger events are cycle-granular at position
       31.
     - ``top_frontier_commit``
   * - 34
     - The dictionary group, searched at position 5 with 4 lanes, was enabled
       again with ``lane_count`` 2 and no commit. A byte map taken at commit
       still looked up column 1 in the order of 4 lanes and gave wrong hits
       until the next commit.
     - medium
     - The byte map follows the group's current ``first_lane`` and
       ``lane_count``, because the group settings are not shadowed.
     - ``top_dict_reenable_order``
   * - 35
     - A random latency test required one pulse for each transmitted
       occurrence of a continuous count-1 level fed by a one-bit matcher that
       hits at about 16 positions a cycle, but the sequencer gives at most one
       pulse per cycle, so the test failed on a correct design.
     - medium
     - The test expects one pulse for each distinct completion edge among the
       transmitted occurrences, each exactly 18 cycles after that edge.
     - ``top_latency_wander_random``
   * - 36
     - Arm with the frontier 8 bits into every word. Level 0 has count 2 and
       a maximum distance of 20, and its hits lie at UI 13 and 22. Measured
       from E = 0, while the first bit processed was UI 8, the maximum passed
       before the second hit and the level restarted instead of completing.
     - low
     - Arm enters level 0 with E = U_g(Ta, 0), the position of the distance
       group's first new bit, which is 0 when its frontier lies on a word
       boundary.
     - ``top_frontier_arm``. An arm with a word offset above 0 is also a
       cover point.
   * - 37
     - A cross-trigger level completed on bit 4 of word n, beyond the word
       delivered in its cycle, and a realign at the next edge stopped
       delivery, so word n was never captured although the capture rule
       placed the trigger's UI in the next word of its group.
     - low
     - The specification states the exception. A trigger whose UI lies in a
       word that is never delivered whole has no captured word, and the next
       word of its group is the first after the next lock, marked ``first``.
     - ``top_capture_trigger_beyond`` for the trigger entry of T+1, and
       ``top_partial_realign``, ``top_partial_disable`` and
       ``top_partial_loss`` for a trigger in a word cut by a realign, a
       disable or a loss.
   * - 38
     - The first new byte column of a window was defined both as the first
       new column and as the count of columns whose last bit is new. With the
       second reading a whole word gave 4 and masked every group matcher and
       dictionary hit.
     - low
     - One definition, the first new column, 0 to 4, where 4 means that no
       column is new.
     - every ``top_group_`` and ``top_dict_`` test, in which whole words give
       column 0
   * - 39
     - The frontier term was to be formed from the FIFO levels one cycle
       ahead in one statement and two in another. One cycle ahead would need
       the valids of the next cycle. Mutant rows over the changed lines were
       to be redrawn.
     - low
     - The pairwise order of the levels is registered first, and the pick of
       the lowest lane follows a cycle later (see the deskew notes). Mutant
       rows are only added, and a row leaves the table only when its line is
       gone or it does not build.
     - none, a fault of the text
