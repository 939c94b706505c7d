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
| frame start after the last input word | `make test` (test-top-occupancy_p6, _p12, _p24) | exactly L cycles for every one of 2000 events at P = 6, 12 and 24 (L = 126, 120, 126), empty to full occupancy |
| smallest L with every word matching | `make test-latency` | L_MIN = 115 (114 fails at P = 12 on a design review 11 case, P = 6 passes down to the former constant 106); limit 126 |
| means and fractions against double precision | `make test-prp` | worst error 1 LSB (limit 1) |
| widths against double precision | `make test-prp` | worst error 1 LSB (limit 2) |
| worst clu FIFO occupancy | `make test-clu` | 51 of 96 words |
| readout packets and throttle against the model | `make test` (test-top-rdo_*) | every packet word, every packet's zlib CRC-32 and the throttle of every crossing match in all 18 readout cases |
| fraction of crossings with throttle high, 750 kHz Poisson L1As, D = 2 | `make throttle-duty` | 1 of 3,066 crossings (the first after the lock) in each of the nine classes (P = 6, 12, 24; empty, mixed, full); each case sends 30 to 50 L1As, of which 0 to 10 are full records, so the figure says little about a loaded readout |
| deliberate test bugs | `make mutants` | 42 rows; 38 killed by their unit tests, 2 proved equivalent by eqy and 2 waived as equivalent with reasons, see `dv/mutants/mutants.tsv` |
| setup slack at the slow corner, 360 MHz, before placement | `make synth UNIT=<unit>` | clu +653 ps, prp +1108 ps, unp +460 ps, lnk +608 ps, tfc +1150 ps, sed +306 ps, rdo +1050 ps, twr +1437 ps, bdt +879 ps; hst and acc have no figure (their runs hit the 5,400 s time-out in abc); the full chip was not synthesized |
| line, branch and cover point coverage | `make coverage` | lines 95.92%, branches 77.00% (goal 90%), 63 of 64 cover points |
| CI wall time | `.ci/run` | 2,076 s from a clean clone with eight jobs (`make test` 1,380 s, with lint, elab, formal and the mutants beside it); aim 30 minutes |

CI (`.ci/run`) runs `make lint`, `test`, `elab`, `coverage`, `formal` and
`mutants` with up to eight jobs. Lint, elab, formal and the mutants run beside
`make test`, whose long whole-chip cases leave most cores idle near the end,
and coverage runs after it. One run from a clean clone with an empty HOME took
2,076 s on this machine: lint 251 s, elab 295 s, formal
347 s, the mutants 1,173 s, `make test` 1,380 s and coverage 8 s. The table
below compares single steps measured earlier, while other builds kept 9 to 20
jobs runnable on the 8 cores, so the CPU time is the steadier figure there. The
former figures are from a testbench compiled at -O0 in two large files.

| step | former build | now (-O1, small files, coverage on) |
|---|---|---|
| whole-chip testbench build, 2 gcc jobs | killed for lack of memory after 40 minutes (one gcc at 3.0 GB); about 10 minutes on a quieter machine | 9.5 minutes (15.5 CPU-minutes, 3.0 GB for the whole build) |
| test-top-occupancy_p6 simulation | 1,645 s (772 s CPU) | 138 s (136 s CPU), 61 s CPU with coverage off |
| test-top-occupancy_p24 simulation | 3,110 s in an earlier `make test` | 504 s (502 s CPU) |
| `make formal` | not in CI | 48 s (derandomizer only) |

Coverage counters in acc's combinational trees at first made the whole-chip
cases four times slower, because Verilator could no longer order the trees
(test-top-occupancy_p6 used 276 s of CPU). These trees are left out of coverage
in `dv/tests/coverage_exclusions.vlt`, and the remaining counters about double
the CPU time. Coverage therefore stays on in the `make test` builds, so no
second build or run is needed.

Synthesis was run unit by unit only; `syn/README.rst` gives the cell counts and
the worst paths.

## Running

The targets run by CI (`.ci/run`):

```
make lint test elab coverage formal mutants
```

`make coverage` reports on the data of the last `make test`. `make help` lists
the targets. Outside CI, `make test-latency` measures L_MIN, `make throttle-duty`
prints the throttle table and `make synth [UNIT=<unit>]` synthesizes and times
the chip or one unit. The tools are Verilator, slang, Yosys (with `read_slang`),
SymbiYosys, lcov and Python 3 with NumPy.
