Lane ingress and deskew
=======================

The deskew aligns the lanes of each group to the UI. At stage 3 it delivers,
per lane, the aligned word popped in the cycle and the window of the 32 bits
that end at its group's frontier, and at stage 4 the PRBS error window beside
it. It has no backpressure and never stalls. Each lane has a marker comparator,
a raw-word FIFO of 18 entries in flops, a shifter at the FIFO output for the
aligned word and a window unit for the frontier window. Each FIFO entry holds
the word and the PRBS error vector that the lane's checker gave it, 64 bits in
all. Each group has a control block, and one cross-lane block scores the lanes
during settle, chooses the reference lane and forms the frontier term of each
group.

Pipeline
--------

A word sampled at edge T is handled in the stages below. All alignment
decisions for reference cycle T are made in stage 2, so the aligned word, the
window, the group flags, ``first_lane_ui`` and the frontier fields (start,
phase, word offset, ``frontier_ui``) leave the same register at edge T+3.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Stage
     - Register
     - Work before the register
   * - 0
     - ``pho_lane_ingress``
     - Bit reversal for ``msb_first``, inversion, lane-down count.
   * - 1
     - Lane word copy, group settings
     - Enable checks. The settings of a disabled group are loaded in every
       cycle, so a search that starts at edge W compares the words of cycle W
       with the new marker.
   * - 2
     - Marker hit vector, FIFO write
     - Masked compare of the marker at all 32 end offsets of the word.
   * - 3
     - Aligned words, lane windows, raw error words, group flags
     - Hit processing, search window, settle scoring, pop decision, frontier,
       FIFO read, shift, window barrel and mask, marker monitor, loss
       detection, ``first_lane_ui``.
   * - 4
     - Error windows
     - Barrel and mask of the raw error words.

A few inputs of the stage 2 decisions are prepared a cycle ahead, because they
select wide logic. The state that a group sees is registered with the enable,
grant and realign of its cycle already applied, so that only the limit check of
the lock follows the register, and each lane registers whether its group is
locked in the next cycle, which sets its adjust. The lanes of a group whose
enable is granted are added to the lane membership after the stage 1 register,
because the grant waits for the overlap checks of the lower groups.

Lane ingress
------------

The stage-0 register holds the word after bit reversal and inversion. The
down flag is set in the cycle whose sample makes more than ``down_limit``
consecutive samples with valid low, counting from reset, and is cleared by the
next valid sample. A ``down_limit`` of 0 disables it.

Marker search
-------------

The comparator keeps the lane's two previous valid words, so the window of
``marker_len`` bits ending at any offset of the current word is available. The
marker and its mask are stored reversed and aligned to their last bit when the
group is enabled, which makes the compare independent of the length. Offsets
whose window reaches before the first valid word after reset do not hit. When
several offsets of one word hit, the lowest one is taken. From the end offset
o the lane derives its marker phase p_l (the offset of the marker's first bit
in its word) and k, the number of words between the first bit and the hit word
(0 to 2).

FIFO start and head selection
-----------------------------

Every valid word is written into the lane's FIFO, whatever the group state,
and only a word dropped by an overflow is given back (see `FIFO ring`_).
On the lane's first counted hit of a search the read pointer is placed on the
word holding the marker's first bit, k+1 words back. The word before it is still
in the FIFO and serves as the previous word of the first shift. The FIFO level
is the number of words from the read pointer to the newest word.

Once the reference lane and its byte phase p are known, each lane gets two
constants:

* ``adjust`` is 1 when p_l > p. The lane's head word is then one word after
  the read pointer, because the aligned word ends in the following raw word.
* ``take`` is (p - p_l) mod 32, the number of aligned bits that come from the
  end of the previous word.

Aligned bit k of lane l is bit 32 - take + k of the previous word for k below
take and bit k - take of the head word otherwise. The reference lane has
adjust and take 0.

Pop rule
--------

A group pops when every lane's level minus its adjust is at least 1, that is
when every lane holds the raw word with its copy of aligned bit 31. All lanes
of the group pop together and the pop is decided in the cycle after the last
of these words is written, which gives the fixed latency. In SETTLE the group
drains every complete word in one step, up to 7 words, so no backlog is left
when the stream starts. While locked at most one word can be complete per
cycle, and the pop is the frontier rule at word granularity (see `Frontier`_).

