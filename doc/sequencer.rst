Sequencer
=========

The sequencer (``pho_seq_top``) resolves the levels of every reference cycle in
bit order with one word per clock cycle. A word here is the 32 window positions
of one reference cycle, which can hold the end of one aligned word and the
start of the next, and an offset is a window position. It takes the events of stage 8 and
delivers one report per level at stage 16 exactly. Work that does not depend on
the sequencer state is done first, in stages 9 to 14, for every level and every
offset at which a level could be entered. The state loop at stage 15 then holds
only narrow values, and its registers are read back for the next word in the
following cycle. The rules that it implements are in the interface
specification, section Sequencer.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Stage
     - Module
     - Work
   * - 9
     - ``pho_seq_cond``
     - Condition vector of each level (32 bits) from its four selectors, its
       truth table and the cross-trigger position mask.
   * - 10
     - ``pho_seq_entry``
     - Prefix popcount of each condition vector, P[o] for o = 0 to 31.
   * - 11
     - ``pho_seq_entry``
     - Rows below the distance group's start clamped to the row of the start.
       For a fresh entry at every offset: the count target, the end of the
       maximum window, the occurrences counted in the rest of the word, and
       whether the maximum passes in the word.
   * - 12
     - ``pho_seq_entry``, ``pho_seq_next``, ``pho_seq_distance``
     - Fresh-entry outcome table: for every level and entry offset, whether
       the level completes in the word, and at which offset, or restarts. The
       position step from the previous word is reduced against each level's
       minimum and maximum. The prefix table shifted by the start for the
       reduction. The position differences of every group around the word, in
       three parts.
   * - 13
     - ``pho_seq_compose``, ``pho_seq_next``, ``pho_seq_distance``
     - Two-level composition of the outcome table. Occurrences before the
       minimum window opens, and the end of the maximum window, for an entry
       at every offset of the previous word, measured from the start of that
       word below it. The position differences joined.
   * - 14
     - ``pho_seq_compose``, ``pho_seq_next``, ``pho_seq_distance``
     - Four-level composition, and the window descriptors of a level entered
       in the previous word or at this word's boundary. The distances of every
       level for the first three words after such an entry, in the narrow form
       where the loop needs it.
   * - 15
     - ``pho_seq_loop``, ``pho_seq_reduce``, ``pho_seq_distance``
     - State loop, with the state of a level that stays kept beside it.
   * - 16
     - ``pho_seq_top``
     - Reports with offsets, groups, timestamps and ``beyond_word``.

Positions, commands and the setup travel with the words. The commit is
delayed to four points, and each loads its own copy of the setup
(``pho_seq_cfg``). The copy for the selectors and the narrow limits feeds the
logic that fills stage 9, the copy for the descriptors feeds stage 12, the
copy for the distances of the reduction feeds stage 14 and the copy for the
loop feeds stage 15, so each changes exactly between the words of cycles
Tc - 1 and Tc. The setup values that are compared with a distance are held as
thresholds, formed from the shadow registers while the commit is in flight,
so that a distance is compared with them and only its low bits are subtracted. Values derived from a copy then travel with their word.
The copy for the loop holds only what the loop reads of the distance
settings: the low six bits of the effective minimum distance, a flag that it
is 32 or more, and a flag that no maximum is set.
Arm, disarm, rearm and commit act on the loop at the boundary of their own
word.

Tables
------

A fresh entry of level L at offset o is an ADVANCE entry with E = U(T, o). Its
outcome in the rest of word T depends only on the word, so it is computed for
all 256 pairs (L, o). With S the effective minimum distance and N the count,
the n-th occurrence after the entry lies where the prefix count equals
N + P[o + S - 1], so each pair needs one 6-bit compare per later offset and no
search. An entry in a word where the level's distance group has no new bit
(s = 32) cannot count in that word.

The composed table gives, for an entry of level L at offset o, up to three
completions with their offsets and how the chain leaves the word.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - End
     - Meaning
   * - persist
     - The last level entered stays, as a fresh entry at a known offset.
   * - restart
     - The last level entered passes its maximum or has a timeout of one
       cycle, and restarts at the next boundary.
   * - trigger
     - The final level completes.
   * - continue
     - Internal to the composition, never seen by the loop.

Window descriptors
------------------

The loop sees the current level through a descriptor of the current word.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - target
     - 11
     - Remaining count plus the occurrences before the minimum window opens.
       The level completes where P[o] equals it.
   * - exact
     - 1
     - The target is valid. It is set while the remaining count is below 1024.
   * - limit
     - 6
     - Offsets below the limit lie inside the maximum window. A limit below 32
       restarts the level at the next boundary.
   * - step
     - 6
     - Occurrences counted in the word when the level stays.
   * - carried
     - 11
     - Remaining count after the word when the level stays.
   * - last
     - 1
     - The word is the last one of the level's timeout.

