# Phonolite-TRIG

Phonolite-TRIG is a 16-lane serial pattern trigger engine for ASAP7 at 575 MHz. It takes 32-bit
deserialized words per lane, aligns the lanes of up to four groups to the UI, searches every bit
offset for programmed patterns, and drives four trigger outputs exactly 18 cycles after the word
that completed the pattern, each with its UI offset and a 48-bit UI timestamp. Software programs
the block over APB4.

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
| Event merge: suppression, hit and suppressed counters, UI positions and timestamps | built, tested in `dv/merge` and `dv/top` |
| 8-level sequencer with counts, distances, timeouts, restarts and bit-order resolution | built, own bench `dv/seq`, tested in `dv/top` |
| Trigger outputs and cross-trigger inputs | built, tested in `dv/merge` and `dv/top` |
| APB4 register file with shadow, commit, arm and interrupts | built, tested in `dv/regs` and `dv/top` |
| Group de-striper and group matchers | not yet built (their hit inputs are tied to zero) |
| Folded-hash dictionary with insert engine | not yet built (its hit inputs are tied to zero) |
| Capture buffer | not yet built |
| AXI4 capture DMA | not yet built (the AXI outputs are held idle) |

The specification is `doc/interface.rst` with the register map in `doc/registers.rst`. The unit
notes are `doc/deskew.rst` and `doc/sequencer.rst`, the test plan is `doc/test_plan.rst` and the
plan review is kept in `doc/design_review.rst`. Software uses `sw/pho_regs.h`.

## Builds

| Build | File list | Parameters |
|---|---|---|
| default | `rtl/pho_trig.f` | `NUM_LANES=16` |
| trigger-only | `rtl/pho_trig_only.f` | `DICT_EN=0`, `CAPTURE_EN=0` |
| 4-lane (layout) | `rtl/pho_trig_4lane.f` | `NUM_LANES=4` |

The simulation models of the ASAP7 macros are listed in `rtl/macros/pho_macros.f` and the bound
checkers in `dv/checkers.f`. Neither goes to synthesis.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator and slang lint of every build |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test in `dv/*/tests.list` under both simulators, ending with `N passed, N failed` |
| `make synth-seq` | the sequencer alone at the slow corner, report in `build/synth-seq/` |
| `make synth` | the whole design at the slow corner, report in `build/synth/` |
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
| Group matchers, dictionary, capture buffer and AXI DMA | Not yet built. Their hit inputs are tied to zero, the AXI outputs are idle and their register windows answer with PSLVERR. |
| Whole-design timing at 575 MHz | The default, trigger-only and 4-lane builds missed the clock before layout (figures below, measured before the last timing changes to the deskew, merge, matcher and sequencer RTL, which have not yet been re-measured in the whole design). |
| Sequencer area | About 277k cells alone, well above the 100k the plan assumed, so the 4-lane layout will be large. |
| Layout, equivalence of the routed netlist, coverage and formal targets | Not run yet (`make pnr`, coverage and formal targets do not exist yet). |
| Mutant M012 | Waived: the default index of the address decode is overwritten in every bank that reads it. The unbounded equivalence check did not finish, so this is unproved. |
| Mutants M006 and M007 | Shown equivalent only for the first 14 cycles after reset by a bounded check (`dv/equiv`). |
| Mutant M017 | Survivor not yet analysed: no killing test or proof yet. |
| Latency at bit granularity | Latency is exactly 18 from the reference cycle of the aligned word. While valid-gap wander makes another lane late, the word that carries a given bit on the latest lane can be one cycle earlier than that reference cycle. |
| Deskew FIFO | An overflow is flagged at the 15th unread word, one word before a strict reading of 16 words. |
| `restart_level` above `final_level` | Undefined in the specification, so software must not program it. |
| Random start state in simulation | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is already low at time zero only take their reset value at that edge. |

## Measured results

The figures below come from synthesis before layout, at the slow corner (ASAP7 RVT, SS) with the
clock at 1739 ps. Slack is timed on ideal clocks, with wire loads by fan-out and before the reset
tree is buffered.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Worst setup slack, sequencer alone (before layout, slow corner) | 0 ps or more | +17.7 ps | `make synth-seq` |
| Total negative slack, sequencer alone (before layout, slow corner) | 0 ps | 0 ps | `make synth-seq` |
| Cells, sequencer alone | none | 276,578 | `make synth-seq` |
| Registers, sequencer alone | none | 45,421 | `make synth-seq` |
| Cell area, sequencer alone | none | 42,083 µm² | `make synth-seq` |
| Worst setup path, sequencer alone | none | `u_loop.loop_entry_hot_reduce` to `u_loop.loop_window` (sequencer loop) | `make synth-seq` |
| Worst setup slack, default build (before layout, slow corner) | 0 ps or more | -320.6 ps | `make synth` |
| Total negative slack, default build (before layout, slow corner) | 0 ps | -54,737 ps | `make synth` |
| Cells, default build | none | 738,560 | `make synth` |
| Registers, default build | none | 93,162 | `make synth` |
| Cell area, default build | none | 108,810 µm² | `make synth` |
| Worst setup path, default build | none | `u_seq.u_cfg.cfg_next_group` to `u_seq.u_next.span_amount_s12` (sequencer next level) | `make synth` |
| Worst setup slack, trigger-only build (before layout, slow corner) | 0 ps or more | -219.5 ps | `make synth-trig-only` |
| Total negative slack, trigger-only build (before layout, slow corner) | 0 ps | -43,444 ps | `make synth-trig-only` |
| Cells, trigger-only build | none | 739,332 | `make synth-trig-only` |
| Registers, trigger-only build | none | 93,162 | `make synth-trig-only` |
| Cell area, trigger-only build | none | 108,910 µm² | `make synth-trig-only` |
| Worst setup path, trigger-only build | none | `u_regs.u_config.regs_deskew_group_cfg` to `u_deskew.u_cfg.cfg_group_mask` (deskew configuration) | `make synth-trig-only` |
| Worst setup slack, 4-lane build (before layout, slow corner) | 0 ps or more | -76.4 ps | `make synth-4lane` |
| Total negative slack, 4-lane build (before layout, slow corner) | 0 ps | -1,683 ps | `make synth-4lane` |
| Cells, 4-lane build | none | 366,200 | `make synth-4lane` |
| Registers, 4-lane build | none | 62,120 | `make synth-4lane` |
| Cell area, 4-lane build | none | 56,323 µm² | `make synth-4lane` |
| Worst setup path, 4-lane build | none | `u_seq.u_loop.loop_level_hot_reduce` to `u_seq.u_loop.loop_window` (sequencer loop) | `make synth-4lane` |

Results are added with the make target that measured them.
