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
| `make lint` | the Verible format check of `rtl/` (settings in `.verible_format`), then Verilator and slang lint of every build |
| `make format` | formats `rtl/` and the bound checkers in place |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test in `dv/*/tests.list` under both simulators, ending with `N passed, N failed` |
| `make dict-placement` | the dictionary placement test alone, printing the share placed per table and every miss |
| `make drain-rate` | the capture drain-rate test alone, printing the measured rate |
| `make synth-seq` | the sequencer alone at the slow corner, report in `build/synth-seq/` |
| `make synth-deskew`, `synth-group`, `synth-dict`, `synth-dict-insert`, `synth-capture` | one unit alone at the slow corner, report in `build/synth-<unit>/` |
| `make synth`, `synth-trig-only`, `synth-4lane` | a whole build at the slow corner, report in `build/synth*/` |
| `make pnr` | synthesis, then placement and routing of the 4-lane build in the ASAP7 flow of OpenROAD-flow-scripts (settings in `syn/pnr/`), and the figures of its reports |
| `make pnr-resume`, `pnr-report` | the layout continued from its last finished step, and the figures of the last layout alone |
| `make pnr-unit-<unit>` | one unit laid out alone from the same configuration and constraints |
| `make eqcheck` | the synthesized and then the routed 4-lane netlist proved equal to the RTL, macros compared at their pins; `eqcheck-unit-<unit>` proves one unit's own netlist |
| `make gls` | the smoke and a capture test of the 4-lane testbench on the gate-level netlist, from unknown values, failing on any unknown output after reset |
| `make coverage` | every test under Verilator with line, branch and covergroup counters, printing lines and branches per unit and every covergroup bin, failing below 90% or on an empty bin not listed in `doc/test_plan.rst`; `coverage-report` prints the figures of the last run |
| `make formal` | the formal proofs in `dv/formal/`, each followed by the planted faults it must catch (on copies in `build/formal/`), ending with `N passed, N failed` |
| `make mutants` | every row of `dv/mutants.tsv` on a copy of the RTL |
| `make regress` | the top-level random mix at many seeds under both simulators, printing each seed's result |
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
| Regression seeds with wrong results | `make regress` found seeds that fail: captured and aligned words of some lanes that differ from the model at a loss of alignment (1004, 1005), a missing trigger (1000, 1008) and hit or suppressed counters off by a few (1002, 1005). Seeds 1000 and 1002 come from the deskew FIFO overflow of a lost group below; the others are not yet traced. Each seed is kept as a named test (`top_regress_<seed>`). A drain that seemed to stop (1001, 1008) was the testbench giving up before a full drain against a memory ready in 25% of cycles could end, and the wait now follows the memory's ready rate. Because wrong aligned data remains, this version is not a release. |
| Deskew FIFO overflow in a lost group | When a lane of a group that is held lost reaches 17 unread words, the FIFO overwrites its oldest unread entry instead of dropping the word of that cycle as the specification gives, so the lane then reads words 16 places later. The reference model keeps the lost word instead. The two agree only at a lag of exactly 32 words, which explains the suppressed counter of seed 1002 and the captured words of seed 1000. |
| Timing at 575 MHz | Missed before layout in the whole builds after the third restructuring of the sequencer loop and the deskew reference-lane choice, by the figures under Measured results. The sequencer alone and every unit alone meet the clock. |
| 4-lane layout | Not completed. Both attempts of `make pnr` were stopped out of memory in global placement on a shared machine. The layout was then run unit by unit, and only the capture unit was laid out. |
| Hold at the fast corner | The capture unit laid out alone misses hold by 54.9 ps on paths from its input ports, whose minimum input delay is 0 against the propagated clock, after the repair stopped at its buffer limit. |
| Equivalence of the 4-lane netlist | Undecided: the proof of the whole synthesized 4-lane netlist ran out of its one-hour budget, so `make eqcheck` fails. Units alone are proved (see Measured results). The proofs take any value where the RTL holds X, a setting made while the one-port RAM wrapper of a single macro row read past its row array. That read is now fixed, but the setting and the proofs were not run again. |
| Tie cells on reset flops | Synthesis ties the unused set pins of about 83,000 reset flops to constant cells, which fills the 4-lane floorplan with about 85,000 tie cells. |
| Coverage | The top-level Verilator coverage build did not finish within 45 minutes on a shared machine, so no covergroup bin has been read and `make coverage` fails. The unit bench figures below were taken before this version's RTL changes. Lane ingress is below target on lines (85.7%), because its gap counter saturates only after 511 idle cycles. |
| Formal | The dictionary relocation property is not proved, because the insert engine takes its table size from package constants rather than a parameter. The fault that lets a 33rd AXI burst through is not shown (its counterexample needs 74 cycles and the bounded search reached 27), so `make formal` fails on it although the window proof itself is complete. The sequencer is not in the latency proof, because of its size. |
| Mutants M006, M007 and M012 | M006 and M007 are shown equivalent only for 14 cycles after reset by a bounded check, and M012 is waived and unproved. Three rows are thus unresolved where at most two may be waived. |
| Tests not analysed | `top_plan_fifo_17` (a suppressed counter one off the model after repeated overflows), `top_plan_disable_loss` (an alignment error 10 cycles after a disable of a lost group), `top_plan_settle_overflow` (an alignment error in a settle with 15 unread words). The reasons known so far are in `dv/known_issues.list`. |
| Test weakness | `top_plan_search_window` reaches only one search that misses its window by one cycle and requires two, so its stimulus must be made independent of the random gaps. |
| Points of the test plan not covered | Skew report saturation at -512 and 511, 32-bit counter saturation, a disable in the loss cycle itself, and a FIFO overflow in search or settle. Reasons are in `doc/test_plan.rst`. |
| Sequencer ports | The six distance fields of three words still pass between `pho_seq_distance`, `pho_seq_reduce` and `pho_seq_top` as separate ports. A packed struct per word was written and tested, but it was taken back because it timed 69 ps worse with the sequencer's modules kept as blocks. |
| Sequencer area | About 338k cells alone. `cfg_loop_max` and `cfg_loop_span` hold 32 bits per level (256 registers each), although the loop reads only a zero flag of the first and six bits and an over-32 flag of the second. |
| Latency at bit granularity | Latency is exactly 18 from the reference cycle of the aligned word. While valid-gap wander makes another lane late, the word that carries a given bit on the latest lane can be one cycle earlier than that reference cycle. |
| Drain rate of short drains | The 90% target is met on full 2,048-entry drains. A drain of a few records is dominated by the 500 ns response tail. |
| Dictionary placement margin | At 40% occupancy the worst table places 204 of 205 patterns (99.5%) in `top_dict_placement` and 215 of 217 in `dict_insert_random`, close to the 99% target. |
| Random start state in simulation | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is already low at time zero only take their reset value at that edge. |
| Simulator build time | Each top-level testbench takes Verilator about 12 minutes of processor time to build, which dominates the CI time, and over 45 minutes on a heavily loaded machine. |

