# Abingdon-CTP

Abingdon-CTP is a fixed-latency, time-multiplexed Level-1 cluster trigger
processor for a high-granularity endcap calorimeter. It takes one event every P
bunch crossings (P from 6 to 24) on 16 input lanes of 64 bits, histograms and
smooths its trigger cells in r/z-row order, finds seeds, assigns every cell to
its nearest seed while later rows are still arriving, accumulates up to 128
three-dimensional clusters, computes their properties and sends the most
energetic ones on four 64-bit output lanes exactly L cycles after the event's
last input word. The RTL is Verilog-2005 for ASAP7 at 360 MHz (nine cycles per
40 MHz crossing).

```
             +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
 16 lanes -->| lnk |-->| unp |-->| hst |-->| sed |-->| clu |-->| acc |-->| prp |-->| bdt |-->| out |--> 4 lanes
             +-----+   +--+--+   +-----+   +-----+   +--+--+   +-----+   +-----+   +-----+   +--+--+
                ^         |  \                          ^                                        |
 fast control   |         |   +-------------------------+  cells wait for seeds                  | frames
 ----------> +--+--+      |                                                                      v
             | tfc |      |   +-----+  tower sums                                             +-----+
             +--+--+      +-->| twr |-------------------------------------------------------->|     |--> readout
                |             +-----+                                                         | rdo |
                +---- schedule, tags, epoch, frame start, L1As ------------------------------>|     |--> throttle
 APB (pclk) --------------------------------------------------------------------------------->+-----+
```

## Features

- 16 input lanes with deskew FIFOs, BC0 alignment, header and CRC-32 checks,
  loss-of-alignment handling and per-lane statistics.
- Bunch, orbit and event counters with a programmable orbit length, RESYNC, and
  a schedule that places every frame exactly L cycles after its last input word.
- A row vote among the usable lanes that one faulty lane cannot steer, per-layer
  calibration, per-type weights, regions and row prescale.
- Streaming clustering at 32 cells per cycle: equal bins merged into row
  accumulators, a ping-pong 64 x 192 histogram store, phi and r/z smoothing, seeds with both caps, cell release by seed
  availability with the Q = 40 cap, nearest-seed assignment in a 32-seed window.
- Cluster sums merged by cluster and banked, properties on four pipelined paths
  (bit-exact reciprocal, means, fractions and widths), energy-ordered selection
  of the top N into fixed slots on four output lanes.
- Boosted-tree score from up to 32 trees of depth 4 on 12 selectable features,
  four clusters per cycle at a fixed latency, with double-banked tables.
- Tower sums of up to four partials for each of 2,048 towers in ping-pong banks,
  drained to the readout at 64 towers per cycle.
- L1A readout: frame and tower rings found through a crossing-indexed pointer
  table, one ordered queue of full and short records, a copy engine with sparse
  or dense tower sections, an 8192-word derandomizer, 64-bit packets with a
  CRC-32 on a valid/ready port, and a throttle that emulates the derandomizer,
  the queue and the copy backlog exactly.
- APB register file with shadow and active banks, commit at an orbit boundary
  with the transition gap, and the two-domain reset protocol.

The specification is `doc/interface.rst`; design notes are in
`doc/architecture.rst` and the review findings in `doc/design_review.rst`.
Software sees the registers through `include/abd_ctp_regs.h`. Everything that
is not built, missed or weak is listed in `doc/known_issues.rst`.

## Measured results

Measured on this repository's own tests and flows; each figure names the make
target that produced it.

