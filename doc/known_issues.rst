Known issues
============

Each line is a feature not yet built, a missed target, a failing test kept in
the suite, or a weakness found by a probe or by reasoning, with its reason.

Limits of the sign-off
----------------------

- ``make pnr`` as a whole has not been run. It now lays out every unit (hst, acc and rdo by their
  parts, 33 runs), and not every run has a routed block on main's RTL and flow settings:

  - Routed on main's RTL: seven of acc's eight parts (word, sort, merge, route, pair, bank, send),
    each with no DRC violation and no negative slack at WC and BC (``syn/README.rst``, Layout).
    acc's seed part was run again on main's RTL and had not ended when this was written; its row is of commit 800d7a1 (22,456 cells, +34.9 ps of setup at WC, +30.5 ps of hold at BC), whose seed part is main's.
  - clu: with its inputs timed from its own tree (410 ps) and its RAM macros in one row, it passes CTS and global routing at 40 percent utilization with 7,298 hold buffers (18,971 to 22,884 before), +413.1 ps of setup at WC and +30.0 ps of hold at BC on estimated parasitics (82,840 cells). Its detailed route was killed by the kernel at 14.2 GB beside a CI run, 10 percent through its first iteration with no violation open, so whether it fits the machine alone is not known. Its row is of the time-mode RTL.
  - prp, sed and twr reached global routing on main's RTL with no negative slack at either corner
    (prp +957.3 ps of setup at WC and +29.5 ps of hold at BC, sed +453.6 and +30.2 ps, twr
    +1,244.2 and +30.0 ps, estimated parasitics), and their detailed routes did not end: prp's
    was killed by the kernel at 10.6 GB beside other jobs, sed's never started, and twr's was
    stopped at 7.6 GB to leave room for other routes. out and bdt were not run on this RTL. Their
    rows in ``syn/README.rst`` are of earlier RTL (prp's cluster-sum record is 7 bits wider since,
    out has the split-mode header bit, sed the seed weights, which nearly doubled its netlist at
    the layout size to 39,648 cells, and bdt's and twr's runs predate the 30 ps hold margin).
  - tfc, lnk, unp, hst's parts and rdo's parts were not run again. Their RTL is unchanged since
    their rows, or differs only by configuration bits that drive nothing or by the header macros
    that give the same bit positions.
  - The detailed routes of whole units take 8 to 15 GiB each and acc's whole route would need
    about 31 GiB, so ``make pnr`` routes one block at a time. On a machine of 24 GiB with nothing
    else running, a full ``make pnr`` will take many hours; its runtime was not measured.
- The full chip is timed at the top with each unit as the Liberty model of its own run (``make
  synth``, ``syn/README.rst``, Bottom-up full chip), not flat. A model keeps only the boundary
  arcs, so a path between units is checked through the models' scalar setup margins and load
  tables, and the delay of the receiving unit's input net is counted twice, once in its model and
  once in the driving unit's output table, which is the slow side. The flat join (8,010,200 cells,
  +306.6 ps at WC without ``repair_design`` on commit 27468ab) is no longer a make target: its
  timing took 22.8 GB of the machine's 23 GB, and with ``repair_design`` it did not end in
  90 minutes. acc's RTL changed after the ``make synth`` run (its top's logic moved unchanged into
  ``abd_acc_word``), and acc was not synthesized again.
- ``make gate-reset GATE_UNIT=acc`` at full size cannot run (Icarus would need about 29 GB). acc's
  netlist at its layout size passes it on the RTL before its logic moved into ``abd_acc_word``.
- acc's send part is laid out at two banks and two lanes, because at full size its 31,564 ports
  fit no block edge, and its inputs are timed from acc's 415 ps tree latency. The worst setup
  paths at WC of the laid-out parts are thin (+12.7 ps in acc's send part, +45.2 ps in clu's
  control on commit 7ee7a68). Each runs from an input port to an output port of the part and so
  carries both 800 ps port budgets, which inside the unit are register paths.
- The split mode's closure outside CI is the layouts above. Done on the split RTL: every unit
  meets 360 MHz at WC alone and the top meets it with the unit models (``make synth``),
  ``make gate-reset`` passes for the sed, clu, prp, out and rdo netlists, and the netlist of the
  whole chip passes the smoke case with its time-mode and split-mode events (``make
  gate-smoke-split``, ``dv/gate/README.rst``). The layout rows in the README and in
  ``syn/README.rst`` for clu, prp, sed, out, bdt and twr are of earlier RTL.
