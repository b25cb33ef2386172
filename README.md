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
| Timing at 575 MHz | The sequencer alone misses the clock by 102.5 ps in its state loop after two restructurings, and the default, trigger-only and 4-lane builds missed it before layout (figures below; the whole design was measured before the last timing changes to the deskew, merge, matcher and sequencer RTL and has not been re-measured). |
| Sequencer area | About 277k cells alone, well above the 100k the plan assumed, so the 4-lane layout will be large. |
| Layout, equivalence of the routed netlist, coverage and formal targets | Not run yet (`make pnr`, coverage and formal targets do not exist yet). |
| Mutant M012 | Waived: the default index of the address decode is overwritten in every bank that reads it. The unbounded equivalence check did not finish, so this is unproved. |
| Mutants M006 and M007 | Shown equivalent only for the first 14 cycles after reset by a bounded check (`dv/equiv`), run on the sequencer RTL before its last timing change and not repeated since. |
| Mutant M017 | Survivor not yet analysed: no killing test or proof yet. |
| Latency at bit granularity | Latency is exactly 18 from the reference cycle of the aligned word. While valid-gap wander makes another lane late, the word that carries a given bit on the latest lane can be one cycle earlier than that reference cycle. |
| Deskew FIFO | An overflow is flagged at the 15th unread word, one word before a strict reading of 16 words. |
| `restart_level` above `final_level` | Undefined in the specification, so software must not program it. |
| Random start state in simulation | The top-level testbench turns the bound checkers off until the first clock edge, because flops whose reset is already low at time zero only take their reset value at that edge. |

## Measured results

The figures come from synthesis before layout, at the slow corner (ASAP7 RVT, SS) with the clock at
1739 ps. Slack is timed on ideal clocks, with wire loads by fan-out and before the reset tree is
buffered. Synthesis also prints its own estimate with layout wires, which is given where noted.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Worst setup slack, sequencer alone | 0 ps or more | -102.5 ps (TNS -1,333 ps), missed | `make synth-seq` |
| Worst path, sequencer alone | none | `u_loop.loop_level_hot_wide` to `u_reduce.reduce_span_left` (state loop into the one-word-ahead reduction) | `make synth-seq` |
| Size, sequencer alone | none | 302,931 cells, 53,475 registers, 46,997 µm² | `make synth-seq` |
| Worst setup slack, sequencer alone, earlier loop | 0 ps or more | +17.7 ps (best figure, 276,578 cells), with `u_next` failing by 321 ps inside the whole design | `make synth-seq` on the earlier loop |
| Worst setup slack, default build | 0 ps or more | -320.6 ps (TNS -54,737 ps), missed, measured before the last timing changes | `make synth` |
| Size, default build | none | 738,560 cells, 93,162 registers, 108,810 µm², measured before the last timing changes | `make synth` |
| Worst setup slack, trigger-only build | 0 ps or more | -219.5 ps (TNS -43,444 ps), missed, measured before the last timing changes | `make synth-trig-only` |
| Worst setup slack, 4-lane build | 0 ps or more | -76.4 ps (TNS -1,683 ps), missed, measured before the last timing changes | `make synth-4lane` |
| Latency of every trigger in every test | exactly 18 cycles | 18 cycles, zero spread, in every top-level test | `make test` (`dv/top`) |

The sequencer loop was restructured twice. The first structure met the clock alone but not inside
the whole design, and the second moved the wide arithmetic out of the feed-forward stages but left
the loop 102.5 ps short. Both are listed here as a miss, and the whole design has not been
synthesized again since the last changes.
