# Phonolite-TRIG

Phonolite-TRIG is a 16-lane serial pattern trigger engine for ASAP7 at 575 MHz. It takes 32-bit
deserialized words per lane, aligns the lanes of up to four groups to the UI, searches every bit
offset for programmed patterns, and drives four trigger outputs exactly 18 cycles after the word
that completed the pattern, each with its UI offset and a 48-bit UI timestamp. Group matchers
search the de-striped byte stream of each group, a 2,048-pattern hashed dictionary searches one
group at four byte positions, and a capture buffer keeps the aligned words around the trigger and
drains them to host memory over AXI4. Software programs the block over APB4.

```
 phy_rx_data/valid (16 lanes)                      xtrig_in (4)
        |                                               |
 +--------------+   +-------------+   +-------------+   |
 | lane ingress |-->| deskew and  |-->| lane        |   |
 | (x16)        |   | alignment   |   | matchers    |   |
 +--------------+   +-------------+   | (64)        |   |
                       |     |        +-------------+   |
                       |     v               |          |
                       |  group matchers     v          v
                       |  dictionary ---> +-------------------+
                       |                  | event merge       |
                       v                  +-------------------+
                    capture                        |
                    buffer                         v
                       |                  +-------------------+    +------------+
                       v                  | sequencer         |--->| trigger    |--> trig_valid,
                    AXI4 DMA              | (8 levels)        |    | outputs    |    offset, timestamp,
                       |                  +-------------------+    +------------+    group
                       v
                 m_axi_* (128-bit)          APB4 register file (shadow and commit)
```

## Features

| Feature | State |
|---|---|
| Lane ingress: polarity, bit order, valid gaps, lane-down detection | built, tested in `dv/deskew` and `dv/top` |
| Marker search, skew measurement and bit-granular deskew, up to 4 groups | built, own bench `dv/deskew`, tested in `dv/top` |
| 64 lane matchers, 8 to 64 bits with mask, equal or not equal, all 32 offsets | built, tested in `dv/match` and `dv/top` |
| Group de-striper and 8 group matchers at every byte position | built, tested in `dv/group` and `dv/top` |
| Folded-hash dictionary: four lookup ports with their own table copies, longest hit | built, tested in `dv/dict` and `dv/top` |
| Dictionary insert engine with cuckoo relocation, bounded at 32 moves | built, own bench `dv/dict_insert`, tested in `dv/top` |
| Event merge: suppression, hit and suppressed counters, UI positions and timestamps | built, tested in `dv/merge` and `dv/top` |
| 8-level sequencer with counts, distances, timeouts, restarts and bit-order resolution | built, own bench `dv/seq`, tested in `dv/top` |
| Trigger outputs and cross-trigger inputs | built, tested in `dv/merge` and `dv/top` |
| Capture buffer of 2,048 entries with pre-trigger depth | built, tested in `dv/capture` and `dv/top` |
| AXI4 capture DMA, 256-byte bursts, 32 outstanding | built, tested in `dv/capture` and `dv/top` |
| APB4 register file with shadow, commit, arm and interrupts | built, tested in `dv/regs` and `dv/top` |

The specification is `doc/interface.rst` with the register map in `doc/registers.rst`. The unit
notes are `doc/deskew.rst` and `doc/sequencer.rst`, the test plan is `doc/test_plan.rst` and the
plan review is kept in `doc/design_review.rst`. Software uses `sw/pho_regs.h`.

## Builds

Every build reads the one file list `rtl/pho_trig.f`, because the builds differ only by
parameters.

| Build | Parameters |
|---|---|
| default | `NUM_LANES=16` |
| trigger-only | `DICT_EN=0`, `CAPTURE_EN=0` |
| 4-lane (layout size) | `NUM_LANES=4` |

The simulation models of the ASAP7 macros are listed in `rtl/macros/pho_macros.f` and the bound
checkers in `dv/checkers.f`. Neither goes to synthesis.

## Running