A descriptor comes from one of three places. A level entered in the previous
word reads the table of ``pho_seq_next`` at its entry offset, a level entered
at the boundary reads the boundary entry of the same table, and a level that
stays reads the descriptor that ``pho_seq_reduce`` built in the previous cycle.

State loop
----------

The loop holds the armed and stopped flags, the level, how the level was
entered (stays, fresh at an offset, or at the boundary), the entry kind and the
descriptor of a level that stays. Level, entry offset and mode are also held
one-hot, in copies kept apart for each group of loads, with a copy of the
entry offset for each level and copies of the level for the prefix counts, the
starts, the distances and the setup that the reduction selects. In one cycle the loop
selects the descriptor of every level, compares each level's prefix counts
with its target, picks the current level's result, which gives the completion
offset as a one-hot vector, selects the composed table at the next level and
that offset, and chooses the next state. The next level is picked from
candidates for every chain length, formed before the completion is known.
Restarts take effect as boundary entries of the next word.

``pho_seq_reduce`` keeps the state of a level that stays and builds from it
the descriptor of the next word: where the minimum window opens, where the
maximum ends, and the count target, with a candidate target for each opening
offset so that only a selection follows. Its state is written every cycle and
read only after a cycle in which the level stayed. No wide add or compare
lies between two registers of the loop. The loop selects among registered
values and adds or compares at most eight bits, and a count wider than that
takes its upper part by carry-select.

The distance is kept only in narrow form, as the minimum and maximum less the
distance, saturated to -64 to 63, together with the low bits that place a
wrap to zero. For the first three words of a stay these forms come from stage
14, which prepares them for every level from the position differences of the
three words after the loop's word, and only the entry offset is added in the
loop. Later words take them from the entry position of the stay, which
``pho_seq_distance`` keeps for every group and loads in the first word of the
stay. The position two words ahead of the loop's word is subtracted from it
in one stage, the upper half selected by the borrow of the lower one, and the
difference is compared with the thresholds of the level in the next stage, so
the loop selects a registered result. The differences from every entry
position that the stay can measure from (a boundary or fresh entry in this
cycle, a fresh entry in the previous one, or the held position) are taken in
parts a cycle or two earlier, so that the mode of the loop only selects among
registered values.

The remaining count is kept as an 11-bit low part and an upper part, and the
cycles left of the timeout as a 6-bit low part and an upper part. A borrow of
the low part selects an upper part decremented one cycle earlier, or in the
first word of a stay the one loaded with the entry. The count target is exact
while the remaining count is below 1024. A larger count is kept in the counter
only, and the target is loaded from it in the first word that the level stays
below 1024, which is always before the count can complete.

Starts and phases
-----------------

