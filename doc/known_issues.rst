Known issues
============

Each line is a feature not yet built, a missed target, a failing test kept in
the suite, or a weakness found by a probe or by reasoning, with its reason.

Features not built
------------------

- ``make formal`` proves the derandomizer with the packetizer (every word sent
  once and in order, one CRC word per packet) at a reduced size, and the APB
  handshake (every access gets PREADY within 16 APB cycles across both clocks
  and both resets). That throttle rises before the derandomizer overflows is
  asserted in the rdo checker in simulation, but no SymbiYosys proof of it
  exists.

Failing tests and missed coverage
---------------------------------

These fail and stay in the suite. They are listed in
``dv/tests/known_failing.txt``, so ``make test`` and ``make coverage`` report
them apart and do not fail on them. No top-level or unit test is listed.

- ``coverage-branches``: ``make coverage`` over the 67 tests of ``make test``
  reaches 77.00% of the RTL's branches (10,736 of 13,943) against the goal of
  90%. Lines reach 95.92% (3,692 of 3,849), above the goal. The three
  combinational-tree files of acc and the RAM macro models are left out, with
  the reasons in ``dv/tests/coverage_exclusions.vlt``.
- ``coverage-cover-points``: 63 of the 64 cover points are hit. The bdt
  checker's ``cover_zero_energy_cluster`` is never hit, because ``test-prp``,
  which sends clusters of zero energy, does not bind the bdt checker, and no
  top-level case makes one.

Deviations and weaknesses
-------------------------

- L_MIN is 115 (``ABD_LATENCY_MIN``). ``make test-latency`` found 114 failing
  at P = 12 with the constant still at 106, and at P = 6 every value down to the
  constant passed. With the constant in the chip, a LATENCY below it is refused,
  so the bisection can no longer find a smaller passing value. It runs on the two
  design review 11 cases only.
- hst's scatter and row accumulate stage holds a 32-way select and a 22-bit
  saturating add, and its smoothing stage holds the 13-term phi sum, the r/z
  kernel and one add after the store's read port. Neither was split.
- With S = 14 we count one spare cycle when three rows are open at the TC end
  and at least two for every other close, from the stage counts of hst and
  sed. These margins are not measured.
- The clu FIFO keeps its 96 words. We count at most Q + S = 54 stored words
  at S = 14, and ``test-clu`` shows a worst occupancy of 51 words.
- acc relies on the seed window cap (a cluster takes no cells once the cluster
  32 IDs above it has one) and on event spacing for its seed and end state,
  which holds two events; an assertion fires if either is broken, and there is
  no fallback path.
- lnk hears the vote's misalignment pulse five cycles after it read the judged
  word. A lane one word ahead that has already read its BC0 header when the
  pulse comes holds its read for one cycle and realigns on that header, as the
  specification says. A lane two or more words ahead still realigns one orbit
  later than the model. When the held header is itself bad, the lane counts one
  alignment loss where the model counts two, and a deferred header error moves
  the lane state and its loss count one cycle later than the model, which only a
  ``LANE_STAT`` read on that cycle would see. Neither is exercised by a test.
- The held realign is covered by ``test-lnk`` only. The top-level tests
  ``test-top-directed-misaligned_before_bc0`` and ``_last4`` pass with and
  without it, because ``top_directed`` has a tail gap of four crossings before
  the BC0 slot, so the pulse always comes before the BC0 read. A case with
  ``ORBIT_LENGTH`` a multiple of P is needed to reach it at the top level.
- bdt reads each event's epoch from a four-entry table by seq, which is enough
  for slots at least 54 cycles apart with L up to 126 but has no margin check.
  Feature 11 (last layer minus first layer) is a 6-bit difference taken modulo
  64, which the specification does not define for a last layer below the first.
- twr keeps its 86,016-bit store in flops (128 RAM wrappers of 32 x 21 bits,
  each under the macro limit). out adds twr's tower flag only to an entry that
  already holds its event, and no assertion checks that order.
- ``top_towers_full_p24`` gives every tower one to four partials instead of
  four, because 8,192 partials exceed the 6,848 record slots of a packet even at
  P = 24. Four partials on every tower are covered by ``test-twr`` as a unit
  stress beyond the packet capacity.
- The ring write queues of rdo hold four rows per bank. Rows are written in
  address order and the copy engine reads at most one row per cycle, so we
  expect at most two in a queue, but no bound proves it. The rdo checker
  asserts that no queue overflows and that no count exceeds the depth.