| Command | What it does |
|---|---|
| `make lint` | the Verible format check of `rtl/` (settings in `.verible_format`), a check that the gate-level and formal wrappers follow the ports they copy, then Verilator and slang lint of every build |
| `make format` | formats `rtl/` and the bound checkers in place |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test in `dv/*/tests.list` under both simulators, ending with `N passed, N failed` |
| `make dict-placement` | the dictionary placement test alone, printing the share placed per table and every miss |
| `make drain-rate` | the capture drain-rate test alone, printing the measured rate |
| `make synth-seq` | the sequencer alone at the slow corner, report in `build/synth-seq/` |
| `make synth-deskew`, `synth-group`, `synth-dict`, `synth-dict-insert`, `synth-capture` | one unit alone at the slow corner, report in `build/synth-<unit>/`; `synth-ingress`, `synth-lane-match`, `synth-merge`, `synth-regs`, `synth-trig-io` and `synth-sync-reset` do the same for the other blocks of the top |
| `make synth`, `synth-trig-only`, `synth-4lane` | a whole build at the slow corner, report in `build/synth*/`; every synthesis target prints the slack before repair, the layout estimate, the flops with and without reset and the tie cells (`summary.rpt`) |
| `make pnr` | synthesis, then placement and routing of the 4-lane build in the ASAP7 flow of OpenROAD-flow-scripts (settings in `syn/pnr/`), and the figures of its reports; it stops after the detailed route, naming the count, when the router leaves violations |
| `make pnr-resume`, `pnr-report` | the layout continued from its last finished step, and the figures of the last layout alone |
| `make pnr-unit-<unit>` | one unit laid out alone from the same configuration and constraints, from the netlist of `synth-<unit>` (`pnr-unit-seq` from that of `synth-seq`) |
| `make equiv` | the 4-lane netlist proved equal to the RTL by parts: every block kept in synthesis (`equiv-block-<module>`) and the top's own logic with the blocks as black boxes (`equiv-top`), macros compared at their pins; `equiv-synth` proves the whole synthesized netlist in one run, `equiv-unit-<unit>` one unit's own netlist. Every proof prints its run time and peak memory, and a run that ends without an answer fails |
| `make equiv-routed` | the routed netlist of `make pnr` proved equal, register by register, to the netlist that the layout read (`equiv-layout`), and that netlist proved equal to the RTL by `make equiv`; it fails unless the layout read the netlist of `synth-4lane` and both proofs pass. `equiv-routed-unit-<unit>` does the same for the layout of `pnr-unit-<unit>` |
| `make gls` | the smoke and a capture test of the 4-lane testbench on the routed netlist of `make pnr`, from unknown values, failing on any unknown output after reset or when there is no routed netlist; `gls-synth` runs the same on the synthesized netlist |
| `make coverage` | every test under Verilator with line, branch and covergroup counters, printing lines and branches per unit and every covergroup bin, failing below 90%, on an empty bin not listed in `doc/test_plan.rst` or on a build or test that does not finish; the top-level testbenches build first, one at a time, holding the lock file named by `COVERAGE_LOCK` if it is set; `coverage-report` prints the figures of the last run |
| `make formal` | the formal proofs in `dv/formal/`, each followed by the planted faults it must catch (on copies in `build/formal/`), ending with `N passed, N failed` |
| `make mutants` | every row of `dv/mutants.tsv` on a copy of the RTL |
| `make regress` | the top-level random mix at 200 seeds under the team simulator and an optimized Verilator build, printing each seed's result and the totals of the mix's counters, and failing on a counter that no seed reached; the failing seeds found so far are kept in `dv/top/long_tests.list` |
| `.ci/run` | CI: lint, elab, test and the active mutants |

A line of a `tests.list` reads `NAME FILELIST TOP SEED [+plusarg ...]`. A test passes when it
exits with status 0 and prints `TEST PASSED`. Tests that are known to fail are listed with a reason
in `dv/known_issues.list`, and they are reported apart from the failures.

The layout, equivalence, gate-level and synthesis targets take the location of the flow from the
environment variable `FLOW_HOME` and stop at once when it is unset. The tools behind each target,
and their versions, are given in `tools/README.rst`.

## Known issues

Each line is one known issue with its reason. Tests and mutants among them are also listed in
`dv/known_issues.list`, which the test runner reads.