Each group's position travels through stages 9 to 16 as ``base_ui``, the
position of its first new bit U(T,0), with its start s, its phase and a flag
for an aligned word delivered in the cycle. The start takes the place of the
word valid. A start of 0 is a whole word, 32 is a gap, and a position i reads
``base_ui + max(0, i - s)``. The loop, the composition, the condition stage and
the setup copies do not see the start. It enters only through the tables, the
descriptors and the narrow distances, and the loop's entry offset stays a
window position.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Use of the start
   * - ``pho_seq_top``
     - The step from the previous word is taken from ``base_ui - s`` of this
       word, the position that window position 0 would have if positions
       below the start were not held. Seen from an entry whose distance above
       the start of its word is e, the distance at offset j is then
       ``delta + max(j, s) - e``, so the tables of the next word see s only
       as a clamp. The step is passed with its size from -1 to -32, because
       a negative step no longer means that the distance stepped back. The
       start is taken off the low part of the step's first subtraction, so
       that part can borrow two. At stage 12 the prefix table of each level
       is shifted by its start for the reduction.
   * - ``pho_seq_entry``
     - A fresh entry at offset o measures from max(o, s). Stage 11 picks row s
       of each level beside the shifters and replaces the rows below it, and
       the end of the maximum window uses max(o, s).
   * - ``pho_seq_next``
     - The rows of stage 13 are the entry offsets o of the previous word, and
       each row measures from e = max(0, o - s'), s' being that word's start.
       The shifts of stage 13 take s' off the row index with their amounts,
       and the rows below s' take the counts of an entry at s', picked beside
       the shifts from the unshifted amounts. The setup less s' is registered
       a cycle ahead from the start of the word before, so each row adds its
       offset to one value. The minimum window opens at 0 when its opening
       lies at or below s, the maximum has passed at offset 0 when its end
       lies below s, and a distance steps back when it is below zero at s.
       After a negative step the maximum left is the maximum plus the size of
       the step. It is formed beside the step's limits at stage 12 and chosen
       at stage 13. A gap is the case s = 32.
   * - ``pho_seq_reduce``
     - The next word's start replaces its word valid. The window opening and
       the wrap counts read the prefix table shifted by that start, and the
       reopen table is built from it a stage ahead. The ends of the maximum
       window add the start, an add of 7 bits. For a fresh entry the entry
       word's start replaces its word valid. At or above that start the
       distances less the start, formed in ``pho_seq_distance`` a stage
       earlier, take the entry offset as it is, and below it the plain
       distances take an offset of 0, so the late start only chooses between
       the two forms at the end. The starts and these distances are selected
       by a copy of the level of their own.
   * - ``pho_seq_distance``
     - The entry position of a stay is ``base_ui + max(0, o - s)``, with the
       entry word's start held beside it for every group. The clamp is one
       5-bit saturating subtract in the stage after the loop. The fresh
       distances of the three words after an entry are also given less the
       start of the entry word.
   * - ``pho_seq_top`` (stage 16)
     - The report adds ``max(0, i - s)`` to the low bits of the base of the
       level's distance group. The offset is ``(phase + max(i, s)) mod 32``,
       and ``beyond_word`` is set when an aligned word was delivered and i is
       32 - phase or more.

The loop's entry offset stays a window position, because as a distance above
the start it would make every position of the composed table depend on the
start, and the loop's selection of the next entry missed the clock before
repair that way.

Status
------

``seq_regs_level`` is the level that processes the next word, after any
pending restart. ``seq_regs_stopped`` is set while the sequencer is armed and
stopped after a single-shot trigger. ``seq_capture_trigger_s16`` is set in the
report cycle (stage 16) of a word in which a final level completes, which is
the trigger of the processing rules in the interface specification. It carries
the final level's report, and the capture takes its ``beyond_word`` to choose
the trigger entry.

While the sequencer is stopped, ``seq_regs_level`` reads the level that
completed in the trigger word. The loop itself stops on the level that began
that word and moves to level 0 at a commit, so the completed level is taken
outside the loop from the stage 15 outputs (the loop's level plus the chain
count) and held in a register loaded by the trigger. In the first stopped
cycle the sum is read directly, so the level and ``seq_regs_stopped`` change
together.

Distances
---------

The narrow distances of the three words after an entry pass from
``pho_seq_distance`` to ``pho_seq_reduce`` as one word per level and word
(``pho_seq_near_t``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - bound_max_left
     - 8
     - Maximum less the distance from a boundary entry, saturated.
   * - fresh_span_left
     - 8
     - Effective minimum less the distance from a fresh entry, saturated.
   * - fresh_max_left
     - 8
     - Maximum less the distance from a fresh entry, saturated.
   * - fresh_low
     - 6
     - Low bits of the distance from a fresh entry.
   * - fresh_near_zero
     - 1
     - The distance from a fresh entry is below 64.
   * - fresh_near_wrap
     - 1
     - The distance from a fresh entry is within 64 below 2^48.

Distances are taken modulo 2^48. A distance
that steps back (a position below the entry) is a huge number, so it meets any
minimum and passes any maximum. When it returns to zero within a word, the
occurrences before that offset count, the minimum applies again after it, and
the target is chosen on either side of the gap. With a maximum set the level
has already restarted at offset 0 of that word, so the gap matters only without
one.

The position step from one word to the next is saturated where it passes
every distance setting, because the entry tables of ``pho_seq_next`` need only
its low bits. A step back of 1 to 31 UI saturates as well, but its size is
passed beside the step (``back_s11``), because the distance from a fresh entry
of the previous word then wraps to zero within the word, at the entry offset
plus that size, or at that size alone when the entry lay in a gap of the
group. This is the case of a level entered on the estimate before a lock and
compared in the first locked word. A step back of 32 UI or more keeps the
distance negative through the whole word, so the saturated form serves.
One signed, saturated step in place of the two buses was also built and
passed the same tests, but ``make synth-seq`` then gave -1.9 ps before repair
against +31.2 ps with the two buses, so the two buses were kept.

Reset
-----

Only control state, valid bits, counters, status and the setup take a reset.
Data registers are loaded every cycle from the stage before them, or, where
they hold a stay, in every cycle of a mode that the loop must pass through
before it reads them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Reset
     - Registers
   * - yes
     - Commands in flight, group starts and word flags, the four setup
       copies and the setup of each word in stages 9 to 15, the loop state,
       the remaining count and timeout cycles of a stay, reports, trigger and
       status.
   * - no
     - Group positions, position steps and differences, condition vectors,
       prefix counts, the entry, next-word and composed tables, narrow
       distances, the entry positions and distances of a stay, the stay
       descriptor, and the values that the setup derives for its copies.

The loop leaves reset unarmed and in the boundary mode, and a command takes
13 cycles to reach it, so every stage that it reads holds words that arrived
after reset. The setup copies are loaded by a commit no earlier than seven
cycles after reset, when the values derived from the shadow registers have
settled.