- The time mode's sign-off outside CI rests on one whole-chip netlist case. ``make synth
  UNIT=<unit>`` met 360 MHz at WC for unp, clu, acc, prp, out and rdo on its RTL
  (``syn/README.rst``, Units), and the joined chip (``make synth SYN_REPAIR=0``) met it too.
  ``make pnr`` of prp, unp, clu, acc, out and rdo's register file routed with no DRC violation and
  no negative slack at either corner, ``make gate-reset`` of the unp, prp, rdo, clu, out and acc
  netlists passes, and the netlist of the whole chip passes the smoke case with its seven
  time-mode events (``make gate-smoke-split``, ``dv/gate/README.rst``). No case on the netlist
  clears time mode again, and none has a time-lane fault.
- clu's layout size of the release (``RECORDS_PER_CYCLE 2``) stops the elaboration of the
  time-mode RTL, because at two records per cycle a time-mode word has no cell of a time lane
  whose payload could carry the ToA. ``syn/pnr.mk`` now lays clu out at four records per cycle,
  which doubles its cell slices and the write-data pins of its RAM macros. The time-mode runs
  needed up to 40 percent of the instances as hold buffers and a die at 30 percent utilization
  (``syn/README.rst``, Layout). On the split RTL, with its inputs timed from its own tree and its
  RAM macros in one row, it is laid out at 40 percent again.

- Layout (``make pnr``) reached a routed block, with no DRC violation and no negative slack at
  either corner, for tfc (whole), twr, sed, lnk, unp, bdt, prp, clu, acc and out (at their layout
  sizes), hst's slice modules, merge, smoothing window and row engine, and
  rdo's APB slave, register file, pointer table, acceptance part, statistics, timing part,
  frame writer, tower writer, ring and readout part, and the APB slave and register file
  together with ``pclk`` at the speed of ``clk`` (figures in ``syn/README.rst``). The row
  engine's run folder was not kept on this machine; its figures were read from
  ``make pnr-report`` before it was lost.

  The layouts of sed and bdt are of RTL whose unused configuration input ports have since
  been removed. Their synthesized netlists at the layout sizes are the same (bdt's proved equal
  by Yosys), and they were not laid out again. acc's detailed route took 22.1 GiB alone at three
  threads on the time-mode RTL (19.9 GiB for the release at four) and out's up to 15.1 GiB, so
  neither can run beside anything else here. The figures of every
  run are in ``syn/README.rst`` (Layout).
- The layout sizes are larger than planned and some break the rule of two of every slice. The
  smallest size of acc that keeps two of each has 49,413 cells on the time-mode RTL (45,625 on the
  release RTL), above the 40,000 at which a block may be reduced, because every lane carries the
  full moment and sum widths. hst at 13 phi bins (the least that holds the 13-term window) has
  71,162 cells, so hst is laid out as its submodules: the two slice modules whole, and the merge
  (16 records per cycle instead of 32), the row engine with the store, and the smoothing window at
  13 bins. rdo at its smallest depths still has 90,443 cells (its 1,024-bit tower rows do not
  shrink with a parameter), so it is laid out as its ten submodules, the ring at the frame ring's
  256 bits rather than the tower ring's 1,024. prp is laid out with one lane and one mean,
  fraction and width. clu's 16-seed window has one middle compare level instead of two, bdt's
  score sum folds to one adder at two trees, and acc's sort, prefix and route networks are one
  level deep.
- Every part is laid out with its ports held to the 800 ps budgets, so no wire between hst's
  slices, between rdo's parts or from a store's read port is in any layout.
- The reduced sizes were checked with Verilator lint and slang only. No unit testbench was run at
  a reduced size, because the testbenches and the model are written for the chip's widths. At
  full size, Yosys proved the parameterized unp, twr (its top with a stub slot, and the slot),
  and acc's send, seeds, bank, route and sort network equal to the RTL before the change. acc's
  merge timed out, and hst, sed, clu, prp, bdt, out, lnk and rdo were not compared this way;
  they rest on their unit tests and ``make test``. When hst's own logic moved into
  ``abd_hst_engine`` and ``abd_hst_smooth_window``, Yosys proved the flattened unit equal to the
  one before (``equiv_simple`` and ``equiv_induct``, registers matched by name) at 13 phi bins
  and 2 records per cycle only, with the RAM simulation model in place of the macros.