| Issue | Reason |
|---|---|
| Realign right after a dropped word | When a group held lost drops a word on a lane and a realign follows within two words, and the new search locks on a marker that begins in the dropped word, that lane delivers its words one word later than the model until the next loss (`top_plan_drop_realign`). The likely cause, by reading, not yet traced, is that the marker search sees the dropped word while the read pointer is placed from the write pointer, which skipped it. The specification gives no rule for this case yet. A rule that ignores a marker hit whose words include a dropped word was tried in the deskew unit and taken back before this test existed, because it delays the lock. |
| 4-lane layout | Not routed. `make pnr` ran twice on this version's RTL, and both times the router stopped after five rounds with violations left at the pins of the dictionary's register files (see Measured results). These macros have their signal pins on M4 as 24 nm squares, 24 nm from the ends of their own M4 supply pins. Where an M5 track crosses a pin, the router enters it with a via whose M4 enclosure breaks the spacing to those supply pins. The second run set the R0 macros off the tracks and left 4,681 M4 and 913 V3 violations at the MY macros alone, whose pins still had a track inside them. `syn/pnr/macro_place.tcl` now keeps the nearest M5 track 6 nm outside the pin edge of every register file. A pair of stacks laid out alone with the layout's tie cells routed clean that way, but the whole block has not been laid out with it since. The units were laid out alone instead. The hold repair after the clock tree (`syn/pnr/hold_repair.tcl`) found no violation left in either run. |
| Timing before repair, whole builds | The 4-lane build misses by 909.0 ps before repair, on configuration nets of 131 and 141 loads driven by single inverters (register file into the deskew setup). Synthesis leaves them unbuffered because this build keeps the units as blocks for the equivalence proof. The trigger-only build misses by 88.4 ps in the sequencer loop, through an inverter that drives 27 loads. The default build misses by 86.4 ps before repair, also in the sequencer loop. The layout estimate meets the clock in all three (see Measured results). |
| Equivalence of the 4-lane netlist | `make equiv` proved the synthesized netlist in all 12 parts, but the routed proof (`make equiv-routed`) has run only on the layout of the capture unit alone, because the 4-lane layout has not yet finished its detailed route. Its netlist after global routing was proved equal to the synthesized netlist in 59 s at 2.0 GB, with 88,984 registers paired, which says nothing of the routed netlist. The floorplan removes 3,062 registers that nothing reads, most of them sequencer stages behind the kept module borders, so synthesis counts them in its area and the layout does not. The whole synthesized netlist in one run (`equiv-synth`) ran out of its one-hour budget on an earlier netlist and has not been run since. The deskew unit alone (`equiv-unit-deskew`) was stopped undecided after 14 minutes on a loaded machine, on earlier RTL. |
| Gate-level simulation | `make gls-synth` passed, but `make gls` needs the routed 4-lane netlist and has not been run on it. Its netlist after global routing passed both tests. Both targets run two tests of the top without timing. |
| Coverage | `make coverage` was not run at the top level, so no covergroup bin has been read and the reset synchronizer and `pho_trig_top` have no figures. The unit benches alone reach the target in every other unit. |
| Regression | Before this version's fixes `make regress` ran 105 of its seeds under the team simulator, and every failure came from two causes that are now fixed (the deskew FIFO overflow and the sequencer level after a single-shot stop). The failing seeds are kept in `dv/top/long_tests.list` and pass under the team simulator. The 200 seeds per simulator have not been run since, and the optimized Verilator build has not yet built the top-level testbench. The mix now stops a lane of a group held lost until its other lanes drop words and then realigns the group, and counts those realigns by the words since the last drop. Six seeds of `make regress` (1010 to 1015, team simulator) passed and reached 10 realigns within 3 words of a drop and 2 later ones, but no forced marker near a drop (`drop_marker`, which needs a held group without a marker period) and no overflow in SETTLE, so that run fails on those two counters. Four seeds with a higher drop share reached `drop_marker` 5 times, and one of them fails on the search rule after a drop (`top_regress_drop_3004` in `dv/top/long_tests.list`), as such seeds will until the design and the model follow that rule. |
| Dictionary relocation proof | Bounded, not complete: 24 cycles from reset on a table of 4 entries a half with at most 4 moves, with commands to one table. The unbounded engine had not passed frame 4 after 10 minutes. |
| Proofs on reduced instances | The deskew FIFO proof is complete (k-induction of depth 4) on an instance of 4 unread words with pops of up to 3 words, not on the design's 16 unread words. The merge delay proof is complete (k-induction of depth 10) on 4 lanes, not 16. Mutant equivalence of the sequencer is bounded at 14 cycles from reset, and the unbounded check of the whole register file had not finished after 25 minutes. The test plan lists each with the tests that cover the rest. |
| CI time | 39.8 minutes on 8 cores, over the 30-minute aim, and not measured on 2 cores, where an estimate from processor times gives 95 to 100 minutes. Each top-level testbench took Verilator 30 to 32 minutes to build, three side by side, almost all of it in single-threaded verilation. Verilator inlines the testbench's tasks at every call site into one coroutine. The APB host's waits now run in a class method, which Verilator does not inline, but the other tasks are still inlined and the build time did not fall. |
| Sequencer level after a disarm | `top_status_disarm_level` fails: after a disarm from STOPPED the design reads `STATUS.level` 0, also when the trigger word began at level 3, while the model keeps the level of the trigger (3). The register map holds the stopped level only until the disarm and does not say which level a disarmed sequencer shows, so the rule is open. The reads while stopped agree. The checker assertions `a_stop_level` and `a_stop_level_held` fire on the planted faults C001 and C002 (`make mutants MUTANT_ARGS=--checkers`), and C001 is caught by its assertion alone. |
| Skew report saturation | The report saturates at -512 and 511, but 511 is the largest skew a settle can measure without an overflow, and -512 cannot occur because the lane that falls behind becomes the reference lane, so the clamp itself is never exercised (`top_plan_skew_extreme` reads 511). |
| FIFO overflow in SEARCH | Cannot occur, because a searching lane holds at most 14 unread words. `top_plan_unread_search` reaches 14, and the regression prints its search overflow count without requiring it. |
| Latency at bit granularity | Latency is exactly 18 from the reference cycle of the aligned word. While valid-gap wander makes another lane late, the word that carries a given bit on the latest lane can be one cycle earlier than that reference cycle. |
| Drain rate of short drains | The 90% target is met on full 2,048-entry drains. A drain of a few records is dominated by the 500 ns response tail. |
| Dictionary placement margin | At 40% occupancy the worst table placed 204 of 205 patterns (99.5%) in `top_dict_placement` and 215 of 217 in `dict_insert_random`, close to the 99% target. |
| Random start state in simulation | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is already low at time zero only take their reset value at that edge. |

