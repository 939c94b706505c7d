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
             +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
 16 lanes -->| lnk |-->| unp |-->| hst |-->| sed |-->| clu |-->| acc |-->| prp |-->| out |--> 4 lanes
             +-----+   +-----+   +-----+   +-----+   +--+--+   +-----+   +-----+   +-----+
                ^         |                             ^                             ^
 fast control   |         +-----------------------------+   cells wait for seeds      |
 ----------> +--+--+                                                                  |
             | tfc |---- schedule, tags, epoch, frame start --------------------------+
             +-----+
 APB ------> +-----+
  (pclk)     | rdo |---- register file, configuration port, readout, throttle
             +-----+
```

## Features

- 16 input lanes with deskew FIFOs, BC0 alignment, header and CRC-32 checks,
  loss-of-alignment handling and per-lane statistics.
- Bunch, orbit and event counters with a programmable orbit length, RESYNC, and
  a schedule that places every frame exactly L cycles after its last input word.
- A row vote among the usable lanes that one faulty lane cannot steer, per-layer
  calibration, per-type weights, regions and row prescale.
- Streaming clustering at 32 cells per cycle: sort and merge into row
  accumulators, phi and r/z smoothing, seeds with both caps, cell release by seed
  availability with the Q = 40 cap, nearest-seed assignment in a 32-seed window.
- Cluster sums merged by cluster and banked, properties on four pipelined paths
  (bit-exact reciprocal, means, fractions and widths), energy-ordered selection
  of the top N into fixed slots on four output lanes.
- Tower sums of up to four partials for each of 2,048 towers in ping-pong banks,
  drained to the readout at 64 towers per cycle.
- APB register file with shadow and active banks, commit at an orbit boundary
  with the transition gap, and the two-domain reset protocol.
- Not built yet: the boosted-tree score (bdt, the score
  field is zero) and the L1A readout with throttle. The readout port stays idle.

The specification is `doc/interface.rst`; design notes are in
`doc/architecture.rst` and the review findings in `doc/design_review.rst`.
Software sees the registers through `include/abd_ctp_regs.h`. Everything that
is not built, missed or weak is listed in `doc/known_issues.rst`.

## Measured results

Measured on this repository's own tests and flows; each figure names the make
target that produced it.

| figure | target | result |
|---|---|---|
| frame start after the last input word | `make test` (test-top-occupancy_p6, _p12, _p24) | exactly L cycles for every one of 2000 events at P = 6, 12 and 24, empty to full occupancy (L = 126, 120, 126) |
| smallest L with every word matching | `make test-latency` | L_MIN = 106 (92 at P = 6, 106 at P = 12, on the design review 11 cases); limit 126 |
| means and fractions against double precision | `make test-prp` | worst error 1 LSB over 20,662 clusters (limit 1) |
| widths against double precision | `make test-prp` | worst error 1 LSB (limit 2) |
| worst clu FIFO occupancy | `make test` (top-level cases) | 49 of 96 words |
| deliberate test bugs | `make mutants` | 30 drawn, 28 killed by their unit tests, 2 survivors waived as equivalent with reasons (see `dv/mutants/mutants.tsv`) |
| setup slack at the slow corner, 360 MHz, before placement | `make synth UNIT=<unit>` | clu +653 ps, prp +1108 ps, unp +460 ps, lnk +1163 ps, tfc +1150 ps, sed +306 ps; hst and acc not measured; the full chip was not synthesized |

Synthesis was run unit by unit only; `syn/README.rst` gives the cell counts and
the worst paths.

## Running

The test command, also run by CI (`.ci/run`):

```
make lint test elab
```

`make help` lists the targets. The tools are Verilator, slang, Yosys (with
`read_slang`) and Python 3 with NumPy.
