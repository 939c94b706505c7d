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

- hst has no ping-pong 64 x 192 histogram store, although the requirements
  describe one. The row engine smooths each row in the cycle after it closes,
  straight from three row accumulators, so a store would only be written and
  reading it back would break S = 12.
- hst meets S = 12 with no margin when three rows are open at the TC end, which
  only faulty-lane input produces. Its sort network runs five compare levels per
  stage, the merge and smoothing stages are a carry-save tree plus one add, and
  neither has been through synthesis.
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
- An event that twr skips (one starting during its store clear after a core
  reset) has no tower rows. rdo then records it with no non-zero towers, but the
  copy engine scans whatever the tower ring holds in that slot, so such a packet
  can carry stale tower entries.
- out keeps cluster energies for two events (seq[0]). Its checker asserts that
  an event's first cluster never arrives before the event two earlier has had
  its energies summed, and no test has fired it, but no bound proves it.

Missed targets
--------------

- Timing: hst and acc have no synthesis figure. hst's first run failed on an
  accumulator array inferred as a memory over the flow's limit, which is now
  fixed but was not re-run in time. acc, with its cluster store now in
  register-file macros, reached technology mapping at a 3 GB peak before the
  machine ran out of memory under other builds and killed it, and a second run
  had not finished when this was written. The full chip has not been through
  ``make synth``. The other units meet 360 MHz at the slow corner before
  placement (sed after its first-row clear was moved off the comparator path;
  it missed by 35 ps before).
- CI takes about 35 minutes (lint, test, elab and mutants) against an aim of
  ten; the whole-chip Verilator build (about 7 minutes), the 2000-event cases
  and Yosys elaboration of the whole chip (about 14 minutes) dominate.
- The 30 mutants are 21 in control logic and 9 in data logic by the table's
  name rule, not half and half: the first draws used a rule that missed register
  names with underscores, and rows are never removed for that.