| figure | target | result |
|---|---|---|
| frame start after the last input word | `make soak` (soak-occupancy_p6, _p12, _p24) | exactly L cycles for every one of 2000 events at P = 6, 12 and 24 (L = 126, 120, 126), empty to full occupancy, measured on an earlier commit (b09c10f, when these cases ran in `make test`); `make soak` was not run on this commit, whose `make test` runs the first three orbits of each case with every word matching |
| smallest L with every word matching | `make test-latency` | L_MIN = 115, measured on an earlier commit (114 fails at P = 12 on a design review 11 case); limit 126 |
| means and fractions against double precision | `make test-prp` | worst error 1 LSB (limit 1) |
| widths against double precision | `make test-prp` | worst error 1 LSB (limit 2) |
| worst clu FIFO occupancy | `make test-clu` | 51 of 96 words |
| readout packets and throttle against the model | `make test` (test-top-rdo_*) | every packet word, every packet's zlib CRC-32 and the throttle of every crossing match in all 23 readout cases, with no lost, duplicated, refused or overflow record where the sender obeys throttle |
| fraction of crossings with throttle high, 750 kHz Poisson L1As sent only when throttle was low 2 crossings earlier, D = 2 | `make throttle-duty` | full packets, sink ready one cycle in four between stalls of up to 2,000 cycles, 2,000 L1As per case on rdo alone (`make soak-readout`): 0.412 at P = 6 (351 full records, 234 rises), 0.228 at P = 12 (169 full, 82 rises), 0.109 at P = 24 (70 full, 16 rises), no lost, duplicated, refused or overflow record; the whole chip at P = 6 under the same load (test-top-rdo_loaded_p6): 0.358 over 153 L1As (35 full); the nine light classes: 1 of 3,066 crossings each (28 to 46 L1As) |
| readout proofs | `make formal` | throttle before overflow for D = 0, 1, 3 and 15, every acceptance decision, the ring write queue bound and every derandomizer word sent once and in order, by k-induction at reduced sizes; every accepted record written once and in order, bounded at 20 cycles; see `doc/interface.rst` |
| deliberate test bugs | `make mutants` | 42 rows; 38 killed by their unit tests, 2 proved equivalent by eqy and 2 waived as equivalent with reasons, see `dv/mutants/mutants.tsv` |
| full-chip synthesis, bottom-up with hierarchy kept | `make synth` | 5,789,808 cells and 724 macros; setup slack at the slow corner before placement -5,291.5 ps with 38,862 failing endpoints (35,322 in hst, 3,540 in acc, none between units), on hst and acc RTL that has since been changed to remove those paths; the chip with the current RTL has no figure yet, see `syn/README.rst` |
| line, branch and cover point coverage | `make coverage` | lines 100.00% (3,763 of 3,763), branches 99.85% (2,000 of 2,003, each RTL branch counted once; lcov's count per instance 97.12%), 68 of 68 cover points (goal 90%, all cover points) |
| unit netlists leaving reset from X | `make gate-reset GATE_UNIT=<unit>` | every control output known on the 200 cycles after reset for tfc, unp, twr, prp, sed, lnk and rdo; clu failed before its output bits were reset in the RTL and has not been run again; hst, acc, bdt and out not run |
| CI wall time | `.ci/run` | 1,129 s from a clean clone with an empty HOME, eight jobs; aim 30 minutes |

CI (`.ci/run`) starts `make lint`, `test`, `elab`, `formal` and `mutants` at
once, with up to eight jobs each, and runs `make coverage` on the data of
`make test` when they are done. In the run above lint took 226 s, elab 476 s,
formal 530 s, `make test` 1,006 s (83 tests), the mutants 1,122 s and coverage
5 s. The whole-chip testbench is compiled at -O1 in small files, and coverage
stays on in the `make test` builds, so no second build or run is needed.

The 2000-event occupancy cases run whole in `make soak`, outside CI, and
`make test` runs the first 3,100 crossings (three orbits) of each. On one run
of each, the short cases hit exactly the same line, branch and cover points as
the 2000-event runs, and every output word is compared in both.

Synthesis is bottom-up: each unit is mapped on its own with its hierarchy
kept, so a repeated slice (a histogram bin, an accumulator bank, a tree) is
mapped once, and the unit netlists are joined and timed at the top.
`syn/README.rst` gives the method, the runs and their memory.

## Running

The targets run by CI (`.ci/run`):

```
make lint test elab coverage formal mutants
```

`make coverage` reports on the data of the last `make test`. `make help` lists
the targets. Outside CI, `make soak` runs the 2000-event occupancy cases and
the readout soak runs (`make soak-readout` alone runs the latter),
`make test-latency` measures L_MIN, `make throttle-duty` prints the throttle
table, `make synth [UNIT=<unit>]` synthesizes and times the chip or one unit,
and `make gate-reset GATE_UNIT=<unit>` checks a unit netlist from X through
reset in Icarus. The tools are Verilator, slang, Yosys (with `read_slang`),
SymbiYosys, Icarus, lcov and Python 3 with NumPy.
