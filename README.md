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
| Lane ingress: polarity, bit order, valid gaps, lane-down detection | built |
| Marker search, skew measurement and bit-granular deskew, up to 4 groups | built |
| 64 lane matchers, 8 to 64 bits with mask, equal or not equal, all 32 offsets | built |
| Event merge, hit and suppressed counters, UI positions | built |
| 8-level sequencer with counts, distances, timeouts and restarts | built |
| Trigger outputs and cross-trigger inputs | built |
| APB4 register file with shadow and commit | built |
| Group matchers | not yet built |
| Folded-hash dictionary with insert engine | not yet built |
| Capture buffer | not yet built |
| AXI4 capture DMA | not yet built |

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

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|

Results are added with the make target that measured them.
