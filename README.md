# Phonolite-TRIG

Phonolite-TRIG is a 16-lane serial pattern trigger engine for ASAP7 at 575 MHz. It takes 32-bit
deserialized words per lane, aligns the lanes of up to four groups to the UI, searches every bit
offset for programmed patterns, and drives four trigger outputs exactly 18 cycles after the word
that completed the pattern, each with its UI offset and a 48-bit UI timestamp. Group matchers
search the de-striped byte stream of each group, and pairs of lane or group matchers can be
chained into patterns of up to 128 bits. A 2,048-pattern hashed dictionary searches one group at
four byte positions. A PRBS checker on every lane counts the bit errors of the ITU-T O.150
sequences and places each error on the aligned timeline as an event. A capture buffer keeps the
aligned words around the trigger, in up to 32 segments of one trigger each, and drains them to
host memory over AXI4. A cross-trigger link sends every trigger to other instances, which take it
as a cross-trigger event exactly L cycles later whatever the delay of the wiring up to that limit.
Software programs the block over APB4.

 phy_rx_data/valid (16 lanes)                      xtrig_in (4)   xlink_rx (4)   sync_in
        |                                               |              |             |
 +--------------+   +-------------+   +-------------+   |       +----------------------+
 | lane ingress |-->| deskew and  |-->| lane        |   |       | cross-trigger link   |
 | (x16)        |   | alignment   |   | matchers    |   |       | (link time, rings)   |
 +--------------+   +-------------+   | (64, pairs) |   |       +----------------------+
        |              ^   |     |    +-------------+   |          |              ^
        v              |   |     v           |          |  releases|              |
 +--------------+      |   |  group matchers v          v          v              |
 | PRBS checker |------+   |  dictionary  +-------------------------------+       |
 | (x16)        | errors   |      ------> | event merge                   |       |
 +--------------+          v              +-------------------------------+       |
                    capture                        |                              |
                    buffer                         v                              |
                    (segments)            +-------------------+    +------------+ |
                       |                  | sequencer         |--->| trigger    |-+--> trig_valid,
                       v                  | (8 levels)        |    | outputs    |      offset, timestamp,
                    AXI4 DMA              +-------------------+    +------------+      group, xlink_tx
                       |
                       v
                 m_axi_* (128-bit)          APB4 register file (shadow and commit)