- Core inputs are timed from a virtual clock whose 200 ps source latency stands for the clock tree
  of a neighbouring unit. It is a single estimate: the tree of tfc measured 183 to 206 ps, and a
  large block still needs hold buffers on its inputs (acc of the release needed 9,920 after CTS).
  out, the readout part and acc take 410, 450 and 415 ps from the smallest leaves of their own
  trees (``make pnr-tree``), which are RAM macro clock pins at WC. Their register leaves start 75,
  50 and 135 ps later. The source latency is the same at BC, where the trees are faster (out's
  smallest leaf is 268.5 ps there), so hold at BC is checked against a later launch than a
  neighbouring unit would give.
- The synthesized netlist of the whole chip passed one whole-chip case, the smoke case (``make
  gate-smoke-split``, twelve unit libraries and the glue netlist), on the release RTL as the case
  was before its time-mode events were added, and on the time-mode RTL of commit 2dde819 with
  them. It runs in two-state Verilator from random initial values, without the bound checkers and without cell
  delays, and it is the only case run on the netlist. ``make gate-smoke GATE_SMOKE_UNITS=<unit>``
  (one unit netlist in the otherwise RTL chip) was last run on the netlists of commit cc6d0f6,
  and for tfc and twr again on those of commit 3c4a339. ``make gate-reset`` (Icarus, from X)
  passed on the unit netlists of main's RTL but acc's, which passes at its layout size only, and it
  checks only that the control outputs are known after reset, not their values.

Failing tests and missed coverage
---------------------------------

``dv/tests/known_failing.txt`` lists no test. ``test-top-deadline_q_cap_p8``
and ``test-top-late_backlog_p6`` sent frames with the late flag at ``LATENCY``
126 until clu's release deadline bounded the work after an event's last input
word, and pass since.

``test-lnk-second-bc0``,
``test-lnk-two-bc0-pulse``, ``test-top-gapless-alone_second_bc0`` and
``test-top-gapless-vote_between_two_bc0`` failed while a lane lost alone held
only the first BC0 header among its last words, and pass since the lane
carries the next header's stream beside it.
``test-lnk-two-bc0-window`` and ``test-lnk-word0-pulse`` failed on their
first run through a fault of the unit model, which showed a lane's status
usable bit three cycles after the word 0 read that makes the lane usable,
together with the aligned bit. The unit shows it five cycles after. In the
status runs of ``test-lnk-word0-pulse`` on ``SEED`` 1, lanes 3, 5 and 7
realign at the word 0 read of cycle 3800 with their pulse on that cycle. The
model gave status 3 (aligned and usable) from the read of cycle 3803, and the
unit answered 1 (aligned) to the reads of cycles 3803 and 3804 and 3 from
3805, so the first mismatch was in the answer of cycle 3804. Lane 5 of
``test-lnk-two-bc0-window``, realigned at the same word 0 with its pulse on
cycle 3803, answered 1 to the read of 3804. A plain realignment (lanes 0, 2, 3
and 6 at orbit 7) gave the same two cycles. The specification requires only a
fixed delay of at most eight cycles, the same for every lane, so the model was
changed, and with it both targets pass and so do lanes 14 and 15 leaving and
joining ``LANE_MASK`` at orbit 2. ``test-lnk-two-bc0-window`` keeps the reads
of the plain realignment and of the mask change.
``test-top-gapless-vote_header_before_judged`` failed on the release RTL
and passes since the lane takes a vote pulse on the cycle of a deferred header
error. The ``.ci/run`` from a clean clone of
commit 4d892bc, before they were added, passed the 92 tests of
``make test`` with 0 failures, 40 mutant rows with none surviving unproved, and
``make coverage`` gave lines 99.79% (3,889 of 3,897), branches 99.85% (2,060 of
2,063, each RTL branch counted once) and 72 of 72 cover points. The eight unhit
lines are ``level_count`` in ``rtl/out/abd_out_energy_sum.v``, a constant
function that only elaboration calls, like those excluded in
``dv/tests/coverage_exclusions.vlt``; it is not excluded. The rule for counting
branches and the exclusions are in ``doc/test_plan.rst``. The ``.ci/run`` from a clean clone
of commit f414f10, with every test above in the suite, passed the 108 tests of ``make test``
with 0 failures and 48 mutant rows with none surviving unproved, and ``make coverage`` gave lines
99.75% (4,038 of 4,048), branches 99.58% (2,144 of 2,153) and 114 of 114 cover points.