## Measured results

The timing figures come from synthesis before layout, at the slow corner (ASAP7 RVT, SS) with the
clock at 1739 ps. Slack is timed on ideal clocks, with wire loads by fan-out and before the reset
tree is buffered. Synthesis keeps the borders of the sequencer's modules, so that its state loop
is built alone and times alike in every build. Figures marked "earlier RTL" were measured before
the last changes of this version and were not repeated.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Worst setup slack, sequencer alone | 0 ps or more | +51.9 ps (TNS 0), worst path `level_position_s15` to `u_loop.loop_window`; -15.6 ps built flat | `make synth-seq` |
| Size, sequencer alone | none | 338,050 cells, 55,517 registers, 50,244 µm² | `make synth-seq` |
| Worst setup slack, 4-lane build | 0 ps or more | -52.0 ps (TNS -236.3 ps), missed, in the deskew first-lane UI count (`u_deskew.g_group[1].u_group_ctrl.step_q` to `base_q`); with the deskew modules also kept as blocks (`SYNTH_KEEP="pho_seq_* pho_deskew_*"`) it was -121.0 ps in the sequencer loop | `make synth-4lane` |
| Size, 4-lane build | none | 511,813 cells, 84,822 registers, 121,337 µm², 101 macros (80 register files of 128x64, 16 RAMs of 256x32, 5 RAMs of 2048x39) | `make synth-4lane` |
| Worst setup slack, trigger-only build | 0 ps or more | -102.1 ps (TNS -1,847.9 ps), missed, in the same deskew first-lane UI count (`u_deskew.g_group[2].u_group_ctrl.step_q` to `base_q`) | `make synth-trig-only` |
| Size, trigger-only build | none | 950,540 cells, 114,374 registers, 137,592 µm², no macro | `make synth-trig-only` |
| Worst setup slack, default build | 0 ps or more | -131.1 ps (TNS -25,860 ps), missed, in the sequencer loop (`u_seq/u_loop/loop_entry_hot_compare` to `loop_level_hot`), although the same loop meets the clock by 51.9 ps in the sequencer alone; with the deskew modules also kept as blocks it was -263.7 ps, from the loop into `u_seq/u_distance` | `make synth` |
| Size, default build | none | 982,828 cells, 122,097 registers, 224,277 µm², 112 macros (80 register files of 128x64, 16 RAMs of 256x32, 16 RAMs of 2048x39) | `make synth` |
| Worst setup slack, units alone | 0 ps or more | deskew +19.5 ps (with its own constraints, `syn/pho_deskew.sdc`, which launch its register-fed inputs from a register), capture and DMA +48.0 ps (8,539 cells, 2,553 registers, 16 macros), group matchers +105.5 ps (106,034 cells); earlier RTL: dictionary with its insert engine +78.7 ps (20,912 cells, 96 macros), insert engine +368.5 ps (10,313 cells, 16 macros) | `make synth-deskew`, `synth-capture`, `synth-group`, `synth-dict`, `synth-dict-insert` |
| Layout of the 4-lane build | routed, no DRC, no negative slack | not completed: two attempts stopped out of memory in global placement; at floorplan 266,894 µm² core, 46.4% utilization, 567,857 standard cells, 101 macros (earlier RTL) | `make pnr` |
| Layout of the capture unit alone | routed, no DRC, no negative slack | setup at WC +308.3 ps (TNS 0), hold at BC -54.9 ps (TNS -2,349 ps, 72 endpoints), missed; core 123,277 µm², 46.3% utilization, 32,201 cells, 16 macros, 0 routing DRC, 27.0 minutes | `make pnr-unit-capture` |
| Equivalence, 4-lane netlist | complete proof | undecided after the one-hour budget (earlier RTL) | `make eqcheck` |
| Equivalence, units alone | complete proof | capture, dictionary and insert engine proved equal to their RTL, macros compared at their pins; the routed capture unit proved equal to its RTL by the same job | `make eqcheck-unit-capture`, `eqcheck-unit-dict`, `eqcheck-unit-dict-insert` |
| Gate-level simulation, 4-lane | pass, no unknown output after reset | smoke test passed on the synthesized netlist (earlier RTL, 11.6 minutes); the capture test `capture_bresp` passed on the same netlist with the target's command before it joined the target | `make gls` |
| Line and branch coverage, unit benches | 90% or more per unit | lines 100% in ram, deskew, match, merge, seq, trig_io, group, dict, capture and axi_dma, 99.6% regs, 98.1% dict_insert, 85.7% ingress (missed); branches 100% in ram, ingress, match, trig_io, regs, group, dict, dict_insert and axi_dma, 98.3% merge, 98.0% seq, 97.8% capture, 97.7% deskew; top level not measured (earlier RTL) | `make coverage` |
| Formal proofs | complete | deskew FIFO (no word lost or doubled, level and overflow exact) by k-induction of depth 4; AXI4 write master (payload stable until ready, awlen+1 beats with WLAST on the last, at most 32 bursts outstanding, no 4 KB crossing) by k-induction of depth 4; APB4 slave (ready and error rules) by property-directed reachability; event merge stage delays by k-induction of depth 10; trigger output delay (stages 16 to 18) by property-directed reachability; every planted fault caught except one that is not shown, the last change to the fault table being checked on its one fault alone | `make formal` |
| Mutants | every active row killed | 45 active rows killed by their tests and 6 listed survivors of 51 rows: M011, M015 and M028 proved equivalent without bound, M006 and M007 by a 14-cycle bounded check only, M012 waived | `make mutants-ci` |
| Dictionary placement at 40% occupancy | 99% or more per table | 205 of 205 placed in the 16, 32 and 64-bit tables, 204 of 205 (99.5%) in the 48-bit table; the miss is pattern 0x000070dd1ae0f030 (failed after 19 moves, as the model predicts), from the log of test `top_dict_placement` under the team simulator (earlier RTL) | `make dict-placement` |
| Drain rate, W beats over cycles with WREADY | 90% or more | 97.84% with 32 bursts outstanding at the peak, which the test now requires, from the log of test `top_capture_rate` under the team simulator | `make drain-rate` |
| Latency of every trigger in every test | exactly 18 cycles | 18 cycles, zero spread, in every passing top-level test | `make test` (`dv/top`) |
| CI on a clean clone | passes | 332 checks passed, 0 failed (lint, elab, both simulators, active mutants) in 46.8 minutes, with the known issues reported apart, on the tree before the last changes of this version (the one-row RAM read, the drain wait and documents), which were checked by lint, elab, the RAM, capture and insert-engine benches under both simulators and the top-level capture tests | `.ci/run` |

