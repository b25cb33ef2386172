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
| `make pnr` | the 4-lane build laid out by parts in the ASAP7 flow of OpenROAD-flow-scripts (settings in `syn/pnr/`), after `synth-4lane` when its netlist is missing. Every block kept for the equivalence proof is cut from the 4-lane netlist and laid out alone, `PNR_JOBS` parts at a time (1 unless set), and one table follows with a row a part: cells, macros, utilization, routed, DRC count, setup slack at WC, hold slack at BC, run time and peak memory. It fails when a part misses or a figure cannot be read |
| `make pnr-part-<module>`, `pnr-report` | one part laid out alone (for example `pnr-part-pho_seq_top`), stopping after the detailed route on one line naming their count and layers when the router leaves violations, and the table of the last layouts |
| `make equiv` | the 4-lane netlist proved equal to the RTL by parts: every block kept in synthesis (`equiv-block-<module>`) and the top's own logic with the blocks as black boxes (`equiv-top`), macros compared at their pins; `equiv-synth` proves the whole synthesized netlist in one run, `equiv-unit-<unit>` one unit's own netlist. Every proof prints its run time and peak memory, and a run that ends without an answer fails |
| `make equiv-routed` | every routed part proved equal, register by register, to the part that its layout read (`equiv-layout-part-<module>`), and that part proved equal to the RTL by its proof of `make equiv` (`equiv-block-<module>`). It fails when a part has no routed netlist or was laid out from another netlist, and when a proof fails or ends without an answer |
| `make gls-synth` | the smoke and a capture test of the 4-lane testbench on the synthesized netlist of `synth-4lane`, from unknown values, failing on any unknown output after reset. The layout is made by parts and leaves no routed whole netlist, so there is no gate-level run after layout |
| `make coverage` | every test under Verilator with line, branch and covergroup counters, printing lines and branches per unit and every covergroup bin, failing below 90%, on an empty bin not listed in `doc/test_plan.rst` or on a build or test that does not finish; the top-level testbenches build first, one at a time, holding the lock file named by `COVERAGE_LOCK` if it is set; `coverage-report` prints the figures of the last run |
| `make formal` | the formal proofs in `dv/formal/`, each followed by the planted faults it must catch (on copies in `build/formal/`), ending with `N passed, N failed` |
| `make mutants` | every row of `dv/mutants.tsv` on a copy of the RTL |
| `make regress` | the top-level random mix at 200 seeds under the team simulator and an optimized Verilator build, printing each seed's result and the totals of the mix's counters, and failing on a counter that no seed reached; the failing seeds found so far are kept in `dv/top/long_tests.list`. The optimized model builds first, holding the lock file named by `REGRESS_LOCK` if it is set, and `REGRESS_ARGS=--report-only` reports a stopped run from its seed logs |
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
| 4-lane layout | Not routed as one layout, which stays a miss. The best of its three runs (commit 19fd911, 593,135 cells and 101 macros) left 136 router violations at the pin edges of the dictionary's register files, after 130 minutes to the end of the detailed route (see Measured results). The build is therefore laid out by parts (next row) |
| Layout unit by unit | Nine of the eleven parts met every target in `make pnr` (commit 270342e), and two miss. The sequencer is routed with no DRC violation but misses setup at WC by 22.98 ps (TNS -27.95 ps) and hold at BC by 4.37 ps (TNS -124.31 ps). Its worst setup path runs from the input port `merge_seq_events_s8[203]` through six buffers and inverters of fan-out 8, 1, 8, 5, 7 and 9, then 15 cells of `u_cond` with one net of 14 loads, and then 13 hold buffers (375 ps) to `u_cond/cond_entry_cond_s9[170]`, 34 cells in all. The hold buffers are there because every input is held for 0 ps at its port while the flops are clocked about 350 ps later through a tree of 59,473 sinks, so the shortest input paths into the same endpoints need that delay. Its worst hold path is one inverter from `u_entry/entry_top_fresh_count_s12[471]` to `fresh_count_s13[471]`, whose capture clock arrives 20 ps after the launch clock. The dictionary is routed with no DRC violation and meets setup at WC with 102.46 ps to spare, but misses hold at BC by 4.27 ps, from a write register of a lookup table (`write_entry_q[4]` of table 0, port 0) through one inverter to the write data pin of a register file of port 3 (`wdata_in[4]`), whose library hold time is 50 ps. The hold repair at global route left the part a worst hold slack of 0.04 ps, and the extracted wires of the final report took the rest. Every part is timed alone, with a fifth of the period outside each port, so the paths between parts are not timed together |
| Timing before repair, whole builds | The 4-lane build misses by 996.8 ps before repair, on configuration nets of 124 and 137 loads driven by single inverters, from the register file (`regs_deskew_group_cfg`) into the deskew setup (`cfg_group_reach_one`), 17 cells deep. All 500 worst endpoints are in that setup. Synthesis leaves them unbuffered because this build keeps the units as blocks for the equivalence proof. The trigger-only build, not synthesized again on this version, missed by 88.4 ps in the sequencer loop, through an inverter that drives 27 loads. The default build misses by 188.1 ps before repair, in the deskew unit, from the check flag of a group (`u_group_ctrl.check_q`) to an entry of a lane FIFO (`u_fifo.storage_q`), 17 cells deep through nets of 43, 38, 33 and 32 loads, and all 500 worst endpoints are in the deskew unit. The deskew unit synthesized alone meets the clock with 14.8 ps to spare. The layout estimate meets the clock in all three (see Measured results). |
| Equivalence of the 4-lane netlist | Every routed part is proved equal to the part that its layout read, register by register, and that part equal to the RTL. The sequencer's floorplan removes 3,038 registers that nothing reads, stages behind the kept module borders whose outputs the 4-lane build leaves open, so 3,038 registers of its synthesized part are unpaired, and the proof passes because no compared point depends on them. `make equiv-routed` passed on commit 270342e. The top's own logic holds only the instances of the blocks, and its proof with the blocks as black boxes (`equiv-top`) was not run again. The whole synthesized netlist in one run (`equiv-synth`) ran out of its one-hour budget on an earlier netlist and has not been run since. The deskew unit alone (`equiv-unit-deskew`, 16 lanes) was proved on this version in 2.3 minutes |
| Gate-level simulation | `make gls-synth` passed on the synthesized 4-lane netlist. The layout is made by parts, so no routed whole netlist exists and there is no gate-level run after layout. The routed parts are covered by their equivalence proofs (`make equiv-routed`). The target runs two tests of the top without timing |
| Capture cover bin at the wrap | The cover point `cg_capture_trigger.cp_short_at_wrap` counts entry positions from every entry written since reset, not the RAM index, which every arm and rearm starts at 0. Its bin `first_after_wrap` was therefore reached by triggers at RAM index 2,015 (`top_capture_wrap`), and `wrap_in_window` (a capture with fewer than D entries before its trigger that wraps the RAM) cannot occur and is listed as unreachable in `doc/test_plan.rst`. Trigger entries at RAM indices 2,047 and 0 are placed by `top_capture_ram_wrap`, whose data is not in the coverage figures, which were measured before it was added (commit 6f00fb9). |
| Regression | `make regress` ran once on commit 0a7c99b, in two parts so that the optimized Verilator model could build alone under a lock. The team simulator ran all 200 seeds, and the Verilator part was stopped after 97 seeds for lack of time (see Measured results). Seed 1071 failed under the team simulator because the model was wrong. A lane overflowed in the last settle cycle (t_end) while another lane was stopped, and the design took the first lane's skew of that t_end as its lead, so the timestamps of the following search were 392 UI below the model's. The specification updates the skew report at each t_end whether the attempt passed or failed, and the model now measures the skews at t_end also when an overflow ends the attempt there. The specification does not name this case, and the test plan's row of the skew clamp notes it. With the fixed model `top_regress_1071` passes under the team simulator, and it has not been run under Verilator, which needs a new optimized build. Seed 1078 failed under Verilator with a trigger of output 0 at edge 74152 that the model did not expect (`top_regress_1078`, listed in `dv/known_issues.list`). Its event falls in the first LOCKED cycle of a group that was held lost and then realigned. The seed fails the same way under the `make test` build of Verilator. A trace of the event merge shows that the completion at offset 17 of that first word comes from no lane, group or dictionary hit of group 0, and that the group's base UI, which had reached 59,136 while the group settled, stepped back by one UI to 59,135 with the first word after the relock. The specification lets a position step back at a relock and takes the negative distance as a very large unsigned one. A distance or timeout of the sequencer across that step is therefore the likely place, but the cause has not been traced and it is not known whether the design or the model is wrong. The same seed passed under the team simulator, whose random draws differ. Seeds 1000 and 1008, which failed under Verilator on an earlier mix, pass under the optimized Verilator build with their named lines, and `top_regress_drop_3004` passes under the team simulator with the fixed model. Every counter was reached under both simulators except the overflow in SEARCH, which cannot occur. |
| Dictionary relocation proof | Bounded, not complete: 24 cycles from reset on a table of 4 entries a half with at most 4 moves, with commands to one table. The unbounded engine had not passed frame 4 after 10 minutes. |
| Proofs on reduced instances | The deskew FIFO proof is complete (k-induction of depth 4) on an instance of 4 unread words with pops of up to 3 words, not on the design's 16 unread words. The merge delay proof is complete (k-induction of depth 10) on 4 lanes, not 16. Mutant equivalence of the sequencer is bounded at 14 cycles from reset, and the unbounded check of the whole register file had not finished after 25 minutes. The test plan lists each with the tests that cover the rest. |
| Top-level testbench build time at -O1 | At -O0 `tb_top` builds in 3.1 minutes alone on 2 cores, and the three took 5.4, 4.8 and 3.3 minutes side by side in CI on 2 cores, but `make test` builds the three at -O1, because their tests then run 7.8 times faster and CI ends sooner. At -O1 they took 5.9 to 9.3 minutes side by side in CI, on 8 cores and on 2, over the 5-minute aim. |
| Skew report saturation | The report saturates at -512 and 511, but 511 is the largest skew a settle can measure without an overflow, and -512 cannot occur because the lane that falls behind becomes the reference lane, so the clamp itself is never exercised (`top_plan_skew_extreme` reads 511). The skews are also measured when an overflow ends a settle at t_end (seed 1071), and whether the clamp can be reached that way has not been checked. |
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
at WC. The sequencer's modules keep their borders in every build. The default and 4-lane builds,
the sequencer and every unit were measured on commit 19fd911, the trigger-only build on the tree
before the last sequencer status register and the FIFO depth parameter were merged, and figures
marked "earlier RTL" come from before this version's changes.