Each lane offers its ready flags three times: before lock, once locked with its
adjust, and with the word that a rewind gives back. The group combines its
lanes for each case and picks one by its state and rewind, which arrive late.

Reference lane, skew and the first word
---------------------------------------

In each of the 16 settle cycles the lanes whose bit count since their marker
equals the group minimum score a point. The comparison uses the FIFO levels
and marker phases, which differ from the bit counts by the same amount on all
lanes. The points of a cycle are registered and added to the scores in the
next cycle. The scores are kept as pairwise leads, so the winner needs
comparisons with constants only.

The choice at t_end is prepared in the two cycles before it. The group pops
the same number of words from all its lanes, so the level differences of
t_end are those of the levels at t_end-2 plus the valid words of t_end-1 and
t_end, which are in the ingress registers at that time. These levels are
registered at t_end-2. From them the lanes' points of t_end, the limit check,
the rewind flag and the first lane's lead are formed for every candidate lane
and registered at t_end-1. At t_end the winner is found from the scores and
the points of t_end-1 and t_end, and it only picks the registered results and
the adjust, take and phase constants of each lane. The reference lane number,
its marker phase and its k are registered at t_end as well, because the group
reads them only in cycle t_end+1. The skew report picks the reference lane's
level and phase in cycle t_end+1 and is loaded in cycle t_end+2.

The settle drain uses adjust 0 because the reference lane is not known yet.
When a lane with adjust 1 is among the lanes at the lowest level, the drain
of t_end has taken one word that is not yet complete with adjust applied. The
group then rewinds every read pointer by one word in the cycle after t_end.
The word is still held in the FIFO.

The first aligned word delivered is therefore the first word that completes
in cycle t_lock+17 or later, and it carries ``first``. It holds the stream's
first bit F(t_end), and the window of cycle t_end+1 carries ``stream_first``.

Frontier
--------

The frontier of lane l, counted from bit 0 of the first aligned word n that the
group has not popped, is ``32 L_l + p - p_l`` for its FIFO level L_l and marker
phase p_l, with adjust folded in. The group's frontier relative to word n is
therefore

``r = F - 32n = p + min over the lanes of (32 L_l - p_l)``,

which needs no reference lane and orders the lanes exactly as the settle score
does. While the group is LOCKED, r lies in 0 to 63, and the pop of a cycle is
r >= 32.

A minimum over 16 lanes with its compares does not fit one cycle, so
``pho_deskew_rank`` forms the term ahead from the levels. The pairwise order of
the lanes is registered first, with the same compares as the lock choice, and
the next cycle only picks the lowest lane one-hot and registers its term. The
group control then takes ``r = p + term - 32 pop(T-1) + 32 rewind``, where the
pop and rewind corrections are one-bit late selects on the registered value.
At t_end the same term without the words of t_end+1 gives F(t_end), the start
of the stream.

From r and its value in the previous cycle the group control forms the advance
c, the start s = 32 - c, the phase F mod 32 and the word offset e. With c = 0
the window is marked empty and s is 32. ``frontier_ui`` is ``first_lane_ui``
plus e, formed with the same small add as the other terms of
``first_lane_ui``.

Window unit
-----------

The new bits of a lane lie in the FIFO's previous word, its head and the word
after the head. The FIFO reads the word after the head as a third read, data
and error vector, under the same late head select as the other two. The window
ending at F can reach the word before the previous one only at positions below
s, which are masked, so no fourth read is needed. Pops stay aligned-word pops,
so the ring, the levels, overflow, drops and the unread-word accounting do not
change.

Each lane's window unit takes the 32 bits that end at F from the 96 bits of the
three words with a barrel shift by ``r - take + 32`` (1 to 95), masks the
positions below s and registers the window at stage 3. The shift amount is
registered a cycle ahead for each lane, so stage 2 holds only the shifter. The
three raw error words are registered at stage 3, and the same shift and mask
give the error window a stage later. This keeps a second barrel out of stage 2,
which already holds the deskew's worst path.

FIFO ring
---------

The FIFO is a ring of 18 entries with a write pointer, a read pointer and a
level, the number of words from the read pointer to the newest word. Its
pointers count modulo 18. The entries cover the words that the ring must keep
at the same time:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entries
     - Words
   * - 16
     - Unread words as the interface specification counts them (Deskew FIFO).
   * - 1
     - The word before the head. The shifter reads it in every cycle, and its
       bits are used when take is nonzero, where it also counts as unread.
   * - 1
     - The newest word. It is written at the end of stage 2, one cycle before
       its overflow is known, so in the cycle of a 17th unread word it is
       present in addition to the 16 words kept.