- The expired outcome of an L1A cannot occur with ``L1A_LATENCY`` up to 1000
  and ``R = 12288``, and an overflow caused by the copy backlog alone is not
  reached by any test.
- The copy engine is paced by each record's copy time, not by its data; a wrong
  copy time would cut a copy short. The rdo checker asserts that the engine takes
  every record on the cycle the specification gives.
- The CHIP_STAT 9 to 15 reads of ``top_rdo_ignore_throttle`` are checked after
  the run against the model's counts within a window of cycles before the read,
  because the core samples the read a few cycles before it completes.
- out keeps cluster energies for two events (seq[0]). Its checker asserts that
  an event's first cluster never arrives before the event two earlier has had
  its energies summed, and no test has fired it, but no bound proves it.
- Two mutants are waived as equivalent without a proof (rows 41 and 48 of
  ``dv/mutants/mutants.tsv``), the most the requirements allow. Row 41 is a
  default arm of bdt's feature select that the register file never lets a
  table reach, and row 48 is a reset value of the tower writer's carry that
  every event's first row overwrites. A proof of either needs two units
  together and was not written. Rows 6 and 11 are proved equivalent by eqy
  inside ``make mutants``.
- The mutant table holds 42 rows, 28 in control logic and 14 in data logic by
  the table's name rule, not half and half, because the first draws used a rule
  that missed register names with underscores and rows are never removed for
  that. Row 18 left the table when its line moved into the carry-save tree that
  hst and out now share (``rtl/common/abd_csa_tree.v``), and no row was drawn in
  its place. The 12 rows beyond the first 30 are the shares of twr, bdt and the
  readout of rdo, the replacements of two rows whose line was gone or did not
  build, and one hst row drawn when an out-of-memory build failure was first
  taken for a mutant that does not build (the old row was kept and is killed).
- The APB master of the testbench drives the bus from the falling edge of
  ``pclk``. When it ended one access and set up the next in the same time step
  with nonblocking assignments, Verilator 5.052 applied them out of order and
  the setup phase was lost, which showed as an access without PREADY about once
  in 500 accesses. The exact trigger inside Verilator was not pinned down.
- The 16-cycle PREADY bound of the handshake proof and of the rdo checker
  assumes an APB cycle of three to six core cycles and a core reset of at least
  eight cycles. The specification only says that ``pclk`` must not be faster
  than ``clk``.
- Some settings never change in a top-level case: ``THROTTLE_DEPTH`` stays 2,
  ``LANE_MASK`` keeps every lane, ``OUT_THRESHOLD`` stays 0, and the longest
  ``L1A_LATENCY`` is 512 (the limit is 1000). No case has throttle low on the
  first cycle of a core reset together with a readout word on that cycle.
  ``doc/test_plan.rst`` lists these and the other gaps.

Missed targets
--------------

- Timing: after two attempts the full chip has no synthesis figure, so its cell
  count, worst slack and ten worst paths are not known, and hst and acc have
  none either.
  The best reached: a hierarchical ``make synth SYNTH_HIERARCHICAL=1`` of the
  chip was still in its coarse passes after 32 minutes at 2.4 GB and was
  stopped; ``make synth UNIT=hst`` reached abc with abd_hst as one module of
  1.8 million gates (the phi smoothing of 2 x 192 bins with 13 terms each, and
  the scatter into 384 bins) and hit the 5,400 s time-out there; ``make synth
  UNIT=acc SYNTH_HIERARCHICAL=1`` had mapped the 32 banks and the merge when it
  hit the same time-out. Every run shared the machine with testbench builds,
  and two earlier runs were killed when it ran out of memory. The units with
  figures meet 360 MHz at the slow corner before placement, lnk now at
  +607.7 ps after its TC maximum became a balanced tree (it was at -1,908.6 ps
  after the vote-loss handling). ``syn/README.rst`` has the runs.
- CI time: after two attempts, lint, test and elab do not fit in ten minutes.
  One ``.ci/run`` from a clean clone with an empty HOME took 2,076 s
  (34.6 minutes) on this machine with eight jobs, against the aim of half an
  hour for the six targets. ``make test`` took 1,380 s, with lint (251 s), elab
  (295 s), formal (347 s) and the mutants (1,173 s) running beside it, and
  coverage took 8 s after it. The longest step of ``make test`` is
  ``test-top-occupancy_p24``: its model run and its simulation of 440,000 cycles
  with coverage on.
