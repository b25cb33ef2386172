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
| `make mutants` | every row of `dv/mutants.tsv` on a copy of the RTL |
| `.ci/run` | CI: lint, elab, test and the active mutants |

A line of a `tests.list` reads `NAME FILELIST TOP SEED [+plusarg ...]`. A test passes when it
exits with status 0 and prints `TEST PASSED`. Tests that are known to fail are listed with a reason
in `dv/known_issues.list`, and they are reported apart from the failures.

The tools behind each target, and their versions, are given in `tools/README.rst`.

## Known issues

Each line is one known issue with its reason. Tests and mutants among them are also listed in
`dv/known_issues.list`, which the test runner reads.

| Issue | Reason |
|---|---|
| Timing at 575 MHz | Missed before layout after two attempts in each unit that fails: the sequencer alone by 15.6 ps in its state loop, and the whole builds by the figures below, in the deskew reference-lane choice and the sequencer loop. |
| Sequencer area | About 315k cells alone, well above the 100k the plan assumed, so the 4-lane layout will be large. |
| Layout, equivalence of the routed netlist, coverage and formal targets | Not run yet (`make pnr`, coverage and formal targets do not exist yet). |
| Mutant M012 | Waived: the default index of the address decode is overwritten in every bank that reads it. The unbounded equivalence check did not finish, so this is unproved. |
| Mutants M006 and M007 | Shown equivalent only for the first 14 cycles after reset by a bounded check (`dv/equiv`), repeated on the restructured sequencer. An unbounded check ran out of its budget without an answer. |
| Mutant M026 | Survivor: the capture cycle counter's low part wraps one cycle late, which shows only in an entry of reference cycle 65,536 after arm, and no test captures that cycle. |
| Mutant M028 | Survivor not yet analysed: the reset value of the prefetch read index, which is loaded when a drain starts. No killing test or proof yet. |
| Arm at the end of a capture | An arm accepted within about 4 cycles after a capture's last entry, while the status still reads running, abandons that capture instead of draining it. |
| Capture state after disarm | `CAPTURE_STATUS` reads running for about 5 cycles after a disarm, because the disarm is applied per reference cycle at the write stage. |
| Drain rate of short drains | The 90% target is met on full 2,048-entry drains. A drain of a few records is dominated by the 500 ns response tail. |
| Dictionary placement margin | At 40% occupancy the worst table places 204 of 205 patterns (99.5%) in `top_dict_placement` and 215 of 217 in `dict_insert_random`, close to the 99% target. |
| Test weaknesses | The drain reaches 32 bursts outstanding in `top_capture_rate`, but no check requires it. The AXI burst fields are checked only at the top level. A ready rising one cycle early after the dictionary's reset clear is not caught by the dictionary bench. The points that no test covers are marked in `doc/test_plan.rst`. |
| Latency at bit granularity | Latency is exactly 18 from the reference cycle of the aligned word. While valid-gap wander makes another lane late, the word that carries a given bit on the latest lane can be one cycle earlier than that reference cycle. |
| Deskew FIFO | An overflow is flagged at the 15th unread word, one word before a strict reading of 16 words. |
| Random start state in simulation | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is already low at time zero only take their reset value at that edge. |
| Simulator build time | Each of the three top-level testbenches takes Verilator about 12 minutes of processor time to build (its own elaboration and the reference model's classes, compiled without optimization), which dominates the CI time. |

## Measured results

The timing figures come from synthesis before layout, at the slow corner (ASAP7 RVT, SS) with the
clock at 1739 ps. Slack is timed on ideal clocks, with wire loads by fan-out and before the reset
tree is buffered. The default build was measured before the last change to the register file,
which holds the dictionary busy flag one cycle longer (one gate).

| Result | Target | Measured | Make target |
|---|---|---|---|
| Worst setup slack, sequencer alone | 0 ps or more | -15.6 ps (TNS -71.0 ps), missed; -102.5 ps before the loop was restructured | `make synth-seq` |
| Worst path, sequencer alone | none | `u_next.total_s13` to `u_loop.loop_window` (remaining count into the stay window) | `make synth-seq` |
| Size, sequencer alone | none | 314,794 cells, 54,781 registers, 48,733 µm² (302,931 cells before; the growth is the per-level narrow distance forms that replace the wide compare in the loop) | `make synth-seq` |
| Worst setup slack, default build | 0 ps or more | -65.8 ps (TNS -181.8 ps, 9 endpoints), missed | `make synth` |
| Worst path, default build | none | `u_deskew.g_lane[2].u_lane_ctrl.phase_q` to `u_deskew.u_rank.delta_q` (reference-lane choice at the end of settle); the others end in `u_seq.u_loop.loop_window` | `make synth` |
| Size, default build | none | 944,486 cells, 120,536 registers, 221,163 µm², 112 macros | `make synth` |
| Worst setup slack, trigger-only build | 0 ps or more | -145.0 ps (TNS -23,206 ps), missed, in `u_deskew.u_rank` and `u_seq.u_loop` | `make synth-trig-only` |
| Size, trigger-only build | none | 905,103 cells, 112,483 registers, 133,888 µm²; the netlist holds no macro and no dictionary or capture instance | `make synth-trig-only` |
| Worst setup slack, 4-lane build | 0 ps or more | -136.0 ps (TNS -21,100 ps), missed, in `u_seq.u_loop` | `make synth-4lane` |
| Size, 4-lane build | none | 482,196 cells, 83,741 registers, 119,371 µm², 101 macros | `make synth-4lane` |
| Worst setup slack, units alone before integration | 0 ps or more | group matchers +105.5 ps (106,034 cells), dictionary with its insert engine +78.7 ps (20,912 cells, 96 macros), insert engine +368.5 ps (10,313 cells, 16 macros), capture and DMA +31.9 ps (8,364 cells, 16 macros); deskew -53.0 ps, missed, on the group setup inputs with the constraints' 348 ps input delay | `make synth-group`, `synth-dict`, `synth-dict-insert`, `synth-capture`, `synth-deskew` |
| Dictionary placement at 40% occupancy | 99% or more per table | 205 of 205 placed in the 16, 32 and 64-bit tables, 204 of 205 (99.5%) in the 48-bit table; the miss is pattern 0x000070dd1ae0f030 (failed after 19 moves, as the model predicts), from the log of test `top_dict_placement` under the team simulator | `make dict-placement` |
| Drain rate, W beats over cycles with WREADY | 90% or more | 97.84% (10,240 beats in 10,466 cycles with WREADY offered, 60% AWREADY, 70% WREADY, responses 288 to 352 cycles after the last beat, 32 bursts outstanding at the peak), from the log of test `top_capture_rate` under the team simulator | `make drain-rate` |
| Latency of every trigger in every test | exactly 18 cycles | 18 cycles, zero spread, in every top-level test | `make test` (`dv/top`) |

The sequencer loop and the deskew paths were restructured twice each. The remaining misses are
listed above. The only timing exception is the cut at the asynchronous `rst_n` port, whose reason
is written in the constraints.
