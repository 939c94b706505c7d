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
- A row vote among the usable lanes that a lost lane cannot upset, and in which
  one faulty lane among three or more can neither close a row nor hold one open,
  per-layer calibration, per-type weights, regions and row prescale.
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
- Time mode (`TIME_MODE`, off by default): lanes 12 to 15 carry the front end's
  10-bit time of arrival for lanes 0 to 11, checked word by word against its
  records, and every cluster gets its energy-weighted time `T` (u10.6) and a
  time-valid bit. In time mode the chip carries 216 records per crossing, not
  288, because a record with its time needs 42 bits and 16 lanes carry 9,216
  bits per crossing. This is a limit of the mode; with time mode clear the chip
  carries 288 records per crossing exactly as in release 1.0.
- Split mode (`SPLIT_MODE`, off by default): a cell within reach of two seeds
  is shared between its two nearest in proportion to each seed's smoothed value
  attenuated by a programmable profile (`SPLIT_ATTEN`), compared in the log
  domain with bit-exact tables, so `E1 + E2 = E` for every cell and the energy
  invariant holds bit for bit. Each cluster record carries its number of shared
  cells. With the mode set a shared cell counts in two clusters, so the
  requirements' rule that each cell joins at most one cluster holds only with
  split mode clear, where it is checked; in split mode the tests check instead
  that a cell's energy goes to at most two clusters in two parts that add up to
  it. The split stages run in every mode, so L_MIN is the same in every mode;
  with split mode clear every record is as before.

The specification is `doc/interface.rst`; design notes are in
`doc/architecture.rst` and the review findings in `doc/design_review.rst`.
Software sees the registers through `include/abd_ctp_regs.h`. Everything that
is not built, missed or weak is listed in `doc/known_issues.rst`.

## Status: release 1.0, the time mode and the split mode

Release 1.0 was declared on commit c98aff0. Every feature of the requirements is built and runs at
the top level, and `make lint`, `test`, `elab`, `coverage`, `formal` and `mutants` run in CI
(`.ci/run`). Since then the time mode has been added, lnk takes a vote pulse on the cycle of a
deferred header error, and a lane that loses alignment alone reads the stream of a second BC0
header beside the held one until the pulse or the window end picks one, as the specification says. With `TIME_MODE` clear every release 1.0 test
passes unchanged. The time mode is built in unp, clu, acc, prp, out and rdo's register file and
tested at the top level against the model. Every unit it changed is synthesized and laid out on
its RTL, every changed unit's netlist passes the gate-level reset check, the joined chip
meets 360 MHz there, and the netlist of the whole chip passes the smoke case with its time-mode
events (`make gate-smoke-split`). The checks of a release outside CI passed on the release RTL, and
where a unit changed since, its row in `syn/README.rst` says which run is of which RTL:

- `make pnr` lays out every unit at its layout size, hst, acc and rdo by their parts, as
  `syn/README.rst` (Layout sizes) gives for blocks above 40,000 cells, and fails if any run has a
  DRC violation, an unrouted net or negative setup or hold slack at WC or BC. Every run has a
  routed row in `syn/README.rst` that meets these, but not every row is of main's RTL, and clu
  has no routed block on main's RTL (its detailed route was killed for memory beside a CI run). `doc/known_issues.rst` lists which runs were not made again.
- `make synth UNIT=<unit>`: each of the twelve units meets 360 MHz at WC alone at full size, the
  six that the time mode changes also on its RTL, and the six that the split mode changes on the
  split RTL.
- `make gate-reset GATE_UNIT=<unit>`: every unit netlist leaves reset from X in Icarus with every
  control output known, on the split RTL every changed unit but acc, whose netlist is too large
  for Icarus on this machine.
- `make gate-smoke-split`: the synthesized netlist of the whole chip passes the smoke case word
  for word against the model, on the release RTL, again on the time-mode RTL with the case's
  seven time-mode events, and on the split RTL with those events in split mode too.