Deviations and weaknesses
-------------------------

- Nothing checks that the committed constant tables (``abd_prp_recip_table.v``,
  ``abd_sed_log2_table.v``, ``abd_clu_split_table.v``) match their generators, which are run by
  hand, and ``dv/tests/coverage_exclusions.vlt`` excludes the default arms of two of them by line
  number, so a table of another length would move the exclusion silently.
- sed computes the seed weight ``G`` for every candidate bin (384 leading-one and fraction
  units and about 8,300 flops), not once per kept seed as the plan gave. A seed's output slot
  is known only at the end of sed's last stage, so a per-seed weight would need one more stage
  on the seed bus, which S and the release rule of clu do not allow, or a weight bus one cycle
  behind the positions.
- The split stages of clu carry the positions, payload, ToA and indices of every word for four
  more cycles, about 5,000 to 6,000 flops.
- acc adds the primary and the secondary entry of a bank without checking that a cell's two
  parts go to different clusters. clu never sends both parts to one cluster, which the clu
  checker and the split checker of the top assert, but no proof covers it.
- ``cfg_copy`` of clu copies every banked table of the unit at once, R2 and ``SPLIT_ATTEN``
  together. The register file always copies the whole shadow set at a commit, so this is never
  seen at the ports.
- The shared count is saturated at 127 in acc, so a record's shared count and cell count can
  no longer be compared for clusters with more than 127 shared cells, which only the P = 24
  split occupancy cases reach.
- In time mode a word lost or repeated on a record lane is found only by the two-bit fold, which
  a slipped word still matches with probability 1/4 on each word, and never where the slipped
  words are equal (idle words past the TC section). The records between the loss and the first
  failed fold keep the ToA of the time words they were read with. The specification states this.
- clu holds two events, one per slot, so the event two before a new one must have ended when the
  new one's first word arrives, 9P + 2 - S cycles after that event's E (42 at P = 6). The deadline
  alone ends it only by E + K + 1 = E + 43, so the margin rests on the Q cap and the release
  order keeping the rest of the event shorter than that. No proof covers it. The clu checker
  asserts it on every cycle (``new_event_in_free_slot``), and it held in every test and in 705
  runs of the repair cases and their variants at other seeds, P and ``LATENCY``.
- The test sender's shuffled placement (``hold_rows`` in the ``crowded`` and ``worst`` events)
  does not keep the sender's row rules on floor and reach. With a lane lost, the model then
  rightly drops records of usable lanes, so those events cannot be combined with the
  ``intact_lanes`` check, and no case has the deadline traffic with a lost lane under that check.
- clu selects the layout of a stored word by the time mode of its epoch's bank at the write and
  again at the release. This relies on the rule that a bank keeps its values until the last
  frame of its epoch has ended; clu does not check it itself.
- The whole-chip mode-change case does not observe directly that old-epoch words sit in the clu
  FIFO when the new time mode takes effect. Its cover points see new-mode words on the ``unp_*``
  bus while an old-mode frame's records are still leaving the chip, and ``test-clu`` has both
  layouts in its FIFO at once.
- The RAM wrapper checkers take the reset of the module that drives the wrapper through the
  upward name ``u_ram_driver_reset.rst``, which the checker files bind into each such module. A
  wrapper in a submodule with no bind of its own would take the reset of the nearest enclosing
  module that has one, and would still build. Every module that instantiates a wrapper today has
  its bind, a wrapper with none above it fails to build, and a run in which a wrapper checker
  never sees a reset fails.
- The smoke case (``top_smoke``) commits ``TIME_MODE`` and ``SPLIT_MODE`` at crossing 1001, so
  they take effect at the orbit boundary of crossing 1024, and never clears them. Neither
  ``test-top-smoke`` nor the netlist run of ``make gate-smoke-split`` commits a clear of either
  mode, which among the whole-chip cases only ``top_time_mode_change``,
  ``top_time_mode_change_full`` and ``top_split_mode_change`` do. A clear would take effect at
  crossing 2048 and double the case and its netlist run, so none was added. ``dv/tb/top_case.py``
  fails a case whose time-mode or split-mode change reaches no frame of its run, and a split case
  whose frames share no cell, so a shortened smoke case cannot lose its time-mode or split-mode
  events silently.