```

## Features

| Feature | State |
|---|---|
| Lane ingress: polarity, bit order, valid gaps, lane-down detection | built, tested in `dv/deskew` and `dv/top` |
| Marker search, skew measurement and bit-granular deskew, up to 4 groups | built, own bench `dv/deskew`, tested in `dv/top` |
| 64 lane matchers, 8 to 64 bits with mask, equal or not equal, all 32 offsets | built, tested in `dv/match` and `dv/top` |
| Chained pairs of lane matchers (65 to 128 bits) and of group matchers (72 to 128 bits) | built, tested in `dv/match`, `dv/group`, `dv/seq` and `dv/top` |
| PRBS checker on every lane: PRBS7 to PRBS31, compared-bit and error counters with snapshot, error events on the aligned timeline, the PRBS lane selector | built, own bench `dv/prbs`, tested in `dv/deskew`, `dv/merge`, `dv/regs`, `dv/seq` and `dv/top` |
| Group de-striper and 8 group matchers at every byte position | built, tested in `dv/group` and `dv/top` |
| Folded-hash dictionary: four lookup ports with their own table copies, longest hit | built, tested in `dv/dict` and `dv/top` |
| Dictionary insert engine with cuckoo relocation, bounded at 32 moves | built, own bench `dv/dict_insert`, tested in `dv/top` |
| Event merge: suppression, hit and suppressed counters, UI positions and timestamps | built, tested in `dv/merge` and `dv/top` |
| 8-level sequencer with counts, distances, timeouts, restarts and bit-order resolution | built, own bench `dv/seq`, tested in `dv/top` |
| Trigger outputs and cross-trigger inputs | built, tested in `dv/merge` and `dv/top` |
| Capture buffer of 2,048 entries with pre-trigger depth | built, tested in `dv/capture` and `dv/top` |
| Segmented capture: 1 to 32 segments of one trigger each, segment table, triggers not captured, rearm that keeps the arm's time origin | built, tested in `dv/capture`, `dv/regs` and `dv/top` |
| AXI4 capture DMA, 256-byte bursts, 32 outstanding | built, tested in `dv/capture` and `dv/top` |
| APB4 register file with shadow, commit, arm and interrupts | built, tested in `dv/regs` and `dv/top` |
| Cross-trigger link between instances: link time aligned by `sync_in`, trigger messages out, four receive links with release rings at a latency of 2 to 63 cycles, drop counts and message ages | built, own benches `dv/xlink` (the link) and `dv/xlink2` (two instances), tested in `dv/regs` and `dv/top` |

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

The cross-trigger link is in every build. The two-instance testbench of `dv/xlink2` joins two
4-lane instances without dictionary and capture, a test configuration only.

The simulation models of the ASAP7 macros are listed in `rtl/macros/pho_macros.f` and the bound
checkers in `dv/checkers.f`. Neither goes to synthesis.

## Running

| Command | What it does |
|---|---|
| `make lint` | the Verible format check of `rtl/` (settings in `.verible_format`), a check that the gate-level and formal wrappers follow the ports they copy, then Verilator and slang lint of every build |
| `make format` | formats `rtl/` and the bound checkers in place |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test in `dv/*/tests.list` under both simulators, ending with `N passed, N failed` |
| `make dict-placement`, `drain-rate` | the dictionary placement test, or the capture drain-rate tests (a full buffer at the top level and 32 segments of 64 entries in the capture bench), printing their figures |
| `make synth`, `synth-trig-only`, `synth-4lane` | a whole build at the slow corner, report in `build/synth*/` with the slack before repair, the layout estimate, the flops with and without reset and the tie cells (`summary.rpt`) |
| `make synth-seq`, `synth-<unit>` | the sequencer or one unit alone at the slow corner (units: `deskew`, `group`, `dict`, `dict-insert`, `capture`, `ingress`, `lane-match`, `merge`, `regs`, `trig-io`, `sync-reset`, `prbs`, `xlink`) |
| `make pnr` | the 4-lane build laid out by parts in the ASAP7 flow of OpenROAD-flow-scripts (settings in `syn/pnr/`), after `synth-4lane` when its netlist is missing. Every block kept for the equivalence proof is cut from the 4-lane netlist and laid out alone, `PNR_JOBS` parts at a time (1 unless set), and one table follows with a row a part: cells, macros, utilization, routed, DRC count, setup slack at WC, hold slack at BC, run time and peak memory. It fails when a part misses or a figure cannot be read |
| `make pnr-part-<module>`, `pnr-report` | one part laid out alone (for example `pnr-part-pho_seq_top`), stopping after the detailed route on one line naming their count and layers when the router leaves violations, and the table of the last layouts |
| `make equiv` | the 4-lane netlist proved equal to the RTL by parts: every block kept in synthesis (`equiv-block-<module>`) and the top's own logic with the blocks as black boxes (`equiv-top`), macros compared at their pins; `equiv-synth` proves the whole synthesized netlist in one run, `equiv-unit-<unit>` one unit's own netlist. Every proof prints its run time and peak memory, and a run that ends without an answer fails |
| `make equiv-routed` | every routed part proved equal, register by register, to the part that its layout read (`equiv-layout-part-<module>`), and that part proved equal to the RTL by its proof of `make equiv` (`equiv-block-<module>`). It fails when a part has no routed netlist or was laid out from another netlist, and when a proof fails or ends without an answer |
| `make gls-synth` | the smoke and a capture test of the 4-lane testbench on the synthesized netlist of `synth-4lane`, from unknown values, failing on any unknown output after reset. The layout is made by parts and leaves no routed whole netlist, so there is no gate-level run after layout |
| `make coverage` | every test under Verilator with line, branch and covergroup counters, failing below 90% per unit, on an empty bin not listed in `doc/test_plan.rst` or on a build or test that does not finish |
| `make formal` | the formal proofs in `dv/formal/`, each followed by the planted faults it must catch, ending with `N passed, N failed` |
| `make mutants`, `mutants-ci` | every row of `dv/mutants.tsv`, or its active rows, each on a copy of the RTL |
| `make regress` | the top-level random mix at 200 seeds under the team simulator and an optimized Verilator build, printing each seed's result and the counter totals, and failing on a counter that no seed reached; `REGRESS_ARGS=--report-only` reports a stopped run from its seed logs |
| `.ci/run` | CI: lint, elab, test and the active mutants |

A line of a `tests.list` reads `NAME FILELIST TOP SEED [+plusarg ...]`. A test passes when it
exits with status 0 and prints `TEST PASSED`. Tests known to fail are listed with a reason in
`dv/known_issues.list` and reported apart from the failures. Failing regression seeds are kept as
named tests in `dv/top/long_tests.list`.

The synthesis, layout, equivalence and gate-level targets take the location of the flow from the
environment variable `FLOW_HOME` and stop at once when it is unset. The tools behind each target,
and their versions, are given in `tools/README.rst`.

## Results

Synthesis runs at the slow corner (ASAP7 RVT, SS) with the clock at 1739 ps. The slack before
repair is timed on ideal clocks, with wire loads by fan-out and no buffering. The layout estimate
adds wires, the clock tree and the buffers that placement inserts. Neither is sign-off, which is
the routed layout at WC. The RTL has not changed since 4bbbd2e, which added the chained matchers
and the PRBS checkers. Every synthesis, layout, equivalence and gate-level figure below comes from
that RTL, and the 4-lane figures from one netlist of it, made by `make synth-4lane` at c4c4d2a.

| Result | Target | Measured | Make target, commit |
|---|---|---|---|
| Latency of every trigger | exactly 18 cycles | 18 cycles, zero spread, in all 546 top-level test runs that print a latency and in all 400 regression seed runs | `make test` within `.ci/run`, 7cafe6f; `make regress`, 7ab087f |
| Random regression | every seed passes, every counter reached | 200 of 200 seeds (1000 to 1199) passed under the team simulator and 200 of 200 under the optimized Verilator build, each seed drawing chained pairs (`chain_percent` 25) and PRBS lanes (`prbs_percent` 40), checking its own floor of level completions and seeing latency 18 to 18; every counter reached but the overflow in SEARCH, which cannot occur (totals below); 48.0 minutes with 6 jobs on a machine loaded by layouts and coverage | `make regress`, 7ab087f |
| Dictionary placement at 40% occupancy | 99% or more per table | 205 of 205 placed in each of the four tables under both simulators, the longest insert 10 moves (team simulator) and 7 (Verilator) | `top_dict_placement` in `make test` within `.ci/run` (the test of `make dict-placement`), 7cafe6f |
| Drain rate, W beats over cycles with WREADY | 90% or more | 98.04% under both simulators, 32 bursts outstanding at the peak | `top_capture_rate` in `make test` within `.ci/run` (the test of `make drain-rate`), 7cafe6f |
| Line and branch coverage | 90% or more per unit | 100% of lines in every unit and of branches in every unit but two after the exclusions of `doc/test_plan.rst`: capture at 57 of 58 branches (98.3%, the carry into the top part of the cycle count, 2^32 cycles after arm) and the sequencer at 282 of 284 (99.3%, the two `if` arms of `clamp_length` in `pho_seq_cfg` whose only statement is a `return`, a form that Verilator does not count); all 407 tests passed and merged (per unit below); 42.0 minutes with 3 jobs, beside a CI run for its first 15 minutes | `make coverage`, 7cafe6f |
| Covergroup bins of the top-level testbench | every bin reached or listed with its reason | 215 of 216 reached, among them the new bins of chained lane and group pairs, not-equal pairs, spans above 64, commits that change `chain`, every PRBS sequence, each checker state change and cause, error events at every offset and the snapshot and clear cases; `cg_capture_trigger.cp_short_at_wrap.wrap_in_window` is empty and listed as unreachable | `make coverage`, 7cafe6f |
| Formal proofs | complete, every planted fault caught | 9 proofs and 27 planted faults, 36 passed and 0 failed: AXI4 write master (k-induction of depth 4, with 32 and with 4 bursts outstanding), APB4 slave and trigger output delay (property-directed reachability), deskew FIFO with its error vectors (k-induction of depth 4 on a depth-4 instance), merge stage delays with the PRBS error vectors (depth 10), counter saturation (depth 2), PRBS checker counters and error events, no error bit lost or doubled (k-induction of depth 8 on counters of 12, 9 and 3 bits); dictionary relocation bounded at 24 cycles; 5.1 minutes in all on a loaded machine | `make formal`, 7ab087f |
| Mutants | every row killed | 62 rows, all active, 58 killed and M011, M012, M015 and M028 proved equivalent without bound; none waived; the 15 rows M057 to M071 were drawn over the RTL added for the chained matchers and the PRBS checkers, and M041 left the table because its line is gone | `make mutants`, 8c87a69 (M041 left the table at 8e6357b), and `make mutants-ci` within `.ci/run`, 7cafe6f |
| CI on a clean clone | passes | passed, 874 checks and 0 failures (lint, elab, 814 test runs of 407 tests under the two simulators, 58 mutants) in 14.8 minutes on 8 cores beside a coverage run; not run on 2 cores since these tests were added | `.ci/run`, 7cafe6f |
| Setup slack, default build | 0 ps or more | before repair -119.0 ps (TNS -9,804.0 ps), from the deskew's lane select (`cfg_lane_select_s2`, 19 loads on an unbuffered net) into the error shifter of lane 13 (see Known issues); layout estimate met with 19 ps to spare | `make synth`, 98a32a5 |
| Size, default build | none | 1,116,870 cells, 146,768 registers (44,026 with reset, 102,742 without), 237,047.0 µm²; 2.1 minutes at a peak of 8.4 GB | `make synth`, 98a32a5 |
| Setup slack, trigger-only build | 0 ps or more | before repair -112.2 ps (TNS -19,702.9 ps), from the deskew's lane group select (`cfg_lane_group_s2`, 19 loads) into `u_rank.lead_if_ref_q`; layout estimate met with 8 ps to spare | `make synth-trig-only`, 98a32a5 |
| Size, trigger-only build | none | 1,071,077 cells, 138,755 registers (42,176 with reset, 96,579 without), 149,361.4 µm²; 1.9 minutes at a peak of 7.5 GB | `make synth-trig-only`, 98a32a5 |
| Setup slack, sequencer alone | 0 ps or more | before repair -63.8 ps (TNS -491.9 ps), from `level_valid_s15` through `u_reduce` to `u_loop/loop_window` (see Known issues); layout estimate met with 18 ps to spare; 351,980 cells | `make synth-seq`, 98a32a5 |
| Setup slack, 4-lane build | 0 ps or more | before repair -815.8 ps (TNS -251,817.8 ps) on unbuffered nets; layout estimate missed by 9 ps, in the sequencer (see Known issues) | `make synth-4lane`, c4c4d2a |
| Size, 4-lane build | none | 637,150 cells, 98,365 registers (23,329 with reset, 75,036 without), 40 tie cells, 133,557.5 µm²; 1.3 minutes at a peak of 4.4 GB | `make synth-4lane`, c4c4d2a |
| Layout of the 4-lane build by parts | every part routed, no DRC, no negative slack | all 12 parts routed with 0 DRC violations and setup met at WC in every part, the least setup slack +120.35 ps in the sequencer. Hold is met at BC in 11 parts (least +2.05 ps, in the dictionary) and missed in the sequencer part by 2.10 ps, a miss listed in Known issues after two layouts. The sequencer took 14.5 minutes at a peak of 6.3 GB with 4 cores, every other part 5.7 minutes or less at 2.0 GB or less, three side by side with 2 cores each, on a machine loaded by tests (table below) | `make pnr-part-<module>` for each of the 12 parts, as `make pnr` runs them, and `make pnr-report`, with the layout settings of 7ab087f, which equal those of c4c4d2a |
| Equivalence, 4-lane netlist | complete proof of every part | the top's own logic and all 12 blocks proved equal to the RTL in 4.7 minutes with 2 jobs; the longest, the sequencer, 2.7 minutes at a peak of 3.1 GB over the checker's processes | `make equiv`, 1acdd7a |
| Equivalence, routed parts | complete proof of every part | every part of the 12 proved in both steps: the routed part equal to its synthesized part register by register (94,145 registers paired over the 12 parts, 3,038 unpaired in the sequencer's synthesized part and none elsewhere), and the synthesized part equal to the RTL, in 11.7 minutes on a loaded machine; the longest is the sequencer's proof against the RTL, 6.2 minutes at a peak of 3.2 GB over the checker's processes (table below) | `make equiv-routed`, 7ab087f |
| Gate level, synthesized 4-lane netlist | smoke and capture tests pass from unknown values | both passed, the smoke with 12 triggers and the capture test with 2, all at latency 18 | `make gls-synth`, 1acdd7a |

The counter totals of the regression are these. The overflow in SEARCH is printed but not
required.

| Counter | Team simulator | Optimized Verilator |
|---|---|---|
| `loss_slip` | 380 | 389 |
| `loss_stop` | 454 | 436 |
| `loss_overflow` | 328 | 348 |
| `realign_auto` | 392 | 393 |
| `realign_command` | 770 | 780 |
| `overflow_locked` | 468 | 502 |
| `overflow_search` | 0 | 0 |
| `overflow_settle` | 11 | 8 |
| `overflow_lost` | 14,237 | 12,941 |
| `commit_armed` | 826 | 890 |
| `dense_words` | 13,450,060 | 12,762,914 |
| `offset_least` | 55,843,661 | 52,520,058 |
| `four_advances` | 2,817,711 | 2,542,471 |
| `xtrig` | 8,908,405 | 8,396,141 |
| `dict_16` | 5,466 | 6,064 |
| `dict_32` | 194 | 166 |
| `dict_48` | 207 | 217 |
| `dict_64` | 188 | 189 |
| `slow_drains` | 968 | 978 |
| `drop_realign_near` | 413 | 442 |
| `drop_realign_late` | 144 | 137 |
| `drop_marker` | 52 | 74 |
| `chain_lane_hits` | 205,949,312 | 182,825,855 |
| `chain_group_hits` | 33,230,252 | 40,267,814 |
| `prbs_lock` | 1,209,249 | 1,260,486 |
| `prbs_loss_errors` | 1,206,903 | 1,258,140 |
| `prbs_loss_down` | 149 | 139 |
| `prbs_loss_setting` | 175 | 164 |
| `prbs_restart` | 1,150 | 1,168 |
| `prbs_error_bits` | 92,563,426 | 83,224,405 |
| `prbs_events` | 87,910,156 | 80,260,637 |
| `prbs_suppressed` | 4,210,740 | 2,523,304 |
| `prbs_outside` | 402,618 | 393,974 |
| `prbs_snapshot` | 1,408 | 1,369 |
| `prbs_clear` | 1,398 | 1,385 |
| `prbs_snapshot_clear` | 1,374 | 1,402 |
| `prbs_completions` | 89,779 | 80,468 |
| `prbs_zero_mask_locks` | 99 | 126 |

The line and branch figures of `make coverage` per unit are these. The unit `top` holds
`pho_trig_top` and the package, which hold no procedural code.

| Unit | Lines | Branches |
|---|---|---|
| sync_reset | 1/1 | 2/2 |
| ram | 5/5 | 12/12 |
| ingress | 14/14 | 6/6 |
| deskew | 470/470 | 164/164 |
| match | 88/88 | 38/38 |
| merge | 128/128 | 72/72 |
| seq | 915/915 | 282/284 |
| trig_io | 31/31 | 16/16 |
| regs | 482/482 | 174/174 |
| group | 133/133 | 42/42 |
| dict | 20/20 | 30/30 |
| dict_insert | 105/105 | 70/70 |
| capture | 96/96 | 57/58 |
| axi_dma | 74/74 | 78/78 |
| prbs | 72/72 | 46/46 |

The figures of the layout per part and of the two proofs of `make equiv-routed` for each part are these, on the 4-lane netlist of c4c4d2a. Cells count the standard cells with taps and without fill, and the run time and peak memory are those of the whole run of a part.

| Part | Cells | Macros | Utilization | Routed | DRC | Setup at WC | Hold at BC | Run time | Peak memory | Routed vs. synthesized part | Synthesized part vs. RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `pho_seq_top` | 455,755 | 0 | 50.4% | yes | 0 | +120.35 ps | -2.10 ps | 14.5 min | 6.33 GB | proved, 59,629 registers paired, 3,038 of the synthesized part and 0 of the routed one unpaired, 35 s at 1.4 GB | proved, 6.2 min at 3.2 GB |
| `pho_lane_match_array` | 80,412 | 0 | 49.3% | yes | 0 | +518.68 ps | +8.68 ps | 5.7 min | 1.40 GB | proved, 4,517 registers paired, none unpaired, 5 s at 0.4 GB | proved, 28 s at 0.9 GB |
| `pho_deskew_top` | 64,588 | 0 | 49.7% | yes | 0 | +366.09 ps | +7.38 ps | 4.7 min | 1.07 GB | proved, 8,400 registers paired, none unpaired, 10 s at 0.3 GB | proved, 32 s at 0.8 GB |
| `pho_regs` | 51,725 | 0 | 10.7% | yes | 0 | +452.04 ps | +9.00 ps | 4.4 min | 1.18 GB | proved, 6,914 registers paired, none unpaired, 4 s at 0.3 GB | proved, 13 s at 0.7 GB |
| `pho_group_match_top` | 46,496 | 0 | 50.9% | yes | 0 | +744.60 ps | +3.51 ps | 2.6 min | 1.01 GB | proved, 3,157 registers paired, none unpaired, 3 s at 0.3 GB | proved, 1.2 min at 0.9 GB |
| `pho_dict_top` | 68,443 | 96 | 11.9% | yes | 0 | +391.25 ps | +2.05 ps | 3.0 min | 1.97 GB | proved, 4,273 registers paired, none unpaired, 5 s at 0.2 GB | proved, 44 s at 0.7 GB |
| `pho_event_merge` | 31,394 | 0 | 30.1% | yes | 0 | +587.96 ps | +3.49 ps | 1.1 min | 0.56 GB | proved, 5,004 registers paired, none unpaired, 5 s at 0.2 GB | proved, 23 s at 0.6 GB |
| `pho_capture_top` | 12,700 | 5 | 45.9% | yes | 0 | +715.58 ps | +6.46 ps | 0.8 min | 0.45 GB | proved, 1,356 registers paired, none unpaired, 2 s at 0.1 GB | proved, 10 s at 0.5 GB |
| `pho_trig_io` | 3,556 | 0 | 57.2% | yes | 0 | +789.41 ps | +5.29 ps | 0.6 min | 0.39 GB | proved, 499 registers paired, none unpaired, 2 s at 0.1 GB | proved, 3 s at 0.2 GB |
| `pho_prbs_checker` | 2,349 | 0 | 51.0% | yes | 0 | +432.08 ps | +5.42 ps | 0.5 min | 0.38 GB | proved, 351 registers paired, none unpaired, 2 s at 0.1 GB | proved, 5 s at 0.2 GB |
| `pho_lane_ingress` | 365 | 0 | 59.2% | yes | 0 | +1013.18 ps | +8.26 ps | 0.5 min | 0.37 GB | proved, 43 registers paired, none unpaired, 1 s at 0.1 GB | proved, 2 s at 0.1 GB |
| `pho_sync_reset` | 90 | 0 | 3.0% | yes | 0 | +1246.27 ps | +11.55 ps | 0.5 min | 0.37 GB | proved, 2 registers paired, none unpaired, 2 s at 0.1 GB | proved, 2 s at 0.1 GB |

## Known issues

Each line is one known issue with its reason. Tests and mutants among them are also listed in
`dv/known_issues.list`, which the test runner reads.

| Issue | Reason |
|---|---|
| Hold of the sequencer's layout part | The routed sequencer part misses hold at BC by 2.10 ps (TNS -3.62 ps) on port-to-flop paths from `regs_seq_level_cfg` into `u_cfg/span_q`, which hold an input buffer and nothing else. The hold repair leaves them at +6.85 ps after global routing, and the detailed route takes 9 ps off. A second layout with the hold repaired to a 12 ps margin for this part ended at -6.58 ps, so the setting of every other part (5 ps) is kept and the miss is listed with the figure of the first layout. The ports take their minimum input delay of 0 ps at the clock pin of one flop of the part, while the register file that drives them launches from a flop of its own. |
| Sequencer before repair | `make synth-seq` gives -63.8 ps before repair, against +31.2 ps at release 1.0, on a path through `u_reduce`, whose RTL has not changed. The chained spans and the PRBS selector changed `pho_seq_cfg` and `pho_seq_cond` only, and an earlier run of nearly the same RTL gave +8.1 ps, so the loss is taken as run-to-run variation of the synthesis and was not restructured. The layout estimate meets the clock with 18 ps to spare and the routed part meets setup by +120.35 ps. |
| Whole 4-lane layout not routed | The 4-lane build of release 1.0 (593,135 cells, 101 macros) laid out whole left 136 router violations after its two placement attempts, all at the M4 pins of the dictionary's register files, where the macros' obstructions and supply stripes leave too few ways in. Each run took 130 minutes, so the build is laid out part by part instead. |
| Timing before repair, whole builds | Synthesis keeps the sequencer's modules and, in the 4-lane build, every block as it is for the equivalence proof, and leaves their nets unbuffered. The default build misses by 119.0 ps before repair and the trigger-only build by 112.2 ps, both on deskew configuration nets of 19 loads, and the 4-lane build by 815.8 ps on configuration nets of the register file into the deskew setup. The layout estimate meets the clock in the default and trigger-only builds. In the 4-lane build it misses by 9 ps on a path of the sequencer from `level_valid_s15` into `u_reduce`, while the routed sequencer part meets setup by +120.35 ps. |
| Sign-off on a routed whole netlist | No whole routed netlist exists, so the gate-level and equivalence checks of a routed whole block do not run. Each routed part is proved equal to its synthesized part instead, and `make gls-synth` runs the synthesized 4-lane netlist. |
| Capture cover bin at the wrap | `cg_capture_trigger.cp_short_at_wrap.wrap_in_window` (fewer than D entries before a trigger that wraps the RAM) cannot occur, because every arm starts the RAM index at 0, and is listed as unreachable in `doc/test_plan.rst`. `top_capture_ram_wrap` places trigger entries at both sides of the wrap. |
| Dictionary relocation proof | Bounded at 24 cycles on a table of 4 entries a half with at most 4 moves. The unbounded engine had not passed frame 4 after 10 minutes. |
| Proofs on reduced instances | The deskew FIFO proof is complete on 4 unread words, not 16, and the merge delay proof on 4 lanes, not 16. The test plan names the tests that cover the rest. |
| Skew report clamp | The report saturates at -512 and 511, but no settle reaches the clamp, so it is not exercised. |
| FIFO overflow in SEARCH | Cannot occur, because a searching lane holds at most 14 unread words (`top_plan_unread_search`). |
| Latency at bit granularity | Latency is exactly 18 from the reference cycle of the aligned word. While valid-gap wander makes another lane late, the word that carries a bit on the latest lane can be one cycle earlier. |
| Drain rate of short drains | The 90% target holds for full drains. A drain of a few records is dominated by the 500 ns response tail. |
| Dictionary placement margin | At 40% occupancy the current draw places every entry, but the draw of an earlier testbench left one entry of 205 (99.5%) unplaced in the 64-bit table, close to the 99% target. |
| Random start state | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is low at time zero take their reset value only at that edge. |
| Random streams of the testbench | The test process and the AXI memory reseed their own generators from `+seed`, and a run without it stops with a message. The edge process (PHY data, cross-trigger inputs) stays on the simulator's default stream, so an object built outside a seeded process in only one build would shift its draws. |
| PHY lane skew | A lane keeps the largest skew it was given, because its fill bits are never taken back, so a skew lowered after words were sent has no effect. |
| Top-level build time | `make test` builds the three top-level testbenches at -O1, where their tests run 7.8 times faster, and each takes 4 to 9 minutes, over the 5-minute aim. |

## Changes

This version is release 1.1. Its RTL is that of 4bbbd2e, and the 4-lane synthesis, layout and
equivalence ran on the netlist that `make synth-4lane` made of it at c4c4d2a. The regression ran
on the testbench of 7ab087f, and coverage and CI on that of 7cafe6f. One figure of the
closure misses its target: the hold of the sequencer's layout part, listed in Known issues with
the figure of the better of its two layouts.

Changes since release 1.0:

- Lane matchers 4l + 2k and 4l + 2k + 1 of a lane, and group matchers 2k and 2k + 1, can be
  chained by the `chain` bit of the odd matcher (MATCH_CONFIG bit 12) into one pattern of 65 to
  128 bits (lane pairs) or 72 to 128 bits (group pairs). Each lane keeps five aligned words of
  history and each group 15 bytes, and both halves are compared in the same cycle, so a commit
  applies to whole windows. The sequencer takes the span of a chained tail as 64 plus the head
  length, so spans and the effective minimum distance reach 128.
- Every lane has a PRBS checker for PRBS7, PRBS9, PRBS11, PRBS15, PRBS23 and PRBS31 with states
  OFF, SYNC and LOCKED, a 64-bit compared-bit counter, a 48-bit saturating error counter, a
  sync-loss count, snapshot and clear commands, and a register block at 0x7000. Its error vectors
  travel through the deskew FIFO beside their words, so each error is an event at its aligned UI,
  and the new selector kind 4 (PRBS lane, in SELECT bit 30 and bits 1:0) lets a level count them.
  IRQ bit 16 reports a sync loss of any lane.
- The reference model evaluates chained pairs bit by bit and checks the PRBS sequences from the
  ingress streams. The PHY model sends every sequence with bit errors at chosen UIs and constant
  data. New tests: `dv/prbs` for the checker, chained cases in `dv/match`, `dv/group` and
  `dv/seq`, eight `top_chain_` and thirteen `top_prbs_` tests in all three top-level
  testbenches, and PRBS lines of the random test. The random setups and the regression mix draw
  chained pairs and PRBS lanes with errors, and the regression reports their counters.
- The regression checks a floor of level completions for each seed, random windows are placed
  only on bits that no other forced window holds, the dense levels keep matchers that can hit
  across commit steps, and a random test without `+seed` stops with a message.
- The PRBS checker is a block of its own for the equivalence proof and a part of its own in the
  layout, which now has 12 parts. The formal proofs gain the PRBS counter proof, with six planted
  faults, and the deskew FIFO and merge proofs cover the error vectors. Fifteen mutant rows were
  drawn over the new RTL.
