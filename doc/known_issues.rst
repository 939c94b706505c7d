Known issues
============

Each line is a feature not yet built, a missed target, a failing test kept in
the suite, or a weakness found by a probe or by reasoning, with its reason.

Features not built
------------------

- The tree unit (bdt) is not built. The score field of every cluster record is
  zero and the tree registers are unmapped (PSLVERR).
- The SymbiYosys proofs of the readout (the derandomizer loses and duplicates
  nothing, throttle rises before overflow) are not written. The same properties
  run only as concurrent assertions of the rdo checker in simulation.
- The coverage, formal and mutant targets of the full chip are not in CI yet,
  because not every unit runs at the top level.

Deviations and weaknesses
-------------------------

- hst merges bins in three stages (bin matches, carry-save totals, final add)
  instead of sorting first, but two of its stages were not split. The scatter
  and row accumulate stage holds a 32-way select and a 22-bit saturating add,
  and the smoothing stage holds the 13-term phi sum, the r/z kernel and one add
  after the store's read port. Neither has been through synthesis.
- ``test-hst`` has not run since the histogram store was added. Its Verilator
  build was killed when the machine ran out of memory under other builds, so
  the store, the new merge, the store assertions of the hst checker and the case
  that closes two rows on each of 32 cycles are unverified in simulation. The
  merge alone matched an independent sum of every bin on 400 random cycles in
  a throwaway Icarus bench that is not part of the project.
- With S = 14 we count one spare cycle when three rows are open at the TC end
  and at least two for every other close, from the stage counts of hst and
  sed. These margins are not measured.
- No top-level case has run since the histogram store was added.
- L_MIN grows by the two cycles that S grew, so ``ABD_LATENCY_MIN`` (106) must
  be measured again with ``make test-latency``.
- The clu FIFO keeps its 96 words. We count at most Q + S = 54 stored words
  at S = 14, because release readiness never decreases in FIFO order and the
  next event's words arrive at most S - 2 cycles before the previous event's
  last words become releasable. ``test-clu`` passes at S = 14 with a worst
  occupancy of 51 words.
- acc's merge registers its carry-save pair after the five levels and adds it
  in the next stage, split at bit 32 with the carry out of bit 31 kept, so a
  word reaches the banks nine cycles after it leaves clu instead of eight. The
  L_MIN figure below was measured before that cycle was added.
- acc relies on the seed window cap (a cluster takes no cells once the cluster
  32 IDs above it has one) and on event spacing for its two-event store; an
  assertion fires if either is broken, and there is no fallback path.
- lnk hears the vote's misalignment pulse five cycles after it read the judged
  word and then puts the lane where a hunt begun right after that read would be.
  One case still differs from the model. A lane that has slipped a word and is
  declared misaligned on one of its last TC words just before a bunch-0 slot,
  with its BC0 header arriving after the judged read, realigns one orbit later,
  because the word it read at that word 0 was not the header. test-lnk covers
  the other cases at unit level, and no top-level case covers any of them yet.
- L_MIN (106) is measured by ``make test-latency`` on the two design review 11
  cases only.
- The ring write queues of rdo hold four rows per bank. Rows are written in
  address order and the copy engine reads at most one row per cycle, so we
  expect at most two in a queue, but no bound proves it. The rdo checker
  asserts that no queue overflows.
- The rdo acceptance test holds the readout port not ready, so ``O`` only grows
  there. The decrement of ``O`` by sent words and the packet and word
  statistics are checked only by the top-level readout tests. The expired
  outcome cannot occur with ``L1A_LATENCY`` up to 1000 and ``R = 12288``, and
  the overflow caused by the copy backlog alone is not reached by any test.
- rdo misses 360 MHz at WC before placement by 1,466 ps at 1,024 endpoints. The
  worst are the address pins of the tower ring macros, which the copy engine's
  read address reaches through the ring's bank choice without a flop in between.
- An event that twr skips (one starting during its store clear after a core
  reset) has no tower rows. rdo then records it with no non-zero towers, but the
  copy engine scans whatever the tower ring holds in that slot, so such a packet
  can carry stale tower entries.
- out keeps cluster energies for two events (seq[0]). Its checker asserts that
  an event's first cluster never arrives before the event two earlier has had
  its energies summed, and no test has fired it, but no bound proves it.

Missed targets
--------------

- Timing: hst and acc have no synthesis figure. The hst runs since its histogram
  store was added were killed when the machine ran out of memory under other
  builds or had not finished. acc, with its cluster store now in
  register-file macros, reached technology mapping at a 3 GB peak before the
  machine ran out of memory under other builds and killed it. A second run
  reached abc at 3.3 GB and hit the 5,400 s synthesis time-out on the loaded
  machine, so acc still has no timing figure. The full chip has not been through
  ``make synth``. The other units meet 360 MHz at the slow corner before
  placement (sed after its first-row clear was moved off the comparator path;
  it missed by 35 ps before).
- CI takes about 35 minutes (lint, test, elab and mutants) against an aim of
  ten; the whole-chip Verilator build (about 7 minutes), the 2000-event cases
  and Yosys elaboration of the whole chip (about 14 minutes) dominate.
- The 30 mutants are 21 in control logic and 9 in data logic by the table's
  name rule, not half and half: the first draws used a rule that missed register
  names with underscores, and rows are never removed for that.