The sequencer loop and the deskew reference-lane choice were restructured three times each. The
only timing exception is the cut at the asynchronous `rst_n` port, whose reason is written in the
constraints.

Cells of the sequencer alone by module (`make synth-seq`):

| Module | Cells | Registers |
|---|---|---|
| `pho_seq_next` | 67,851 | 14,632 |
| `pho_seq_entry` | 56,660 | 12,155 |
| `pho_seq_cond` | 53,058 | 256 |
| `pho_seq_cfg` | 39,268 | 8,425 |
| `pho_seq_shift` (all copies) | 29,348 | 0 |
| `pho_seq_compose` | 25,485 | 5,389 |
| `pho_seq_distance` | 25,062 | 3,910 |
| `pho_seq_top` | 22,237 | 10,110 |
| `pho_seq_loop` | 11,173 | 431 |
| `pho_seq_reduce` | 7,908 | 209 |

## Changes

This version is not a release: the known issues above include wrong aligned and captured data
after a FIFO overflow, the whole builds miss the clock and the 4-lane layout is not complete.

Changes since the previous version:

- The RTL and bound checkers are formatted with Verible, and lint fails on a file that formatting
  would change.
- An arm, rearm or disarm acts on the capture at the write stage of its own reference cycle. A
  capture whose last entry comes before the command is drained, and an arm that starts no capture
  for that reason is reported in `CAPTURE_STATUS.capture_skipped`. The capture state changes at
  fixed edges given in the specification.
- The deskew FIFO flags an overflow at the 17th unread word, and the reference-lane choice is
  prepared a cycle ahead.
- The dictionary register window reads the insert engine's status, and the busy flag falls at the
  edge at which the result is loaded. One parameterized register bank serves the lane and group
  matchers.
- Synthesis keeps the sequencer's module borders, and the deskew unit alone has constraints of its
  own.
- New targets: `pnr`, `pnr-unit-<unit>`, `eqcheck`, `eqcheck-unit-<unit>`, `gls`, `coverage`,
  `formal` and `regress`, with covergroups in the top-level testbench, proofs in `dv/formal/` and
  a regression mix.
- New tests for the open points of the test plan, the capture command edges, the FIFO limit, the
  4-lane build (random, dictionary and capture tests) and the capture cycle counter carry, and 22
  new mutant rows.