In LOCKED the unread words of a lane are exactly the entries from the previous
word of the shift to the newest word when take is nonzero, and from the head
word when take is 0. The word given back by the rewind after settle is unread
again, so it needs no spare entry. Before LOCKED the entry before the read
pointer holds the previous word of the first shift and counts as unread. The
overflow flag is derived in stage 2 from the level, adjust, take and the
rewind, so the lane keeps no separate count. The unread words can only grow by
the word of the cycle, because a rewind follows a drain of at least one word
and take and adjust change only on the way into LOCKED.

A word that overflows a held group (LOCKED with ``auto_realign`` 0) is
dropped. Its overflow is known in the cycle after its write, so the write
pointer steps back by one entry and the next valid word, written in that
cycle, takes the dropped word's entry. The level loses the word in the same
cycle. The next word written therefore never lands on a word that will still
be read. An overflow in any other state keeps the word, and the group clears
the level in the same cycle.

After a drop the entries before the newest word are older words of the lane,
not the words received just before it. A marker hit is therefore not counted
when the lane dropped one of the three valid words before its hit word. The
lane control shifts in a drop flag with every valid word, keeps the flags of
the last three, and masks the hit while any of them is set. The hit word itself
is never dropped, because a lane drops only while its group is LOCKED and
counts hits only while the group searches. The entries from the word before
the marker's first bit to the hit word of a counted hit are therefore the
lane's own words in order. A lane whose hit is masked waits for a later hit,
usually the next marker instance, so a realign within four words of a drop
locks later, or ends in an alignment error when the search window closes
first. The flags are registers, so the mask adds one gate to the hit logic of
stage 2 and moves no decision to another cycle.

In SEARCH the first lane to hit holds at most 4 unread words at its hit (k = 2)
and gains at most one word per cycle until the last lane hits, 10 cycles later
at most, so it holds at most 14.

Marker monitor
--------------

Each lane counts its valid words from its hit word and checks that its own
marker hits again at the original end offset every ``marker_period`` words.
This is the position of the expected marker on that lane's raw stream. A
mismatch is held per group until the aligned word holding the expected
marker's last bit is popped, which is aligned word P + k_ref after the locked
marker instance, and is reported in that word.

Losses
------

A marker mismatch, a down lane of the group or a FIFO overflow in LOCKED sets
``lost`` in the aligned word of the cycle of detection and pulses
``loss_event``. With ``auto_realign`` set the group searches again from the
next cycle. An overflow in SEARCH or SETTLE ends the attempt with
``error_event``. The pop rule cannot underflow, and the checker asserts it.

First-lane UI count
-------------------

Each lane counts its valid words since reset. While the group is locked,
``first_lane_ui`` is 32 times the number of first-lane words before its read
pointer, less one word in the cycle of a rewind, plus p_f - p, where p_f is
the first lane's marker phase. The group counts these words itself from the
first lane's hit on. The count is split in an 8-bit low part and a high part.
The low part adds the step of the last cycle, and its carry or borrow reaches
the high part one cycle later. A third register holds the sum of both parts
one cycle after that, and the step of the two cycles it lags is added to it
with the other small terms, so the value is the same as with a single count. This is the
index of aligned bit 0 of the word delivered now, or of the next word when
none is delivered. In every other state it is 32 times the first lane's word
count minus the first lane's lead measured at the last t_end.

Bound checker
-------------

``pho_deskew_checker`` is bound to ``pho_deskew_top``. It asserts that an
overflow is reported as a loss or an error, that no FIFO overflows while
searching, that no pop takes a word that is not held, that all lanes of a
group pop together, that a locked group pops at most one word per cycle, and
that the states and flags of the aligned stream are consistent. It keeps its
own drop flags of each lane's last three valid words and asserts that only
the overflowing word of a held group is dropped, that no word is dropped while
the group searches, that a counted hit has no dropped word among its hit word
and the three valid words before it, and that every other marker hit of a
searching lane counts.

For the frontier the checker asserts that a LOCKED group pops exactly when r
is 32 or more, that c is at most 32, that the frontier never decreases while
the group stays LOCKED, and that the new bits of every window equal the bits of
the aligned words popped later, which it keeps in a small history.
