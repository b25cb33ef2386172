# Phonolite-TRIG

Phonolite-TRIG is a 16-lane serial pattern trigger engine for ASAP7 at 575 MHz. It takes 32-bit
deserialized words per lane, aligns the lanes of up to four groups to the UI, searches every bit
offset for programmed patterns, and drives four trigger outputs exactly 18 cycles after the edge
at which the pattern's last bit has been sampled on every lane of its group, each with its UI
offset and a 48-bit UI timestamp. Each group delivers its aligned stream bit by bit, up to its
frontier, so valid gaps that leave one lane late do not delay the events whose bits have arrived. Group matchers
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
| Marker search, skew measurement and bit-granular deskew, up to 4 groups, each delivering its aligned stream up to the frontier of bits sampled on all its lanes | built, own bench `dv/deskew`, tested in `dv/top` |
| 64 lane matchers, 8 to 64 bits with mask, equal or not equal, ending at every bit | built, tested in `dv/match` and `dv/top` |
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
| `make pnr` | the 4-lane build laid out by parts in the ASAP7 flow of OpenROAD-flow-scripts (settings in `syn/pnr/`), after `synth-4lane` when its netlist is missing. Every block kept for the equivalence proof is cut from the 4-lane netlist and laid out alone, `PNR_JOBS` parts at a time (1 unless set), and one table follows with a row a part: cells, macros, utilization, routed, DRC count, worst setup and hold slack at the slow corner (WC) and at the fast corner (BC), run time and peak memory. It fails when a part misses, has a negative slack in any of the four checks, or a figure cannot be read |
| `make pnr-part-<module>`, `pnr-report` | one part laid out alone (for example `pnr-part-pho_seq_top`), after a check that the block's own ports listed for each part in `syn/pnr/config.mk` match the connections of the top, stopping after the detailed route on one line naming their count and layers when the router leaves violations, and the table of the last layouts |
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
the routed layout at WC and BC. The 4-lane synthesis, layout, equivalence and gate-level figures
come from one `make synth-4lane` netlist of the RTL of dc7d68e, which delivers each group's aligned
stream up to its frontier. The tests ran on the RTL of dc7d68e and the testbench of dc8853e
unless a row names another commit. The units that changed for the frontier were synthesized alone
on their final RTL (table below).