- ``.ci/run`` took 2,132 s alone on the machine on commit 1ecef1c and 2,303 s on commit 124aa9f
  beside three soak runs, over its aim of 30 minutes. ``make test`` (129 tests, among them the
  lost-lane, deadline and handover cases) and the mutants, which run beside it, each take 35 to
  38 minutes.
- L_MIN (120) rests on the stage budget of the release deadline, whose worst
  case is 117 cycles (``doc/architecture.rst``, Latency budget). The 3 cycles
  between them are the only margin. The 117 is measured by ``make
  test-latency`` on a copy with the floor lowered to 100, because the chip
  refuses a ``LATENCY`` below ``L_MIN``. Every event that reaches the deadline
  needs exactly 117, so a change of one cycle in any stage on the path from
  clu's release to out moves it, and the budget must be measured again.
- The release deadline truncates events that would otherwise be late. An event
  that reaches the Q cap with its rows held open until the TC end and many
  clusters closing at its release end loses its last stored words (their cells
  are unclustered and the Q cap flag is set). No occupancy case meets it; the
  designed cases of ``make test-latency`` and the deadline cases do.
- hst's scatter and row accumulate stage (a 32-way select and a 22-bit
  saturating add) and its smoothing stage (the 13-term phi sum and the r/z
  kernel after the store's read port) are not split. Each sits in a slice module
  (``abd_hst_scatter_bin``, ``abd_hst_smooth_bin``). Laid out whole on main's RTL
  (``make pnr UNIT=hst PART=scatter_bin`` and ``PART=smooth_bin``), with their
  controls arriving registered, they meet 360 MHz with +727.6 ps and +42.3 ps of
  setup slack at WC, the smoothing slice with little margin.
- Hierarchical synthesis maps a repeated slice once only because read_slang
  runs with ``--disable-instance-caching=false``, which its authors mark as
  experimental. Its known failure is an elaboration error, not a wrong netlist.
  The netlists of all twelve units, synthesized this way, passed ``make gate-smoke`` one at a
  time on commit cc6d0f6, and together in ``make gate-smoke-split`` on the release RTL and on
  the time-mode RTL.
- Reset crosses kept modules with more than 64 loads in the joined chip before
  placement (``make synth SYN_REPAIR=0``: 447 loads in 325 instances on the
  time-mode RTL of commit 2dde819, 380 in 309 on the release RTL), and it is
  untimed before placement. No other net of the joined chip does. Its buffer
  tree is left to the layout flow, which times reset like every other input.
- With S = 14 we count one spare cycle when three rows are open at the TC end
  and at least two for every other close, from the stage counts of hst and
  sed. These margins are not measured.
- The clu FIFO keeps its 96 words. We count at most Q + S = 54 stored words
  at S = 14, and ``test-clu`` shows a worst occupancy of 51 words.
- acc relies on the seed window cap (a cluster takes no cells once the cluster
  32 IDs above it has one) for its bank update, and on the event timing of the
  specification for its seed and end state, which holds four events, one per
  tag. An assertion fires if either is broken, and there is no fallback path.
- A lane lost alone on an empty read with two BC0 headers among its last words
  reads both streams until the pulse or the end of the window picks one, and a
  pulse on the bunch-0 word 0 read itself steers the lane's own read, so no
  second stream starts. Both are checked in lnk's unit tests only. No whole-chip
  case puts the vote on that word 0 read while two headers are held, and
  ``test-top-gapless-vote_between_two_bc0`` reads the lane's losses and status
  only to within the window of its APB reads. In the unit tests,
  ``test-lnk-two-bc0-window`` reads the losses and the status of lanes 3, 1
  and 5 of ``test-lnk-two-bc0-pulse`` on every cycle from 12 cycles before the
  BC0 slot of orbit 10 to 24 after it, and ``test-lnk-word0-pulse`` has three
  active lanes lost this way whose pulse comes on that word 0 read (lanes 3 and
  5 keep the look-alike, lane 7 the BC0 header), with the same reads. The
  steered read was reached once before, on lane 15 while it was inactive, which
  the row vote never pulses. In that run the unit generator's model counted an
  alignment loss for the inactive lane after its pulse. That cannot happen
  inside the input contract, and that part of the model was not changed.
- The pulses of the lnk unit cases judge words that the row vote could not
  judge. The packets draw each lane's ``T`` at random, so on ``SEED`` 1 to 3
  every pulse of these cases falls on a word past the lane's own TC section,
  where it carries no record to disagree with, except one pulse on seeds 2 and
  3 and the three pulses of ``test-lnk-word0-pulse``. The lane rules of
  the specification name only the judged read, not its section, so these cases
  still check them, but outside the input contract. The three pulses of
  ``test-lnk-word0-pulse`` judge word 67 of packets whose TC section fills the
  packet, and its generator stops unless the model shows that word as a TC word
  of an active, usable lane.
- The whole-chip vote window cases (``test-top-gapless-vote_*``) use one lane (4) and one judged
  word (49 of the last slot of an orbit). Besides the frames and the exact loss and header error
  counts, they read the lane's losses, status, words and packets before and after the vote and
  accept any value that the model shows over the cycles on which the core can sample the read
  (test plan, Known gaps). The loss is pinned only to lie between those reads, and the
  word and packet counts of a lane that is reading are checked only to within 30 to 51 cycles.
- No proof covers the ``pclk`` edge counts of an access near a core reset (interface
  specification, APB), because the handshake proof does not count a request that meets a reset.
  The whole-chip testbench checks the outcome of each read that it places near one from the edges
  counted after ``rst`` rises and falls, at the edges its cases reach: the second and third after
  the fall, and the second after the rise in ``test-top-apb_pclk_div32``.
- Outside the specification, an APB reset shorter than the eight ``clk`` cycles that the
  specification requires can leave the core finishing the cut access when the next request
  arrives. The request is then never taken and PREADY never comes. The handshake proof assumes
  the minimum, and no test breaks it.
- At ``pclk`` of ``clk``/32 the core samples a statistics register read about 100 cycles before
  the testbench logs the read, outside the 64-cycle window of the readout check, so
  ``test-top-apb_pclk_div32`` reads the readout statistics only while they are steady. The
  whole-chip cases run one phase of ``pclk`` against ``clk``; the proofs cover every phase.
- The cycle on which a ``LANE_STAT`` count or status changes after a loss is
  checked exactly by the lnk unit tests only, because the core cycle that samples a
  register read is not visible at the ports, and the specification gives no
  number for the fixed delay from a cause to the register. The whole-chip reads
  allow 8 cycles for it. The unit model's delay for each count and status bit is
  a number that the specification leaves free and equals the unit's, so its
  exact reads check that each delay is the same on every lane and for every
  cause they reach, not its value. The usable bit of the status trails the
  aligned bit by two cycles. The held realign, lanes two and three words
  ahead and failing held headers are covered at the top level by the
  ``test-top-gapless-*`` tests on ``top_directed_gapless``.
- bdt reads each event's epoch from a four-entry table by seq, which is enough
  for slots at least 54 cycles apart with L up to 126 but has no margin check.
- twr keeps its 86,016-bit store in flops (128 RAM wrappers of 32 x 21 bits,
  each under the macro limit). out adds twr's tower flag only to an entry that
  already holds its event, and no assertion checks that order.
- ``top_towers_full_p24`` gives every tower one to four partials instead of
  four, because 8,192 partials exceed the 6,848 record slots of a packet even at
  P = 24. Four partials on every tower are covered by ``test-twr`` as a unit
  stress beyond the packet capacity.
- The ring write queues of rdo hold four rows per bank. ``ring:prove`` shows
  that one is enough when no bank is written, or read, on two cycles in a row.
  ``abd_rdo_checker`` asserts that rule for both rings in every test and
  ``records:bmc`` proves it for the copy engine's reads. The queues were left at
  four rows.
- The record proof (``records:bmc``) is bounded at 20 cycles and ends at the
  derandomizer writes, with one tower row per event and 0, 1, 9 or 16 non-zero
  towers per group of 16. Order at the port follows from the word proof
  (``derand:prove``), so no single proof follows a record from the queue to the
  port.
- The throttle-reserve assertions of ``abd_rdo_checker`` apply only while the
  L1A sender obeys throttle ``THROTTLE_DEPTH`` crossings late. ``test-rdo-accept``
  ignores throttle, so there they stop after its first such L1A, and the
  top-level cases run them with ``THROTTLE_DEPTH`` 0, 2 and 15 only. The depths
  between are proved at reduced sizes (``throttle:depth1`` and ``depth3``).
- The expired outcome of an L1A cannot occur with ``L1A_LATENCY`` up to 1000
  and ``R = 12288``, and an overflow caused by the copy backlog alone is not
  reached by any test. ``throttle:decision`` proves every acceptance outcome
  against the specified rules at reduced sizes, where both occur.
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
  together and was not written. Rows 6, 11 and 50 are proved equivalent by
  eqy inside ``make mutants``.
- The mutant table holds 48 rows, 31 in control logic and 17 in data logic by the
  table's name rule, not half and half (the eight time-mode rows are half and
  half), because the first draws used a rule that missed register names with
  underscores and rows are never removed for that. Row 18 left the table when its
  line moved into the carry-save tree that hst and out now share
  (``rtl/common/abd_csa_tree.v``), and no row was drawn in its place, and rows 9
  and 21 left in the same way when the unit sizes became parameters
  (``dv/mutants/README.rst``). Beside the eight time-mode rows, the rows beyond
  the first 30 are the shares of twr, bdt and the readout of rdo, the replacements
  of two rows whose line was gone or did not build, and one hst row drawn when an
  out-of-memory build failure was first taken for a mutant that does not build
  (the old row was kept and is killed).