## Measured results

Synthesis runs at the slow corner (ASAP7 RVT, SS) with the clock at 1739 ps. Each target prints two
figures. The slack before repair is timed on ideal clocks, with wire loads by fan-out and no
buffering, so a net of high fan-out counts at its full load. The layout estimate adds wires, the
clock tree and the buffers that placement inserts. Neither is sign-off, which is the routed layout
at WC. The sequencer's modules keep their borders in every build. The 4-lane and trigger-only figures
were measured on the tree before the last sequencer status register and the FIFO depth parameter
were merged, the default build on the tree that CI passed, and figures marked "earlier RTL" come
from before this version's changes.

The 4-lane build is past 40,000 cells and does not route whole, so it is laid out unit by unit,
every unit from the configuration in `syn/pnr/config.mk` and the constraints in
`syn/pnr/pho_trig.sdc`. The units are the deskew (`deskew`), the group matchers (`group`), the
dictionary with its insert engine (`dict`, on the die of the 4-lane build), the insert engine alone
(`dict-insert`), the capture buffer with its DMA (`capture`) and the sequencer (`seq`). A unit takes
the parameters of its own text, so the deskew, group matchers and capture buffer have 16 lanes. The
lane ingress, lane matchers, event merge, register file, trigger I/O and reset synchronizer have no
layout of their own, and their synthesis alone has not been run, so their sizes are not measured.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Setup slack, sequencer alone | 0 ps or more | +64.4 ps before repair (TNS 0), worst path `loop_level_hot_reduce[5]` to `loop_window[36]`; layout estimate met with 50 ps to spare (before the status register) | `make synth-seq` |
| Size, sequencer alone | none | 339,031 cells, 55,825 registers (7,172 with reset, 48,653 without), 46,304.5 µm², before the status register | `make synth-seq` |
| Setup slack, units alone | 0 ps or more | before repair: deskew +9.8 ps (18,488 registers, 6,404 with reset), group matchers +55.5 ps (1,177 of 4,853 registers with reset), dictionary with insert engine +117.9 ps (319 of 4,273 with reset), capture and DMA +124.8 ps (501 of 2,552 with reset); earlier RTL: insert engine +354.4 ps, layout estimate met with 83 ps to spare | `make synth-deskew`, `synth-group`, `synth-dict`, `synth-capture`, `synth-dict-insert` |
| Setup slack, 4-lane build | 0 ps or more | before repair -909.0 ps (TNS -325,203 ps), missed on unbuffered configuration nets; layout estimate met with 13 ps to spare | `make synth-4lane` |
| Size, 4-lane build | none | 592,410 cells, 92,043 registers (21,916 with reset, 70,127 without), 30 tie cells, 127,321.6 µm²; 12.1 minutes and 4.0 GB | `make synth-4lane` |
| Setup slack, trigger-only build | 0 ps or more | before repair -88.4 ps (TNS -7,362.6 ps), missed in the sequencer loop; layout estimate met with 44 ps to spare | `make synth-trig-only` |
| Size, trigger-only build | none | 950,835 cells, 115,454 registers (37,010 with reset, 78,444 without), 2 tie cells, 132,150.2 µm²; 15.2 minutes and 7.0 GB | `make synth-trig-only` |
| Setup slack, default build | 0 ps or more | before repair -86.4 ps (TNS -2,306.3 ps), missed in the sequencer loop (`u_seq/level_valid_s15` to `u_seq/u_loop/loop_window`); layout estimate met with 31 ps to spare | `make synth` |
| Size, default build | none | 995,111 cells, 123,474 registers (38,864 with reset, 84,610 without), 2 tie cells, 219,630.1 µm²; 3.9 minutes and 7.6 GB | `make synth` |
| Reset flops | reset only what must be | default build 38,864 of 123,474 registers, 4-lane build 21,916 of 92,043; the earlier RTL held about 83,000 reset flops in the default build, and its 4-lane floorplan about 85,000 tie cells for their set pins | `make synth`, `synth-4lane` |
| Layout of the 4-lane build | routed, no DRC, no negative slack | not routed (missed): the router left 6,541 violations in the second run, 4,699 of them on M4 and 918 V3 cut spacings, almost all at the pins of the MY register files, after 40.9 minutes and 10.5 GB; 24,824 in the first run (22,653 on M4), after 51.0 minutes and 10.5 GB. At global route the second run met setup at WC with 89.0 ps to spare and no TNS, with an overflow of 637 tracks (1,233 in the first) | `make pnr` |
| Layout of the dictionary alone, on the 4-lane die | routed, no DRC, no negative slack | met with the channels between register file pairs widened to ten stripe periods (commit f15523e): every net routed with 0 routing DRC, setup at WC +63.8 ps (TNS 0), hold at BC +2.4 ps; 72,801 cells with taps, 96 macros, 7,089 tie cells, core 278,512 µm² at 12.1% utilization; 15.1 minutes, 2.0 GB. The first run, at seven periods as in the 4-lane build (commit 11b00fa), was not routed: the router left 1,957 violations after four rounds (453 V4 cut spacings, 284 M4 spacings, 417 end-of-line rules on M4 and M5, 64 M4 shorts), nearly all at the pin edges of the register files facing the busiest channels, after 14.2 minutes at 2.0 GB | `make pnr-unit-dict` |
| Layout of the capture unit alone | routed, no DRC, no negative slack | met with a wide, low core for its 16 buffer macros in one row (commit f435d3d): every net routed with 0 routing DRC, setup at WC +429.4 ps (TNS 0), hold at BC +6.5 ps after the hold repair (3,413 hold buffers at global route); 45,797 cells with taps, 16 macros, 148 tie cells, core 138,669 µm² at 41.3% utilization; 3.8 minutes, 0.9 GB. The first run on the square core (commit 5991ade) stopped at macro placement, because the row of 16 macros is wider than that core. Earlier RTL: hold at BC -54.9 ps before the hold repair existed | `make pnr-unit-capture` |
| Layout of the insert engine alone | routed, no DRC, no negative slack | met with a core of 25% utilization and aspect 0.7 for its four pairs of table stacks (commit cf497bd): every net routed with 0 routing DRC, setup at WC +530.3 ps (TNS 0), hold at BC +19.3 ps; 17,211 cells with taps, 16 macros, 114 tie cells, core 29,076 µm² at 26.2% utilization; 3.0 minutes, 0.5 GB. The first run on the square core stopped at macro placement, because the pairs are wider than that core | `make pnr-unit-dict-insert` |
| Layout of the group matchers, deskew and sequencer alone | routed, no DRC, no negative slack | not finished. The group matchers' layout (commit 47ec053) reached global route with 154,346 cells at 57.4% standard cell utilization, setup +215.2 ps and hold +0.05 ps, and was stopped for time during the detailed route, whose first round left 41,881 violations. The deskew and sequencer were not laid out, because the runs above waited most of their time for the machine's shared slot for jobs of 2 to 5 GB. Their synthesis alone on this version's RTL gives the layout estimates of 105,227 cells for the group matchers and 170,606 for the deskew (the RTL of commit 19fd911, unchanged on this branch), and 339,031 for the sequencer before its status register | `make pnr-unit-group`, `pnr-unit-deskew`, `pnr-unit-seq` |
| Equivalence, units alone | complete proof | dictionary with insert engine proved equal to its RTL in 13.8 s at 0.7 GB, insert engine alone in 6.4 s at 0.5 GB and capture in 4.5 s at 0.3 GB, each as the second half of its routed proof below; deskew undecided (earlier RTL) | `make equiv-unit-capture`, `equiv-unit-dict`, `equiv-unit-dict-insert`, `equiv-unit-deskew` |
| Equivalence, 4-lane synthesized netlist | complete proof | all 12 parts proved equal to the RTL with no freedom for X (the top with the blocks as black boxes, and the 11 blocks), in 27.9 minutes with 2 threads on a loaded machine; the longest part is the sequencer, 9.4 minutes at a peak of 3.1 GB over the checker's processes (2.3 GB the largest alone) (commit 73ccb89) | `make equiv` |
| Equivalence, routed netlist | complete proof | 4-lane not yet run. Dictionary alone proved: its routed netlist equal to its synthesized netlist register by register (4,273 registers paired, none left) in 2.6 s at 0.2 GB, and that netlist equal to its RTL in 13.8 s at 0.7 GB with its 96 macros compared at their pins (commit 56906fd). Insert engine alone proved: 3,073 registers paired, none left, in 1.2 s at 0.2 GB, and its netlist equal to its RTL in 6.4 s at 0.5 GB with its 16 macros compared at their pins (commit cf497bd). Capture unit alone proved: 2,552 registers paired, none left, in 1.3 s at 0.2 GB, and its netlist equal to its RTL in 4.5 s at 0.3 GB (commit cabd8f6) | `make equiv-routed`, `equiv-routed-unit-dict`, `equiv-routed-unit-dict-insert`, `equiv-routed-unit-capture` |
| Gate level, synthesized 4-lane netlist | smoke and capture tests pass from unknown values | both passed, the smoke with 12 triggers at latency 18, in 1.3 minutes at 1.7 GB (commit 73ccb89) | `make gls-synth` |
| Gate level, routed 4-lane netlist | smoke and capture tests pass from unknown values | not yet run | `make gls` |
| Formal proofs | complete | complete: deskew FIFO (no kept word lost, doubled or overwritten, a drop exactly at the 17th unread word of a held group) by k-induction of depth 4 on a depth-4 instance; AXI4 write master by k-induction of depth 4, with 32 and with 4 bursts outstanding; APB4 slave and trigger output delay by property-directed reachability; merge stage delays by k-induction of depth 10; 32-bit counter saturation by k-induction of depth 2. Bounded: dictionary relocation, 24 cycles. Every planted fault caught, including a write on overflow, a clear before write and a counter that wraps. The rows were run on their own trees before the last merge, not in one run of the merged tree | `make formal` |
| Mutants | every active row killed | 46 rows; every active row killed, and M011, M012, M015 and M028 proved equivalent without bound; none waived. M004, M006, M007, M014 and M025 left the table because the reset lines they changed are gone, and M055 and M056 were drawn for the merge and the capture buffer | `make mutants-ci` |
| Dictionary placement at 40% occupancy | 99% or more per table | earlier RTL: 205 of 205 placed in the 16, 32 and 64-bit tables, 204 of 205 (99.5%) in the 48-bit table | `make dict-placement` |
| Drain rate, W beats over cycles with WREADY | 90% or more | earlier RTL: 97.84% with 32 bursts outstanding at the peak | `make drain-rate` |
| Latency of every trigger in every test | exactly 18 cycles | 18 cycles, zero spread, in every passing top-level test | `make test` (`dv/top`) |
| Line and branch coverage, unit benches | 90% or more per unit | unit benches alone (90 tests, all passed), after the exclusions of `doc/test_plan.rst`: lines 100% in every unit; branches 100% except capture 57 of 58 (98.3%, the carry into the top part of the cycle count, 2^32 cycles after arm); top level not measured | `make coverage` with `COVERAGE_ARGS` giving `--lists` of the unit benches |
| CI on a clean clone | passes, under 30 minutes on 8 cores and 100 on 2 | passed, 364 checks and 0 failures (lint, elab, both simulators, 44 active mutants), in 39.8 minutes on 8 cores with nothing else running, on a clean clone of the tree before this README (missed: the three top-level Verilator builds took 30 to 32 minutes each, side by side); not measured on 2 cores | `.ci/run` |