The 4-lane build is past 40,000 cells and does not route whole, so it is laid out by parts. The
parts are the eleven blocks that `synth-4lane` keeps for the equivalence proof (`EQ_BLOCKS` in
`syn/units.mk`), each cut from the 4-lane netlist as `make equiv` cuts it, so every part has the
size it has in the 4-lane build. Every part is laid out from the configuration in
`syn/pnr/config.mk` and the constraints in `syn/pnr/pho_trig.sdc`: the clock on `clk` at 1739 ps,
and on every other port an input or output delay of 0 ps (minimum) and 348 ps (maximum, a fifth of
the period). The reset synchronizer's `rst_n` is cut as an asynchronous input, and every other part
times its synchronized `rst_n` for recovery and removal. A part's own floorplan settings are given
only where its size or macros need them: the register file and the event merge have cores sized by
their ports, the dictionary keeps the die of the whole build with its register files placed by
`syn/pnr/macro_place.tcl`, and the reset synchronizer has a fixed core. The capture buffer's macros
are placed by the flow's macro placer. The top module of the 4-lane netlist holds only the
instances of the blocks, with four instances of the lane ingress.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Setup slack, sequencer alone | 0 ps or more | +17.5 ps before repair (TNS 0), worst path `u_next/next_loop_fresh_exact_s14[128]` through `u_reduce` to `u_loop/loop_window[9]`, 27 cells deep, with an inverter of 42 loads at its start and a buffer of 42 loads in `u_reduce`; layout estimate met with 65 ps to spare (commit 19fd911) | `make synth-seq` |
| Size, sequencer alone | none | 338,781 cells, 55,828 registers (7,175 with reset, 48,653 without), 1 tie cell, 46,306.8 µm²; 1.9 minutes and 3.1 GB (commit 19fd911) | `make synth-seq` |
| Setup slack, units alone | 0 ps or more | before repair, all with TNS 0: deskew +14.8 ps, group matchers +55.5 ps, dictionary with insert engine +28.0 ps, insert engine alone +187.6 ps, capture and DMA +124.8 ps. The layout estimate meets the clock in every unit, with 58, 155, 33, 16 and 230 ps to spare. The worst deskew path runs from `cfg_lane_group_s2[5]` (21 loads) through a carry chain of 10 full adders into `u_rank.lead_if_ref_q[32]`, 21 cells deep (commit 19fd911) | `make synth-deskew`, `synth-group`, `synth-dict`, `synth-dict-insert`, `synth-capture` |
| Size, units alone | none | deskew 170,606 cells, 18,628 registers (6,480 with reset, 12,148 without), 1 tie cell, 23,042.8 µm², 2.8 minutes at 1.3 GB; group matchers 105,227 cells, 4,853 registers (1,177 with reset), 1 tie cell, 14,042.0 µm², 24 s at 0.8 GB; dictionary with insert engine 20,858 cells, 4,273 registers (226 with reset), 2 tie cells, 30,633.1 µm², 7 s at 0.3 GB; insert engine alone 10,402 cells, 3,073 registers (81 with reset), 2 tie cells, 7,171.7 µm², 3 s at 0.2 GB; capture and DMA 8,702 cells, 2,552 registers (501 with reset), 2 tie cells, 54,985.3 µm², 2 s at 0.1 GB (commit 19fd911) | `make synth-deskew`, `synth-group`, `synth-dict`, `synth-dict-insert`, `synth-capture` |
| Setup slack, 4-lane build | 0 ps or more | before repair -996.8 ps (TNS -436,249.0 ps), missed on two unbuffered configuration nets (see Known issues); layout estimate met with 11 ps to spare (commit 19fd911) | `make synth-4lane` |
| Size, 4-lane build | none | 593,135 cells, 92,090 registers (21,947 with reset, 70,143 without), 30 tie cells, 127,364.8 µm²; 4.4 minutes and 3.4 GB (commit 19fd911) | `make synth-4lane` |
| Setup slack, trigger-only build | 0 ps or more | before repair -88.4 ps (TNS -7,362.6 ps), missed in the sequencer loop; layout estimate met with 44 ps to spare | `make synth-trig-only` |
| Size, trigger-only build | none | 950,835 cells, 115,454 registers (37,010 with reset, 78,444 without), 2 tie cells, 132,150.2 µm²; 15.2 minutes and 7.0 GB | `make synth-trig-only` |
| Setup slack, default build | 0 ps or more | before repair -188.1 ps (TNS -156,620.9 ps), missed in the deskew unit (`u_deskew.g_group[3].u_group_ctrl.check_q` to `u_deskew.g_lane[4].u_fifo.storage_q[7][15]`, see Known issues); layout estimate met with 6 ps to spare (commit 19fd911) | `make synth` |
| Size, default build | none | 997,153 cells, 123,614 registers (38,940 with reset, 84,674 without), 2 tie cells, 219,737.5 µm²; 5.9 minutes and 6.8 GB (commit 19fd911) | `make synth` |
| Reset flops | reset only what must be | default build 38,940 of 123,614 registers, 4-lane build 21,947 of 92,090 (commit 19fd911); the earlier RTL held about 83,000 reset flops in the default build, and its 4-lane floorplan about 85,000 tie cells for their set pins | `make synth`, `synth-4lane` |
| Layout of the 4-lane build in one piece | routed, no DRC, no negative slack | not routed (missed). Best run on commit 19fd911: the router left 136 violations, 134 of them at the pin edges of MY register files, after 129.7 minutes to the end of the detailed route at a peak of 9.8 GB, with 801,154 cells and 101 macros at 49.7% utilization; at global route it met setup at WC with 94.2 ps to spare and hold with 1.6 ps | `make pnr` before the layout by parts |
| Layout of the 4-lane build by parts | every part routed, no DRC, no negative slack | missed: 9 of 11 parts met every target. Every part routed with 0 DRC violations. The sequencer misses setup at WC by 22.98 ps and hold at BC by 4.37 ps, and the dictionary misses hold at BC by 4.27 ps (see Known issues). The sequencer took 84.3 minutes at a peak of 6.1 GB, every other part 14 minutes or less at 2.0 GB or less, two parts side by side with 2 cores each on a loaded machine (table below, commit 270342e) | `make pnr` |
| Equivalence, units alone | complete proof | dictionary with insert engine proved equal to its RTL in 13.8 s at 0.7 GB, insert engine alone in 6.4 s at 0.5 GB and capture in 4.5 s at 0.3 GB; deskew (16 lanes) proved equal to its RTL with no freedom for X in 2.3 minutes at a peak of 3.0 GB over the checker's processes (2.7 GB the largest alone), with 2 threads (commit 19fd911), where on earlier RTL it had stopped undecided after 14 minutes on a loaded machine | `make equiv-unit-capture`, `equiv-unit-dict`, `equiv-unit-dict-insert`, `equiv-unit-deskew` |
| Equivalence, 4-lane synthesized netlist | complete proof | all 12 parts proved equal to the RTL with no freedom for X (the top with the blocks as black boxes, and the 11 blocks), in 29.7 minutes with 2 threads on a loaded machine; the longest part is the sequencer, 15.4 minutes at a peak of 3.1 GB over the checker's processes (2.3 GB the largest alone), then the group matchers in 4.5 minutes and the deskew unit in 2.2 minutes (commit 19fd911) | `make equiv` |
| Equivalence, routed parts | complete proof of every part | every part of the 11 proved in both steps: the routed part equal to its synthesized part register by register (88,923 registers paired over the 11 parts, 3,038 unpaired in the sequencer's synthesized part and none elsewhere), and the synthesized part equal to the RTL, in 6.8 minutes; the longest is the sequencer's proof against the RTL, 3.7 minutes at a peak of 3.0 GB over the checker's processes (table above, commit 270342e) | `make equiv-routed` |
| Gate level, synthesized 4-lane netlist | smoke and capture tests pass from unknown values | both passed, the smoke with 12 triggers and the capture test with 2, all at latency 18 (commit 62f8d1c) | `make gls-synth` |
| Formal proofs | complete | complete: deskew FIFO (no kept word lost, doubled or overwritten, a drop exactly at the 17th unread word of a held group) by k-induction of depth 4 on a depth-4 instance; AXI4 write master by k-induction of depth 4, with 32 and with 4 bursts outstanding; APB4 slave and trigger output delay by property-directed reachability; merge stage delays by k-induction of depth 10; 32-bit counter saturation by k-induction of depth 2. Bounded: dictionary relocation, 24 cycles. Every planted fault caught, including a write on overflow, a clear before write and a counter that wraps. The rows were run on their own trees before the last merge, not in one run of the merged tree | `make formal` |
| Mutants | every active row killed | 46 rows; every active row killed, and M011, M012, M015 and M028 proved equivalent without bound; none waived. M004, M006, M007, M014 and M025 left the table because the reset lines they changed are gone, and M055 and M056 were drawn for the merge and the capture buffer | `make mutants-ci` |
| Dictionary placement at 40% occupancy | 99% or more per table | earlier RTL: 205 of 205 placed in the 16, 32 and 64-bit tables, 204 of 205 (99.5%) in the 48-bit table | `make dict-placement` |
| Drain rate, W beats over cycles with WREADY | 90% or more | earlier RTL: 97.84% with 32 bursts outstanding at the peak | `make drain-rate` |
| Latency of every trigger in every test | exactly 18 cycles | 18 cycles, zero spread, in every passing top-level test | `make test` (`dv/top`) |
| Line and branch coverage | 90% or more per unit | 100% of lines and branches in every unit after the exclusions of `doc/test_plan.rst`, except capture at 57 of 58 branches (98.3%, the carry into the top part of the cycle count, 2^32 cycles after arm); 173 tests of the three top-level testbenches and the unit benches, all passed, in 15.9 minutes with the top-level builds kept; `pho_trig_top` and the package hold no procedural code, so nothing there is counted (figures per unit below, commit 6f00fb9) | `make coverage` |
| Covergroup bins of the top-level testbench | every bin reached or listed with its reason | 124 of 125 reached; `cg_capture_trigger.cp_short_at_wrap.wrap_in_window` is empty and listed as unreachable in the RTL (commit 6f00fb9) | `make coverage` |
| Coverage build of the top-level testbenches | none | 11.8 minutes for the default build, 5.9 for the 4-lane and 8.4 for the trigger-only, one after another with 6 jobs; the trigger-only build peaked at 4.2 GB over its processes, and no process of the three builds passed 1.2 GB (sources of commit 6f00fb9) | `make coverage` |
| Build time, top-level Verilator testbenches | none | before the tests became class methods: 30 to 32 minutes each on 8 cores, three side by side, and 23.5 (`tb_top`) and 20.5 minutes (`tb_top_lanes4`) side by side on 2 cores. Commit 19fd911 at -O0: `tb_top` alone in 3.1 minutes on 2 cores, its largest process at 1.2 GB, and in CI on 2 cores, one build job each, `tb_top` in 5.4, `tb_top_trig_only` in 4.8 and `tb_top_lanes4` in 3.3 minutes. At -O1 `tb_top` took 9.4 minutes of processor time (13.8 minutes on six cores shared with other jobs) and 3.1 GB over its processes with two build jobs; in `.ci/run` at -O1, side by side with the unit benches, `tb_top` took 9.3 minutes, `tb_top_trig_only` 9.2 and `tb_top_lanes4` 5.9 on 8 cores (commit a688046), and 9.2, 8.8 and 5.9 on 2 cores (commit 6a61fb2) | `make test`, `.ci/run` |
| Run time of the `tb_top` tests under Verilator | none | commit 19fd911, 75 tests, two at a time on 2 cores of their own: 20.2 minutes at -O0 and 2.6 minutes at -O1, where the tests together ran 7.8 times faster. With the build, `tb_top` at -O0 took 23.4 minutes, and at -O1 at most 12.0, its build's processor time added to the tests | `make test` (`dv/top`) |
| CI on a clean clone | passes, under 30 minutes on 8 cores and 60 on 2 | passed, 394 checks and 0 failures (lint, elab, 348 test runs under the two simulators, 44 active mutants): 15.6 minutes on 8 cores with nothing else running (commit a688046, `make test` ended after 14.0 minutes), and 50.4 minutes on 2 cores (`taskset -c 0,1`, so that nproc gives 2) while other jobs ran on the other six cores (commit 6a61fb2, the same tests, `make test` ended after 47.5 minutes); peak 6.0 GB in its largest process. Before the testbench restructure it took 39.8 minutes on 8 cores and 75.2 on 2 | `.ci/run` |
| Random regression, team simulator | every seed passes, every counter reached | 199 of 200 seeds passed (1000 to 1199), seed 1071 failed on a model error fixed since; every counter reached (see below); 118.7 minutes with 3 jobs on a loaded machine (commit 0a7c99b) | `make regress` |
| Random regression, optimized Verilator build | every seed passes, every counter reached | stopped after 97 of 200 seeds (1000 to 1095 and 1097), 96 passed and seed 1078 failed (see Known issues); every counter reached (see below); 75.8 minutes with 3 jobs on a loaded machine (commit 0a7c99b) | `make regress` |
| Optimized Verilator build of the top-level testbench | none | 16.0 minutes with 3 build jobs, a peak of 3.3 GB over its processes and 1.2 GB in the largest compile; the testbench class, which the compiler wrapper leaves at -O2, took about 13 minutes alone (commit 0a7c99b) | `make regress` |

The figures of `make pnr` per part and of the two proofs of `make equiv-routed` for each part are these, all on commit 270342e. Cells count the standard cells with taps and without fill, and the run time and peak memory are those of the whole run of a part.

| Part | Cells | Macros | Utilization | Routed | DRC | Setup at WC | Hold at BC | Run time | Peak memory | Routed vs. synthesized part | Synthesized part vs. RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `pho_seq_top` | 488,738 | 0 | 54.1% | yes | 0 | -22.98 ps | -4.37 ps | 84.3 min | 6.10 GB | proved, 59,473 registers paired, 3,038 of the synthesized part and 0 of the routed one unpaired, 12 s at 1.4 GB | proved, 3.7 min at 3.0 GB |
| `pho_lane_match_array` | 94,124 | 0 | 58.0% | yes | 0 | +120.59 ps | +7.99 ps | 13.8 min | 1.42 GB | proved, 3,585 registers paired, none unpaired, 2 s at 0.3 GB | proved, 23 s at 0.8 GB |
| `pho_deskew_top` | 58,186 | 0 | 53.1% | yes | 0 | +88.38 ps | +6.36 ps | 7.4 min | 0.93 GB | proved, 5,968 registers paired, none unpaired, 3 s at 0.3 GB | proved, 32 s at 0.8 GB |
| `pho_regs` | 57,209 | 0 | 12.0% | yes | 0 | +180.42 ps | +14.18 ps | 9.3 min | 1.20 GB | proved, 6,739 registers paired, none unpaired, 2 s at 0.3 GB | proved, 14 s at 0.7 GB |
| `pho_group_match_top` | 45,829 | 0 | 59.0% | yes | 0 | +480.41 ps | +10.92 ps | 4.6 min | 0.83 GB | proved, 2,637 registers paired, none unpaired, 1 s at 0.3 GB | proved, 48 s at 1.1 GB |
| `pho_dict_top` | 72,409 | 96 | 12.1% | yes | 0 | +102.46 ps | -4.27 ps | 12.4 min | 1.97 GB | proved, 4,273 registers paired, none unpaired, 2 s at 0.2 GB | proved, 16 s at 0.7 GB |
| `pho_event_merge` | 36,416 | 0 | 37.3% | yes | 0 | +303.99 ps | +4.87 ps | 5.9 min | 0.56 GB | proved, 4,348 registers paired, none unpaired, 1 s at 0.2 GB | proved, 11 s at 0.6 GB |
| `pho_capture_top` | 15,252 | 5 | 46.5% | yes | 0 | +544.55 ps | +5.68 ps | 3.5 min | 0.45 GB | proved, 1,356 registers paired, none unpaired, 1 s at 0.1 GB | proved, 4 s at 0.5 GB |
| `pho_trig_io` | 4,643 | 0 | 67.8% | yes | 0 | +796.64 ps | +10.39 ps | 1.1 min | 0.39 GB | proved, 499 registers paired, none unpaired, 1 s at 0.1 GB | proved, 1 s at 0.2 GB |
| `pho_lane_ingress` | 402 | 0 | 63.4% | yes | 0 | +1026.21 ps | +11.67 ps | 2.5 min | 0.37 GB | proved, 43 registers paired, none unpaired, under 1 s at 0.1 GB | proved, 1 s at 0.1 GB |
| `pho_sync_reset` | 90 | 0 | 3.0% | yes | 0 | +1224.59 ps | +11.55 ps | 5.3 min | 0.37 GB | proved, 2 registers paired, none unpaired, under 1 s at 0.1 GB | proved, under 1 s at 0.1 GB |

The line and branch figures of `make coverage` per unit, measured on commit 6f00fb9 with every test
of `dv/*/tests.list` (default, 4-lane and trigger-only top-level testbenches and the unit benches), are
these. The unit `top` holds `pho_trig_top` and the package.

| Unit | Lines | Branches |
|---|---|---|
| sync_reset | 1/1 | 2/2 |
| ram | 5/5 | 12/12 |
| ingress | 14/14 | 6/6 |
| deskew | 468/468 | 162/162 |
| match | 64/64 | 24/24 |
| merge | 122/122 | 58/58 |
| seq | 891/891 | 272/272 |
| trig_io | 31/31 | 16/16 |
| regs | 427/427 | 158/158 |
| group | 111/111 | 34/34 |
| dict | 20/20 | 30/30 |
| dict_insert | 105/105 | 70/70 |
| capture | 96/96 | 57/58 (98.3%) |
| axi_dma | 74/74 | 78/78 |
| top | none to count | none to count |

The counter totals of the `make regress` run in the table above are these, over the seeds that printed them (200 under the team simulator with the failed seed 1071, and 96 under Verilator, where seed 1078 stopped at its first error). The overflow in SEARCH is printed but not required.

| Counter | Team simulator | Optimized Verilator |
|---|---|---|
| `loss_slip` | 424 | 208 |
| `loss_stop` | 406 | 190 |
| `loss_overflow` | 330 | 174 |
| `realign_auto` | 423 | 236 |
| `realign_command` | 737 | 336 |
| `overflow_locked` | 567 | 285 |
| `overflow_search` | 0 | 0 |
| `overflow_settle` | 28 | 6 |
| `overflow_lost` | 12,432 | 6,255 |
| `commit_armed` | 800 | 393 |
| `dense_words` | 10,413,441 | 4,562,959 |
| `offset_least` | 43,382,249 | 18,697,638 |
| `four_advances` | 2,284,254 | 845,564 |
| `xtrig` | 6,473,446 | 2,871,102 |
| `dict_16` | 4,538 | 1,903 |
| `dict_32` | 197 | 97 |
| `dict_48` | 226 | 70 |
| `dict_64` | 199 | 75 |
| `slow_drains` | 696 | 278 |
| `drop_realign_near` | 406 | 201 |
| `drop_realign_late` | 135 | 50 |
| `drop_marker` | 66 | 32 |

## Changes

This version is not a release. The 4-lane layout does not route whole, the layout unit by unit
is incomplete, so no routed 4-lane netlist has been proved or simulated, and one regression seed
under Verilator ends with a trigger that the model does not expect, whose cause is not yet known.

Changes since the previous version:

- The deskew FIFO is an 18-entry ring per lane. A group held lost drops the word of a lane's 17th
  unread word and keeps its stored words, where it overwrote its oldest unread word before, and in
  every other state the word is kept for the search that follows. The specification, the model
  and the FIFO proof follow this rule, and the FIFO depth is a parameter for the proof.
- After a single-shot trigger `STATUS.level` reads the level whose completion was the trigger.
- A marker hit counts only when the lane kept its hit word and the three valid words before it.
  After a group held lost drops words, a realign that follows skips a marker in or next to a
  dropped word and locks on a later one, so every aligned word stays in order. The deskew unit
  keeps a drop history of three words a lane, and the specification, the model, the deskew bench
  and the top-level tests (`top_drop_realign_0` to `top_drop_realign_3`) follow this rule.
- While the sequencer is disarmed, `STATUS.level` reads 0, whatever state the disarm came from.
- The top-level testbench keeps its tests, stimulus and checks as methods of one class, which
  Verilator builds without inlining them at every call site.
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
- The regression takes a fourth knob set with more drops, held groups and stops in settle, builds
  its optimized Verilator model under an optional lock, and prints each simulator's totals and its
  wall time. The alignment model measures the skews at t_end also when a lane overflows there.
- Every synthesis target prints the layout estimate and the flop and tie-cell counts. The layout
  runs on all cores and records its memory and run time, and it stops after the detailed route
  when the router leaves violations. Its RAM macros are placed by `syn/pnr/macro_place.tcl`, in
  back-to-back pairs with their pins toward channels of rows, the dictionary's along the left
  edge, and every register file placed with the nearest M5 track outside its pin edge. A unit laid
  out alone gets its own core shape and channels where its macros need them. Equivalence of the
  4-lane netlist is proved by parts, and a routed netlist is proved equal, register by register, to
  the netlist that the layout read. The gate-level wrapper is generated and checked in lint.
- The equivalence targets are named after the step (`make equiv` and the targets beside it).
- A new test, `top_capture_ram_wrap`, places trigger entries at both sides of the capture RAM's wrap.
- `make coverage` has run to its end with the top-level testbenches. A unit whose files hold only
  instances and continuous assignments is reported with nothing to count, and the one cover bin that
  the RTL cannot reach is listed with its reason in the test plan.
- Verilator builds use parallel verilation and build jobs, the runner starts each build's tests
  as soon as the build ends, and the three top-level testbenches build at -O1, where their tests
  run several times faster. CI runs lint and elab with a job per core, and the mutants with as
  many jobs as it has cores.