| Result | Target | Measured | Make target, commit |
|---|---|---|---|
| Latency of every trigger | exactly 18 cycles | 18 cycles with zero spread, counted from the latest sampling edge of each trigger's last bit over the lanes of its group, in all 734 test runs with triggers that print a latency (three builds, both simulators). `top_latency_wander_gap`, `top_latency_wander_random`, `top_latency_relock_wander`, `top_restart_next_cycle`, `top_capture_trigger_beyond` and the directed frontier tests (`top_frontier_commit`, `top_frontier_arm`, `top_frontier_below_start`, `top_partial_realign`, `top_partial_disable`, `top_partial_loss`, `top_dict_reenable_order`) check every pulse against the PHY's sampling edges | `make test` in `.ci/run`, dc8853e |
| Latency of the cross-trigger link | exactly L, zero spread | L in every looped and two-instance message, spread 0 in all 28 runs that print it (L = 2, 8, 14, 15, 16, 23, 24, 25, 62 and 63) | `make test`, 8b621f7 |
| Random regression | every seed passes, every counter reached | 200 of 200 seeds (1000 to 1199) passed under the team simulator and 200 of 200 under the optimized Verilator build, each at latency 18 to 18, each seed drawing chained pairs, PRBS lanes, segmented captures (`segment_percent` 50) and the looped cross-trigger link (`xlink_percent` 60), with frontiers inside words in the wander of its skewed groups; every counter reached but the overflow in SEARCH, which cannot occur (totals below). The run took 130 minutes with 4 jobs on a machine loaded by coverage, the clean-clone CI run and test runs | `make regress REGRESS_JOBS=4`, e7c3632 (RTL of dc7d68e) |
| Dictionary placement at 40% occupancy | 99% or more per table | 205 of 205 placed in each of the four tables under both simulators, the longest insert 10 moves (team simulator) and 7 (Verilator) | `top_dict_placement` in `make test`, 8b621f7 |
| Drain rate, W beats over cycles with WREADY | 90% or more | 98.04% for a full buffer under both simulators, 32 bursts outstanding at the peak; for 32 segments of 64 entries against a memory of 288 cycles' response latency, 97.15% (team simulator) and 97.19% (Verilator) at the lowest of three ready rates, with no ready cycle without a beat inside the stream | `top_capture_rate` and `capture_segment_rate` (the tests of `make drain-rate`) in `make test`, 8b621f7 |
| Line and branch coverage | 90% or more per unit | every unit at 98.0% or more of its lines and branches (table below), 544 tests merged, the link and segment logic included | `make coverage` on 1b0074b (RTL of dc7d68e), reported by `make coverage-report` with the exclusion text of 7a4b533 |
| Covergroup bins of the top-level testbench | every bin reached or listed with its reason | 291 of 291 bins reached, the frontier covergroups included; the listed bin `wrap_in_window` is reported reached by the bench's count of written entries (see Known issues) | `make coverage`, 1b0074b |
| Formal proofs | complete, every planted fault caught | 11 proofs and 38 planted faults, 49 passed and 0 failed on 388ebad. On the frontier RTL the three proofs over changed units ran again, 18 passed and 0 failed: `deskew_fifo` with the third FIFO read (complete, k-induction at depth 4, its planted faults caught, two of them new), `latency_merge` with the stage-4 error windows and the new position fields (complete, k-induction at depth 10, both faults caught) and `capture_segments` with the trigger entry beyond the popped word (complete, property directed reachability, 396 s, 5 faults caught). The other eight proofs cover units that did not change and were not run again | `make formal`, 388ebad; `make formal FORMAL_ARGS="--only deskew_fifo latency_merge capture_segments"`, dc7d68e |
| Mutants | every row killed | 81 rows. The 13 new rows M086 to M098 were drawn by the script over the lines changed for the frontier and added before any run: 12 are killed and M094 is equivalent (see Known issues). M024, M047, M055, M067 and M082 left the table because their lines are gone. In `make mutants-ci` on dc7d68e every active row but the five listed equivalents (M011, M012, M015, M028, M094) was killed; M015 was proved equivalent again on the matcher with its 160-bit history (complete, 8.8 minutes) | `make mutants-ci`, dc7d68e; `dv/equiv/miter.sh` and `dv/equiv/match.eqy` for M011, M012, M015 and M028 |
| CI on a clean clone | passes | `.ci/run` on a clean clone of 1b76996 with an empty HOME, on 8 cores: lint and elab clean, `make test` 1088 runs passed and none failed, `make mutants-ci` 76 killed and the five listed equivalents reported; 1166 passed, 0 failed in 19 minutes, with a build folder of 3.8 GB at the end. The same run on a159064, the release commit, passed the same 1166 in 21 minutes; the commits between them change the testbench (shared PHY functions, the APB request, a named register offset of the reference model) and the specification's text, not the RTL | `.ci/run`, 1b76996 |
| Setup slack, default build | 0 ps or more | before repair -183.0 ps (TNS -29,645.5 ps), on the deskew FIFO level of lane 6 from a group's check flag of many loads (see Known issues); layout estimate met with 17 ps to spare | `make synth`, dc7d68e |
| Size, default build | none | 1,279,702 cells, 164,152 registers (47,711 with reset, 116,441 without), 259,069.8 µm² | `make synth`, dc7d68e |
| Setup slack, trigger-only build | 0 ps or more | before repair -106.1 ps (TNS -5,034.2 ps), in the sequencer loop window from the loop's level copy for the reduction (see Known issues); layout estimate met with 11 ps to spare | `make synth-trig-only`, dc7d68e |
| Size, trigger-only build | none | 1,222,322 cells, 152,566 registers (45,545 with reset, 107,021 without), 169,591.5 µm² | `make synth-trig-only`, dc7d68e |
| Setup slack, sequencer alone | 0 ps or more | before repair -74.3 ps (TNS -318.3 ps) on the carried counts of the loop window (see Known issues); layout estimate met with 11 ps to spare; 403,118 cells, 61,602 registers | `make synth-seq`, cfd5c5f (sequencer RTL equal to dc7d68e) |
| Setup slack, link unit alone | 0 ps or more | before repair +25.7 ps, layout estimate met with 141 ps to spare; 6,861 cells | `make synth-xlink`, beba1b5 |
| Setup slack, 4-lane build | 0 ps or more | before repair -2517.0 ps (TNS -3,551,697.5 ps) in the sequencer's reduction, from a window start register whose unbuffered inverter drives 141 loads (see Known issues); layout estimate met with 18 ps to spare | `make synth-4lane`, dc7d68e |
| Size, 4-lane build | none | 744,110 cells, 111,237 registers (25,715 with reset, 85,522 without), 147,608.5 µm² | `make synth-4lane`, dc7d68e |
| Layout of the 4-lane build by parts | every part routed, no DRC, no negative setup or hold slack at WC and BC | all 13 parts routed with 0 DRC violations from one netlist, with the block's own ports timed from `clk`, and met setup and hold at both corners: least setup at WC +117.01 ps and least hold at WC +36.13 ps (the sequencer), least setup at BC +710.94 ps (the sequencer), least hold at BC +2.52 ps (the deskew) (table below) | `make pnr` and `make pnr-report`, dc7d68e |
| Equivalence, 4-lane netlist | complete proof of every part | the top's own logic and all 13 blocks proved equal to the RTL. The top and 12 blocks were proved on the netlist of dc7d68e, the longest, the sequencer, in 6.5 minutes at a peak of 3.5 GB over the checker's processes. The link block `pho_xlink` was proved in 8 to 15 seconds at a peak of 0.4 GB, guided by the stages of a synthesis of the block alone, on a 4-lane netlist synthesized again from the RTL and settings of dc7d68e, byte for byte the netlist that the layout read | `make equiv-top` and `make equiv-block-<module>` for each block, dc7d68e; `make equiv-block-pho_xlink`, 4b02340 |
| Equivalence, routed parts | complete proof of every part | every routed part of the 13 proved equal, register by register, to the part that its layout read (106,749 registers paired, 3,114 unpaired in the sequencer's synthesized part and none elsewhere), by `equiv-layout-part-<module>`, and the synthesized parts equal to the RTL as in the row above | `equiv-layout-part-<module>` for each part, dc7d68e |
| Gate level, synthesized 4-lane netlist | smoke and capture tests pass from unknown values | both passed from unknown values, the smoke with 12 triggers and the capture test with 2, all at latency 18 | `make gls-synth`, dc7d68e |

The counter totals of the regression are these. The overflow in SEARCH is printed but not
required.

| Counter | Team simulator | Optimized Verilator |
|---|---|---|
| `loss_slip` | 384 | 386 |
| `loss_stop` | 426 | 426 |
| `loss_overflow` | 333 | 351 |
| `realign_auto` | 404 | 401 |
| `realign_command` | 739 | 762 |
| `overflow_locked` | 496 | 500 |
| `overflow_search` | 0 | 0 |
| `overflow_settle` | 13 | 10 |
| `overflow_lost` | 14,230 | 15,856 |
| `commit_armed` | 826 | 795 |
| `dense_words` | 13,353,953 | 13,055,638 |
| `offset_least` | 52,206,285 | 51,612,060 |
| `four_advances` | 2,772,947 | 2,278,343 |
| `xtrig` | 9,638,085 | 10,365,398 |
| `dict_16` | 6,542 | 6,832 |
| `dict_32` | 216 | 165 |
| `dict_48` | 181 | 192 |
| `dict_64` | 174 | 178 |
| `slow_drains` | 792 | 787 |
| `drop_realign_near` | 416 | 431 |
| `drop_realign_late` | 132 | 133 |
| `drop_marker` | 46 | 54 |
| `chain_lane_hits` | 214,914,473 | 170,619,949 |
| `chain_group_hits` | 30,090,240 | 43,937,185 |
| `prbs_lock` | 1,180,735 | 1,318,561 |
| `prbs_loss_errors` | 1,178,461 | 1,316,216 |
| `prbs_loss_down` | 128 | 140 |
| `prbs_loss_setting` | 166 | 157 |
| `prbs_restart` | 1,082 | 1,162 |
| `prbs_error_bits` | 92,375,274 | 91,763,061 |
| `prbs_events` | 88,865,503 | 89,155,492 |
| `prbs_suppressed` | 3,076,648 | 2,161,860 |
| `prbs_outside` | 391,076 | 399,616 |
| `prbs_snapshot` | 1,403 | 1,367 |
| `prbs_clear` | 1,398 | 1,396 |
| `prbs_snapshot_clear` | 1,400 | 1,333 |
| `prbs_completions` | 113,809 | 123,003 |
| `prbs_zero_mask_locks` | 99 | 121 |
| `segment_captures` | 634 | 637 |
| `segment_rows` | 7,290 | 7,756 |
| `segment_missed` | 197,022 | 211,530 |
| `segment_rearms` | 723 | 595 |
| `xlink_runs` | 113 | 113 |
| `xlink_sent` | 1,974,529 | 2,037,699 |
| `xlink_released` | 5,346,441 | 5,592,178 |
| `xlink_age_well` | 4,487,228 | 4,905,870 |
| `xlink_age_limit` | 867,539 | 693,691 |
| `xlink_age_over` | 468,027 | 503,858 |
| `xlink_drop_late` | 669,224 | 796,704 |
| `xlink_drop_unsynced` | 4,080 | 4,985 |
| `xlink_drop_cleared` | 5,533 | 4,562 |
| `xlink_align_one_shot` | 170 | 169 |
| `xlink_align_continuous` | 643 | 641 |
| `xlink_sync_errors` | 849 | 848 |
| `xlink_source_events` | 3,401,753 | 3,509,118 |
| `xlink_release_commits` | 93 | 86 |
| `xlink_latency_changes` | 205 | 201 |

The line and branch figures of `make coverage` per unit follow, from the run of 1b0074b. The unit
`top` holds `pho_trig_top` and the package, which hold no procedural code.

| Unit | Lines | Branches |
|---|---|---|
| sync_reset | 1/1 | 2/2 |
| ram | 5/5 | 12/12 |
| ingress | 14/14 | 6/6 |
| deskew | 521/521 | 178/178 |
| match | 93/93 | 38/38 |
| merge | 132/132 | 70/70 |
| seq | 1092/1092 | 335/338 |
| trig_io | 32/32 | 20/20 |
| regs | 587/587 | 212/212 |
| group | 177/177 | 49/50 |
| dict | 46/46 | 36/36 |
| dict_insert | 105/105 | 70/70 |
| capture | 151/151 | 85/86 |
| axi_dma | 84/84 | 78/78 |
| prbs | 95/95 | 48/48 |
| xlink | 38/38 | 48/48 |

The layout per part uses constraints that time the block's own ports from `clk` and report setup
and hold at both corners. All 13 parts were laid out from one `make synth-4lane` netlist of dc7d68e
by `make pnr` (two parts at a time, three cores a part) and reported by `make pnr-report`. Cells
count the standard cells with taps and without fill, and the run time is that of the whole run of
a part. All 13 routed with 0 DRC violations and no negative slack at either corner. Each routed
part was proved equal to the part that its layout read by `equiv-layout-part-<module>`, and each
synthesized part equal to the RTL by `equiv-block-<module>`, the link block on a netlist
synthesized again from the same RTL and settings, identical to the one the layout read (see the
Results table).

| Part | Cells | Setup at WC | Hold at WC | Setup at BC | Hold at BC | Run time | Registers paired |
|---|---|---|---|---|---|---|---|
| `pho_seq_top` | 531,352 | +117.01 ps | +36.13 ps | +710.94 ps | +6.09 ps | 20.7 min | 65,246 (3,114 of the synthesized part unpaired) |
| `pho_lane_match_array` | 91,892 | +481.82 ps | +42.25 ps | +960.00 ps | +6.61 ps | 3.0 min | 4,741 |
| `pho_deskew_top` | 70,977 | +293.61 ps | +40.92 ps | +857.26 ps | +2.52 ps | 1.7 min | 9,304 |
| `pho_regs` | 56,303 | +289.94 ps | +56.53 ps | +902.13 ps | +11.62 ps | 1.6 min | 6,984 |
| `pho_group_match_top` | 63,569 | +249.41 ps | +41.60 ps | +717.05 ps | +5.81 ps | 2.5 min | 4,093 |
| `pho_dict_top` | 68,975 | +382.35 ps | +46.95 ps | +871.90 ps | +4.32 ps | 5.8 min | 4,318 |
| `pho_event_merge` | 32,896 | +564.80 ps | +53.24 ps | +980.87 ps | +13.27 ps | 3.7 min | 5,092 |
| `pho_capture_top` | 25,253 | +513.67 ps | +41.36 ps | +977.43 ps | +7.57 ps | 2.0 min | 4,176 |
| `pho_xlink` | 10,732 | +239.34 ps | +45.80 ps | +826.27 ps | +8.60 ps | 1.1 min | 1,800 |
| `pho_trig_io` | 3,665 | +624.44 ps | +43.15 ps | +828.73 ps | +7.26 ps | 0.9 min | 535 |
| `pho_prbs_checker` | 2,631 | +445.21 ps | +38.22 ps | +1062.60 ps | +4.55 ps | 0.9 min | 415 |
| `pho_lane_ingress` | 382 | +996.44 ps | +49.02 ps | +1193.70 ps | +9.29 ps | 0.8 min | 43 |
| `pho_sync_reset` | 90 | +1246.27 ps | +48.06 ps | +1314.94 ps | +11.55 ps | 0.3 min | 2 |

The units that changed for the frontier were synthesized alone at the slow corner on their final
RTL, each by `make synth-<unit>` before it was merged.

| Unit | Before repair | Layout estimate | Commit |
|---|---|---|---|
| deskew | -14.5 ps (TNS -15.1 ps), a window data bit through the late rewind and the FIFO read select | met with 40 ps to spare | 9caa742 |
| lane-match | +378.6 ps | met with 2 ps to spare, on the load of the matcher settings at commit | 363819e |
| group | -251.8 ps (TNS -202,175 ps), from the window start at the unit's input delay of 348 ps through the tail step, lane rotation, framing and gather | met with 16 ps to spare | 629cba6 |
| dict | +13.8 ps | met with 5 ps to spare | 629cba6 |
| merge | +386.0 ps | met with 424 ps to spare | 818cbc1 |
| capture | +42.3 ps | met with 122 ps to spare | a49967b |
| trig-io | +544.8 ps | met with 423 ps to spare | 99b207d |
| sequencer | -74.3 ps (TNS -318.3 ps) | met with 11 ps to spare | cfd5c5f |

Hold repair buffers the paths from the block's own ports, and in `pho_xlink` the worst setup path
runs through those buffers. The worst hold at BC on a path from a
block port is +9.29 ps (`phy_ingress_data[31]` in `pho_lane_ingress`), and `rst_n` stays cut at the
reset synchronizer.

## Known issues

Each line is one known issue with its reason. Tests and mutants among them are also listed in
`dv/known_issues.list`, which the test runner reads.

| Issue | Reason |
|---|---|
| Whole 4-lane layout not routed | The 4-lane build of release 1.0 (593,135 cells, 101 macros) laid out whole left 136 router violations after its two placement attempts, all at the M4 pins of the dictionary's register files, where the macros' obstructions and supply stripes leave too few ways in. Each run took 130 minutes, so the build is laid out part by part instead. |
| Timing before repair, whole builds | Synthesis keeps the sequencer's modules and, in the 4-lane build, every block as it is for the equivalence proof, and leaves their nets unbuffered. The default build misses by 183.0 ps before repair on the deskew FIFO level of lane 6, from a group check flag of many loads, and the trigger-only build by 106.1 ps in the sequencer loop window. The 4-lane build misses by 2517.0 ps before repair in the sequencer's reduction, on a window start register whose unbuffered inverter drives 141 loads, a fan-out that placement buffers. The layout estimate meets the clock in all three builds (by 17 ps, 11 ps and 18 ps), and every routed part of the 4-lane build meets setup and hold at WC and BC. |
| Sign-off on a routed whole netlist | No whole routed netlist exists, so the gate-level and equivalence checks of a routed whole block do not run. Each routed part is proved equal to its synthesized part instead, and `make gls-synth` runs the synthesized 4-lane netlist. |
| Capture cover bin at the wrap | `cg_capture_trigger.cp_short_at_wrap.wrap_in_window` (fewer than D entries before a trigger that wraps the RAM) cannot occur in the RTL, because every arm starts the RAM index at 0, and is listed as unreachable in `doc/test_plan.rst`. The bin counts positions from every entry written since reset, which the RAM index does not follow, so `make coverage` reports it reached (4 samples) without a trigger at the RAM's wrap. `top_capture_ram_wrap` places trigger entries at both sides of the wrap. |
| Dictionary relocation proof | Bounded at 24 cycles on a table of 4 entries a half with at most 4 moves. The unbounded engine had not passed frame 4 after 10 minutes. |
| Proofs on reduced instances | The deskew FIFO proof is complete on 4 unread words, not 16, and the merge delay proof on 4 lanes, not 16. The test plan names the tests that cover the rest. |
| Skew report clamp | The report saturates at -512 and 511, but no settle reaches the clamp, so it is not exercised. |
| FIFO overflow in SEARCH | Cannot occur, because a searching lane holds at most 14 unread words (`top_plan_unread_search`). |
| Sequencer alone before repair | With the window starts and phases the sequencer synthesized alone misses by 74.3 ps before repair on the carried counts of the loop window, where it met by 17.2 ps before. Eleven restructurings inside stages 9 to 14 gave -67.4 to -186.7 ps, and runs of one reduction RTL varied by up to 86 ps. The layout estimate meets by 11 ps, and the routed sequencer part meets setup at WC by 117.01 ps. |
| Thin estimate margins of units | Synthesized alone, the lane matchers meet the layout estimate by 2 ps (the load of the matcher settings at commit), the dictionary by 5 ps and the group matchers by 16 ps, the last after -251.8 ps before repair from the window start at the unit's input delay. Their routed parts meet setup by 249 ps or more. |
| Geometry of the frontier tests | The directed frontier tests (`top_frontier_commit`, `top_frontier_arm`, `top_frontier_below_start`, `top_partial_realign`, `top_partial_disable`, `top_partial_loss`, `top_dict_reenable_order`) place a group's frontier 8 bits into each aligned word, the below-start test also 4 and 28 bits, and draw the same placements on every seed, so other phases are reached only by the random tests. |
| Directed checks that read the model | The placed-pattern and placed-error checks find the delivered bit through the model's map of aligned bits to received bits, and take its cycle, position and offset from the PHY records. While a group is held lost its lanes need not carry one UI for an aligned bit, so the checks then show only that the bit's own copy was sampled by its cycle and that the group's events are cleared, and the 4-lane build places no checked pattern in a lost group. The bound capture checker samples the write marks where the RTL does, and the capture comparison reads the model's image. Beside it, every `top_capture_` and `top_segment_` test that drains derives each segment's trigger from the trigger pulses after the arm and the PHY's sampling records, and requires its marked record, the first record of its distance group's word and its table row to match. That check takes the completion's position from the pulse's offset, and the reference lane and LOCKED state of the distance group from the group status read after the drain, so it assumes the group stayed locked from the trigger to the check. It does not derive a trigger whose word is never delivered whole, and when the marked record opens its segment and the distance group delivers no word in the trigger's entry cycle, it bounds the entry by that group's words alone. |
| Mutant M094 | Listed as equivalent from the language's width rules (a cast of an 8-bit count to 8 bits), not proved by a tool. |
| Drain rate of short drains | The 90% target holds for full drains. A drain of a few records is dominated by the 500 ns response tail. |
| Dictionary placement margin | At 40% occupancy the current draw places every entry, but the draw of an earlier testbench left one entry of 205 (99.5%) unplaced in the 64-bit table, close to the 99% target. |
| Random start state | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is low at time zero take their reset value only at that edge. |
| Random streams of the testbench | The test process and the AXI memory reseed their own generators from `+seed`, and a run without it stops with a message. The edge process (PHY data, cross-trigger inputs) stays on the simulator's default stream, so an object built outside a seeded process in only one build would shift its draws. |
| PHY lane skew | A lane keeps the largest skew it was given, because its fill bits are never taken back, so a skew lowered after words were sent has no effect. |
| Top-level build time | `make test` builds the three top-level testbenches at -O1, where their tests run 7.8 times faster, and each takes 4 to 9 minutes, over the 5-minute aim. |
| Drain of a segmented capture | The drained stream is continuous only when each segment's trigger comes within D entries of the previous segment's end. Otherwise the entries between were overwritten while the segment waited, and the gap shows only in the records' cycle field, as the specification states. |
| Saturation of the new counts | The 32-bit count of triggers not captured and the 16-bit link drop counts saturate in the RTL, but no test reaches 2^32 - 1 triggers, and 65,535 drops are reached only in the link bench (`xlink_saturate_10`), not at the top level. |
| Link proof on a reduced ring | The `xlink_ring` proof is complete on a ring of 16 slots with a 5-bit link time and L of 2 to 15. The full ring of 64 slots and 8 bits had not finished after 15 minutes. Drop counts and ages are outside the proof and are checked against the link model in simulation. |
| Row read of the segment table in the register bench | The register bench answers a row in the cycle of its index, so the read timing of a row (the row selected in cycle R - 4) is checked only by the top-level and capture tests. |

## Changes

This version is release 1.2. It adds segmented capture and the cross-trigger link to release 1.1,
and delivers each group's aligned stream bit by bit up to its frontier. Its closure ran on the RTL
of dc7d68e: the tests, line, branch and covergroup coverage, the regression, the synthesis of the
three builds, the layout of every part from one 4-lane netlist, equivalence of the synthesized and
routed parts, the gate-level run, the proofs of the changed units and the mutants (see Results).

Release 1.2 changed, since release 1.1:

- Segmented capture. `SEGMENT_COUNT` (0x6018) splits the capture buffer into 1, 2, 4, 8, 16 or 32
  segments of E = 2,048 / S entries, each written circularly and ended E - D entries after its
  own trigger, so one arm captures up to S triggers with their pre-trigger entries. A 32-row
  segment table (entries held, oldest entry, trigger offset, timestamp and group) is read through
  `SEGMENT_INDEX`, with the count of ended segments, the count of triggers not captured and the
  `segment_done` interrupt (IRQ bit 17). The drain walks the table and sends the ended segments
  back to back in one gap-free beat stream. `pretrigger_depth` and `segment_count` are checked
  against each other (D at most E - 16). While a segmented capture is armed a rearm restarts the
  sequencer alone and keeps the arm's time origin, and a rearm that acts as an arm takes the
  segment settings. With one segment the capture behaves and drains as in release 1.1.
- Cross-trigger link between instances. A new unit, `pho_xlink`, keeps an 8-bit link time aligned
  by the timed input `sync_in` (one-shot or continuous, with `sync_load`, `synced`, `sync_error`
  and the pulse time), sends every trigger on `xlink_tx` with the link time as its tag, and holds
  four receive links, each with a ring of 64 slots that releases a message at tag + L (L from 2 to
  63), so a trigger of one instance at edge t is a cross-trigger event of reference cycle t + L in
  every receiver. Late, unsynced and realigned messages are dropped and counted, and each link
  reports its smallest and largest message age. The link block is at 0x8000, IRQ bits 18 and 19
  report a sync error and a drop, and `XTRIG_CONFIG` gains a shadowed `source` and `link_mask`.
  The link is a block of its own for the equivalence proof and a part of its own in the layout,
  which now has 13 parts.
- The sequencer's reduction takes the prior counts of a wrapped window from a table of every level
  built a stage earlier, so the sequencer synthesized alone meets the clock before repair again.
- Every layout part's data inputs are driven by a flop of the library in the layout constraints,
  and the sequencer and event merge parts repair hold with 15 ps to spare, which meets hold at BC
  in the sequencer part.
- New tests: segment tests in the capture bench and `make drain-rate` (32 segments of 64 entries),
  sixteen `top_segment_` tests in the default and 4-lane testbenches and a capture-window test in
  the trigger-only one, the link bench `dv/xlink` with its own link model, six `top_xlink_` tests
  in all three top-level testbenches with the transmit port looped back through delay models, the
  two-instance testbench `dv/xlink2`, the register bench for every new register, segment and link
  draws in the random test and the regression mix, and new cover points. The formal proofs gain
  `capture_segments` and `xlink_ring`. Twelve mutant rows were drawn over the new and changed RTL,
  and M054 and M056 left the table because their lines are gone. The design review gains rows 22
  to 30.
- The released register tests `top_capture_registers` and the register bench listed 0x6018 and
  0x601C as unmapped addresses. Those are now registers, so the tests take 0x6038 and 0x603C.

Later changes of release 1.2, after the closure of the two features on beba1b5:

- A snapshot of the PRBS counters is taken at edge W+2 of a command written at W, because the
  counters now add each word in its own cycle, and the PRBS register block is read in the second
  cycle of the access phase, so a read that starts right after a snapshot, clear or restart
  returns the new values (`top_prbs_snapshot_read`).
- The layout times the block's own ports from `clk` with the delays of the specification, and
  reports and enforces setup and hold at both corners.
- Each group delivers its aligned stream bit by bit. Its frontier is the count of aligned bits
  sampled on every one of its lanes, and each cycle the deskew delivers per lane the 32 bits that
  end at the frontier, with the start of the new bits and the frontier's phase, beside the aligned
  words that it still pops for the capture. Lane matchers and the de-striper keep 160-bit tails
  advanced by the new bits, hit vectors and PRBS error windows are indexed by window position,
  the dictionary picks its byte column by the window's turn, and the sequencer takes positions
  base + max(0, i - s) with the offset from the same clamped position. Every trigger therefore
  fires 18 cycles after the latest sampling edge of its last bit, also when a valid gap leaves a
  leading lane late. A restart takes effect in the next cycle, a trigger beyond the word popped in
  its cycle takes the capture entry of the next cycle, and the offset of a completion in a gap is
  the phase, the offset of the next bit. The specification, the deskew and sequencer notes, the
  reference model and the unit benches follow, and the design review gains rows 31 to 39.
- `top_latency_wander_gap`, `top_latency_wander_random`, `top_latency_steady`,
  `top_latency_relock_wander`, `top_restart_next_cycle` and `top_capture_trigger_beyond` check
  every trigger against the PHY's sampling edges of its last bit, and the placed-pattern,
  placed-error and relock checks of the top-level testbench work on the frontier windows.
  Thirteen mutant rows (M086 to M098) were drawn over the changed lines, and M024, M047, M055,
  M067 and M082 left the table because their lines are gone.
- The specification settles a refused group enable, both group rules broken, the first lane count
  after a relock, restart after a continuous trigger, `chain` in even matchers, the group lost bit
  of the host records, the updates of `byte_phase` and `ref_lane`, `stopped` while disarmed, and
  that a group disabled in the cycle after a failed skew check does not set `error_event`.
- Directed tests of the frontier rules: a commit while a group's frontier lies inside a word
  (`top_frontier_commit`), an arm with the frontier inside a word (`top_frontier_arm`), a
  completion below the distance group's start (`top_frontier_below_start`), a realign, a disable
  and a loss while a word is partly delivered (`top_partial_realign`, `top_partial_disable`,
  `top_partial_loss`) and the dictionary's byte order after a group is enabled again with another
  lane count (`top_dict_reenable_order`). The relock tests take their timestamp base from the PHY
  records, the PHY keeps each bit's transmitted UI, the capture tests derive each segment's trigger
  entry from the trigger pulses and the PHY records, and new covergroups hold the frontier bins.
- The link block's equivalence proof is guided by the stages of a synthesis of the block alone.
- A team-simulator run ends at its 1000th error, each built Verilator model keeps only its program,
  and a mutant's copy drops its simulator caches after its run, so that CI needs a few gigabytes
  of disk.

Release 1.1 changed, since release 1.0:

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