- The APB master of the testbench drives the bus from the falling edge of
  ``pclk``. When it ended one access and set up the next in the same time step
  with nonblocking assignments, Verilator 5.052 applied them out of order and
  the setup phase was lost, which showed as an access without PREADY about once
  in 500 accesses. The exact trigger inside Verilator was not pinned down.
- The whole-chip loaded readout case (``test-top-rdo_loaded_p6``) sends 153
  L1As, 35 of them full records. The runs of 2,000 L1As per case are the
  rdo-alone soak runs of ``make soak-readout``, outside CI. Their testbench takes
  the cycles on which rdo receives the L1A, the crossing phase and the schedule
  strobes from the architecture notes, because the specification gives only the
  chip's ports.
- Five branch arms are reached by no test: the unp dropped-record counter and
  the time lane check-error counter held at ``0xFFFFFFFF`` (each needs 2^32
  events), and the lnk lane's implicit arm for a pick of the second stream
  whose word 0 is neither in the usable nor in the out stage. That arm is dead,
  because a second stream starts only on a bunch-0 word 0 read, and
  ``second_word0_placed`` in the lnk checker asserts it. It was left in the RTL,
  which was synthesized and laid out with it. Out's late-frame qualify and
  count are reached by no test either, because the release deadline keeps every
  event within 117 cycles and a ``LATENCY`` below 120 is refused. They are
  reached on a copy with ``L_MIN`` lowered (``make test-latency`` there). The
  ``.ci/run`` of commit aa611b9 left these five arms unhit, with four arms and ten lines of two constant functions that
  the coverage exclusions missed (``make coverage``,
  ``build/coverage/missed_branches.txt``). Those functions are now excluded, and
  the ``.ci/run`` of commits 118dd0f, c63cd8e and 7b9ad2f left only the five arms unhit.
- hst, twr, lnk, acc and rdo hold register copies of controls that would
  otherwise drive many kept slices, banks or lanes from one register. Each copy
  loads the same next-state value as the register it stands for, and the
  unit's checker asserts on every cycle that the copies are equal. Yosys keeps
  the copies only because their always blocks carry ``keep`` and every copy of
  a single bit is a register of its own, and no check of the netlist counts the
  copy flops after synthesis.

Missing figures
---------------

- The joined chip has no timing figure after ``repair_design``. On commit
  cc6d0f6 its timing with the repair ran alone at 16 to 17 GB and was stopped by
  the target's limit of 5,400 s after about 84 minutes in ``repair_design``. The
  same netlist timed without the repair (``make synth-timing SYN_REPAIR=0``) met
  360 MHz at WC before placement with +307.3 ps and no failing endpoint, and so
  do the joined chips of the release RTL (``make synth SYN_REPAIR=0`` on commit
  9bf5669, +307.3 ps) and of the time-mode RTL (commit 2dde819, +306.9 ps),
  whose runs with the repair were not made. Every unit alone meets 360 MHz after
  the repair (``syn/README.rst``, Units and Full chip). No target is missed by a
  measured figure. The full chip has no figure after placement.