`make synth` synthesizes and times every unit alone at full size and then the top with each unit
as the Liberty model of its own run. On main's RTL every unit and the top meet 360 MHz at the slow
corner before placement, worst setup slack +283.5 ps in lnk (`syn/README.rst`, Full chip). The
chip has no figure after placement.

The split mode is built in sed, clu, acc, prp, out and rdo's register file and tested at the
top level against the model, with split mode and time mode in every combination. Outside CI, the
six units it changes meet 360 MHz alone, five of their netlists pass the gate-level reset check,
the netlist of the whole chip passes the smoke case with split-mode events, and the six split
occupancy soaks pass. acc's reset check at full size is not done, and which layouts are of its
RTL is in `doc/known_issues.rst`.

Since the split mode, four faults found against the model are repaired, and the APB clock
and its data crossings are timed as specified:

- clu ends an event's release by a deadline (`K = 42` cycles, specified under the cell release
  in `doc/interface.rst`), discarding the stored words left then and setting the Q cap flag, so
  an event that reaches the Q cap with many clusters closing at its release end can no longer
  finish after its frame has started. The stage budget of the worst case is 117 cycles against
  L_MIN = 120.
- The sender's row rules hold for any set of voting lanes, so a lane that is lost or hunting
  no longer costs the other lanes their records (the chip's row vote is unchanged).
- hst holds the start of an event without TC words until its row engine has finished the
  event before.
- acc keeps the seed and hand-off state of four events, one per tag, so a late release no
  longer overruns it.
- `pclk` is timed at the period of `clk`, the fastest the specification allows, and every path
  between the two clocks is bounded to one period.

Outside CI, every unit is synthesized on this RTL and meets 360 MHz at WC alone, the top meets it
with the unit models, and the netlist of the whole chip passes the smoke case (`make
gate-smoke-split`), and the 2,000-event soaks of `make soak` pass. `doc/known_issues.rst` gives
which layouts were not run again on this RTL.

`doc/known_issues.rst` names what remains. It lists no deviation from the specification, no data
corruption, no missing feature and no hang while the APB reset lasts the eight `clk` cycles that
the specification requires. A shorter APB reset can leave PREADY low for good. The other lines
are sign-off limits (reduced layout sizes, one whole-chip case on the netlist, a single estimate
for the input clock latency), gaps in what some tests check, a mutant table with 31 of its 48 rows
in control logic rather than half and two mutants waived without a proof, and weaknesses found by
reasoning, each with its reason.

## Measured results

Measured on this repository's own tests and flows. Each figure names the make target that
produced it, and the last column gives the requirement or goal it is held against.

| figure | make target | result | target |
|---|---|---|---|
| frame start after the last input word | `make soak` (soak-occupancy_p6, _p12, _p24) | exactly L cycles for every frame of 2,000 events at P = 6, 12 and 24 (2,008, 2,004 and 2,002 frames at L = 126, 120 and 126), empty to full occupancy, every output word matching; run on commits 96ceec5 and a418ca6 and again on d85a5f4 with the same figures; in time mode (soak-time_occupancy_p6, _p12, _p24, 216 records per crossing at full occupancy) 2,008, 2,004 and 2,002 frames at L = 126, 120 and 126, every output word matching, on the time-mode RTL of commit 53ecea8 (first run on fcbb934); in split mode, alone and with time mode (soak-split_occupancy_p6, _p12, _p24 and soak-split_time_occupancy_p6, _p12, _p24), 2,008, 2,004 and 2,002 frames at L = 126, 120 and 126, every output word matching, with 63,794 to 194,455 shared cells per case, on commit 73bad99; after the repairs, all twelve again on commit 0eaabe0 (main's RTL), 2,008, 2,004 and 2,001 frames at P = 6, 12 and 24 in each mode, every output word matching and no late frame | the same cycle for every event, at most 14 crossings (126 cycles) after the last input word |
| smallest L with every word matching | `make test-latency` | L_MIN = 120 (`ABD_LATENCY_MIN`) in every combination of split and time mode. With the floor lowered to 100 on a copy of commit 27468ab's RTL, every case that reaches clu's release deadline (`latency_p12` in all four modes, `latency_worst_p6`, `_p8`, `_p12`, `deadline_q_cap_p8`, `late_backlog_p6`) passes at 117 and fails at 116, which is the worst case of the stage budget, and the others pass at 106 or less; with the floor at 120 a smaller L is refused | at most 126 |
| means and fractions against double precision | `make test-prp` | worst error 1 LSB | 1 LSB |
| widths against double precision | `make test-prp` | worst error 1 LSB | 2 LSB |
| seed weight `G` against `16 log2(A)` | `make test-sed-weight` | 0 mismatches with the formula over every A from 0 to 2^22 - 1; worst \|G/16 - log2 A\| 0.046024 at A = 2,260,991 | 0.06 |
| split part `E1` against double precision | `make test-clu-split` | every D from -607 to 607; over 22,887 shared cells the worst \|E1 - E/(1 + 2^(-D/16))\| is 0.9836 of E/512 + 1 (D = 54, E = 61,624); `make test-model` gives 0.9509 over 20,593 shared cells of model events | E/512 + 1 |
| cluster time `T` against double precision | `make test-prp` | worst error 1 LSB over the edge clusters and 20,000 random clusters (20,085 in all) | 1 LSB |
| worst clu FIFO occupancy | `make test-clu` | 51 of 96 words | no cell lost |
| readout packets and throttle against the model | `make test` (test-top-rdo_*) | every packet word, every packet's zlib CRC-32 and the throttle of every crossing match in all 23 readout cases, with no lost, duplicated, refused or overflow record where the sender obeys throttle | every word and the throttle of every crossing |
| throttle under 750 kHz Poisson L1As sent only when throttle was low 2 crossings earlier (D = 2) | `make soak-readout`, `make throttle-duty` | 2,000 L1As per case on rdo alone, full packets, sink ready one cycle in four between stalls of up to 2,000 cycles: throttle high on 0.4122 of crossings at P = 6, 0.2279 at P = 12 and 0.1093 at P = 24, no lost or duplicated record (commit 96ceec5, and `make soak-readout` passed again on a418ca6, on d85a5f4 and, with `make soak`, on 0eaabe0, main's RTL, with 1,548, 584 and 245 L1As held back by throttle; `make throttle-duty` was not run again); the whole chip at P = 6 under the same load (test-top-rdo_loaded_p6): 0.358 over 153 L1As | no lost or duplicated L1A record |
| readout proofs | `make formal` | throttle before overflow for D = 0, 1, 3 and 15, every acceptance decision, the ring write queue bound and every derandomizer word sent once and in order, by k-induction at reduced sizes; every accepted record written once and in order, bounded at 20 cycles | nothing lost or duplicated, throttle before overflow |
| APB wait for PREADY | `make formal` (handshake:prove, div4, div32), `make test` (test-top-apb_pclk_equal, _div32) | proved by PDR: at most 15 wait cycles for any `pclk` from `clk` down to `clk`/32, drifting, and every handshake step within its edge count; at most 7 at `clk`/4 and 5 at `clk`/32; the cover reaches 15 at `pclk` equal to `clk`; both whole-chip cases pass with the bound asserted | PREADY within 5 `pclk` plus 10 `clk` periods of the setup phase |
| deliberate test bugs | `make mutants` | 56 rows; 51 killed by their unit tests, 3 proved equivalent by eqy and 2 waived as equivalent with reasons, see `dv/mutants/mutants.tsv`, in the `.ci/run` of commit c63cd8e and again of commit 66796b8, row 59 moved with its line into `abd_clu_output.v`; rows 58 to 65, drawn on the lines the split mode added or changed in sed, clu and acc, are all killed; rows 50 to 57, drawn on the lines the time mode added or changed, ran on commit bcc8289 (row 57 is killed by the unp checker's assertion that a group is timed only after its time lane was checked); again in the `.ci/run` of commit 7b9ad2f with the repairs, with rows 7, 8 and 11 moved with their lines | at least 30, every one killed or proved, at most 2 waived |
| line, branch and cover point coverage | `make coverage` | lines 100.00% (4,710 of 4,710), branches 99.79% (2,406 of 2,411, each RTL branch counted once; lcov's count per instance 97.65%), 145 of 145 cover points, in the `.ci/run` of commit c63cd8e with the split mode and again in that of commit 66796b8, the five unhit arms listed in `doc/known_issues.rst` (on commit 118dd0f 100.00% of 4,038 lines, 99.77% of 2,149 branches and 114 cover points; on commit f414f10 99.75% and 99.58%, before two constant functions were excluded; on commit 4d892bc, before the time mode, 99.79% and 99.85% with 72 cover points); in the `.ci/run` of commit 7b9ad2f with the repairs, lines 100.00% (4,799 of 4,799), branches 99.80% (2,448 of 2,453) and 155 of 155 cover points, the five unhit arms listed in `doc/known_issues.rst` | 90%, every cover point |
| full-chip synthesis and timing | `make synth` | on main's RTL (commit b3f3921's RTL, the flow of commit 3321a61): every unit synthesized and timed alone at full size with `repair_design`, no failing endpoint in any, and the top timed with each unit as the Liberty model of its own run: 8,010,808 cells and 756 macros, worst setup slack +283.5 ps at WC before placement (inside lnk), no failing endpoint; the top's own worst path, unit to unit, +981.3 ps; run of about three hours beside layouts, the top's timing 12 s at 0.3 GB. The flat join of all units, which `make synth` used before, took 22.8 GB of the machine's 23 GB in its timing and did not end with `repair_design` within 90 minutes; its last figure, without `repair_design` on commit 27468ab, was 8,010,200 cells and +306.6 ps. See `syn/README.rst` (Bottom-up full chip, Full chip) | 360 MHz at the slow corner |
| every unit alone at full size, before placement | `make synth UNIT=<unit>` | in `make synth` on main's RTL, all twelve units meet 360 MHz at WC with their ports held to the budgets, from +283.5 ps (lnk) to +1,437.3 ps (twr) (`syn/README.rst`, Full chip); earlier, all twelve units met it worst setup slack from +307.3 ps (sed) to +1,437.3 ps (twr), no failing endpoint, and no net of more than 64 loads across kept modules but reset, on commit 9bf5669; lnk again on commit cda46ba with the second header's stream in each lane, +283.5 ps and 337,948 cells (264,428 cells and +483.1 ps on commit 27101b9); unp, clu, acc, prp, out and rdo again on the time-mode RTL, from +320.7 ps (acc, 1,527,017 cells with 320 macros) to +1,344.2 ps (prp); on the split RTL all six units it changes meet it too: clu, prp, out and rdo (commit d2ee812), clu with 550,346 cells and +705.1 ps, and acc and sed from `make syn-parts` and `make synth-timing UNIT=<unit>` on commit 73bad99, acc with 3,051,661 cells and +317.6 ps and sed with 456,031 cells and +483.7 ps; see `syn/README.rst`; after the repairs of the release deadline, the held hst start, acc's per-tag state and the APB timing, hst (1,546,585 cells, +369.8 ps before and +811.2 ps after `repair_design`, commit ca2a6bf), acc (3,061,968 cells with 320 macros, +353.7 ps, commit d5fd2c7), clu (553,509 cells with 28 macros, +724.0 ps, commit 7ee7a68, whose deadline discard takes the last released word's energy off one stage later) and rdo with `pclk` at 2,778 ps (223,036 cells, +999.2 ps, crossings bounded to one period and met by +2,592.9 ps) meet it too | 360 MHz at WC |
| layout | `make pnr [UNIT=<unit> [PART=<module>]]`, `make pnr-report`, `make pnr-tree` | every run of `make pnr` has a routed row with no DRC violation, no unrouted net and no negative slack at WC and BC, on the commit that `syn/README.rst` gives for it: tfc whole (setup +917.9 ps at WC, hold +29.7 ps at BC); lnk, unp, twr, sed, prp, bdt and out at their layout sizes; hst's and rdo's parts (rdo's APB slave and register file also together, with `pclk` at 2,778 ps and the crossing bound met by +2,622.6 ps). On main's RTL: acc by its eight parts, seven of them routed (word, sort, merge, route, pair, bank, send; worst setup +12.7 ps at WC in the send part), the seed part's row of commit 800d7a1; clu passes global routing at 40 percent (+413.1 ps setup at WC, +30.0 ps hold at BC, estimated) and its detailed route was killed for memory at 14.2 GB beside CI. prp, sed and twr reached global routing on main's RTL with no negative slack and their detailed routes did not end, and out and bdt were not run again (`doc/known_issues.rst`) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC |
| netlist leaving reset from X | `make gate-reset GATE_UNIT=<unit>` | every control output known on the 200 cycles after reset for all twelve unit netlists of the release RTL (commit 9bf5669; hst: 14.4 GiB in Icarus, alone on the machine), and for lnk's netlist of commit dbe43b9, which also passes the longer smoke case with its time-mode events alone in the RTL chip (`make gate-smoke GATE_SMOKE_UNITS=lnk`); the netlists of unp, prp, rdo, clu, out and acc on the time-mode RTL pass too (acc: 13.8 GiB, alone on the machine), and those of sed, clu, prp, out and rdo on the split RTL (commit 73bad99); acc's split netlist of 3,051,661 cells would need about 29 GB in Icarus and was not run; see `dv/gate/README.rst`; the clu netlist of the release deadline (commit 7ee7a68) and the hst netlist of the held event start (commit 213c601) pass too (hst built in 165 s and run in 144 s alone on the machine), and acc's netlist at its layout size (`make pnr-netlist UNIT=acc`, 84,588 cells, `GATE_PARAMS`) passes, while its full-size netlist is still not run | every control output known |
| synthesized netlist in a whole-chip case | `make syn-parts`, `make gate-smoke-split` | the unit netlists and the glue netlist of the repairs (commit 27468ab, clu's of commit 7ee7a68) pass the smoke case word for word: 3,009 words in 177 frames with no late frame and seven readout packets of 501 words, run in 212 s after 10,760 s of library builds (the largest process 9.6 GB for acc); the twelve unit netlists and the glue netlist of the split RTL (commit 73bad99) pass the smoke case with its last seven frames in time mode and split mode word for word: 3,009 words in 177 frames, whose split-mode records carry the shared counts of 384 shared cells, and seven readout packets of 501 words, run in 144 s; the netlists of the time-mode RTL (commit 2dde819), each unit built as a library of its own (5,848 s of library builds in all, the largest process 6.5 GB for hst), pass the smoke case word for word: 3,009 words in 177 frames, seven of them time-mode events with 82 timed records, and seven readout packets of 517 words, run in 141 s; the release RTL's netlists passed the case as it was before its time-mode events were added (476 words in 28 frames, six packets of 446 words); two-state Verilator from random initial values, no bound checkers and no cell delays; see `dv/gate/README.rst` | the full-chip netlist passes one whole-chip case |
| CI wall time | `.ci/run` (`make lint test elab formal mutants`, then `make coverage`) | 818 s from a clean clone of commit 4d892bc with an empty HOME, alone on the machine, lcov installed by the run, every target passing (92 tests); 1,829 s on commit a1af997, held to four cores beside two layout routes and gate-level library builds; 1,306 s on commit a60da65 from a clean clone with an empty HOME beside one layout route, every target passing (104 tests, `make test` 1,159 s, mutants 1,294 s, 48 rows with none surviving); 1,035 s on commit f414f10 from a clean clone with an empty HOME, alone on the machine, every target passing (108 tests, `make test` 902 s, mutants 1,030 s, 48 rows with none surviving); 1,110 s on commit aa611b9 and 1,019 s on commit 118dd0f, each from a clean clone with an empty HOME, alone on the machine, every target passing (108 tests, `make test` 964 s and 878 s, mutants 1,105 s and 1,013 s, 48 rows with none surviving); 1,572 s on commit c63cd8e with the split mode, from a clean clone with an empty HOME, alone on the machine, every target passing (121 tests, `make test` 1,565 s, mutants 1,565 s, 56 rows with none surviving); 1,224 s on commit 66796b8, with clu's output stages in their own module and the smoke case's split-mode events, the same way (121 tests, `make test` 1,171 s, mutants 1,211 s, 56 rows with none surviving); 1,999 s on commit 7b9ad2f with the repairs, from a clean clone with an empty HOME, beside unit syntheses for most of the run, every target passing (128 tests, `make test` 1,951 s, mutants 1,989 s, 56 rows with none surviving); 2,132 s on commit 1ecef1c the same way, alone on the machine (`make test` 2,121 s, mutants 2,101 s); 2,303 s on commit 124aa9f from a clean clone with an empty HOME, beside three soak runs, every target passing (129 tests, `make test` 2,297 s, mutants 2,276 s, 56 rows with none surviving, lines 4,800 of 4,800, branches 2,448 of 2,453, 155 of 155 cover points), over the 30-minute aim | 30 minutes |

CI (`.ci/run`) starts `make lint`, `test`, `elab`, `formal` and `mutants` at
once, with up to eight jobs each, and runs `make coverage` on the data of
`make test` when they are done. In the run of commit 4d892bc lint took 153 s,
elab 340 s, formal 405 s, `make test` 764 s (92 tests), the mutants 804 s and
coverage 4 s. The run of commit a418ca6, on a machine shared with three
gate-level builds and the soak runs (load average up to 27), took 1,977 s. The
whole-chip testbench is compiled at -O1 in small files, and coverage stays on in
the `make test` builds, so no second build or run is needed.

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
make lint test elab formal mutants
make coverage
```

`make coverage` reports on the data of the last `make test`, so it runs as a
make of its own after `make test` has ended. With `test` among the goals every
goal on the command line runs in parallel, and `coverage` would read the data
while `make test` rewrites them.

`make help` lists the targets.

Outside CI, `make soak` runs the 2000-event occupancy cases and the readout
soak runs (`make soak-readout` alone runs the latter),
`make test-latency` measures L_MIN, `make throttle-duty` prints the throttle
table, `make synth [UNIT=<unit>]` synthesizes and times the chip (every unit
at full size, then the top with the units' models) or one unit, `make pnr`
lays out every unit, each at its layout size or by its parts, two runs at a
time with one detailed route at a time (`make pnr UNIT=<unit> [PART=<module>]`
one unit or part), `make pnr-report` prints one row per layout run and
`make pnr-tree UNIT=<unit>` prints the clock insertion delays after CTS,
`make gate-reset GATE_UNIT=<unit>` checks a unit netlist from X through reset
in Icarus, `make gate-smoke [GATE_SMOKE_UNITS=<units>]` plays the smoke
case on the synthesized netlists in Verilator, and `make gate-smoke-split
GATE_SMOKE_UNITS=<units>` does the same with each unit netlist built as a
library of its own (`dv/gate/README.rst`). The tools
are Verilator, slang, Yosys (with `read_slang`), SymbiYosys, Icarus, lcov,
OpenROAD and OpenSTA with the flow scripts and Python 3 with NumPy.