## Changes

This version is not a release: the known issues above include wrong aligned data in one lane
after a realign right after a dropped word, the 4-lane layout does not route, and the
equivalence, gate-level and coverage targets have not been run on this version.

Changes since the previous version:

- The deskew FIFO is an 18-entry ring per lane. A group held lost drops the word of a lane's 17th
  unread word and keeps its stored words, where it overwrote its oldest unread word before, and in
  every other state the word is kept for the search that follows. The specification, the model
  and the FIFO proof follow this rule, and the FIFO depth is a parameter for the proof.
- After a single-shot trigger `STATUS.level` reads the level whose completion was the trigger.
- The deskew first-lane UI count adds in an 8-bit low part whose carry reaches the high part a
  cycle later, and the sequencer takes its distance differences in parts one or two cycles ahead.
- Registers that hold wide data or precomputed values take no reset in every unit, and the
  sequencer's loop setup is narrowed to the bits the loop reads. The sequencer's distance fields
  pass as one packed struct per word.
- The insert engine takes its table size and move limit as parameters. The DMA takes its window of
  outstanding bursts as a parameter.
- New tests of 15 to 18 unread words in every group state, an overflow whose next marker needs the
  overflow word, a drop followed by a realign, the largest skew report, a disable in the loss
  cycle, a lane idle past the gap count, the stopped level and the search window, with the
  regression's failing seeds in `dv/top/long_tests.list`.
- The regression mix adds dictionary windows of every length, dense levels and stops in settle,
  and prints counters of what it reached.
- Every synthesis target prints the layout estimate and the flop and tie-cell counts. The layout
  runs on all cores and records its memory and run time, and it stops after the detailed route
  when the router leaves violations. Its RAM macros are placed by `syn/pnr/macro_place.tcl`, in
  back-to-back pairs with their pins toward channels of rows, the dictionary's along the left
  edge, and the register files set off the M5 track grid. Equivalence of the 4-lane netlist is
  proved by parts, and the gate-level wrapper is generated and checked in lint.
- Verilator builds use parallel verilation and build jobs, the runner starts each build's tests
  as soon as the build ends, and the testbench's APB host runs in a class method.
