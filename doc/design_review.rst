Design review
=============

The plan was reviewed against the requirements before design work began, and
again later from the requirements and the plan alone. Each row gives the failing
case as found, its severity, the fix now in the design or the specification, and
the test or run that covers it. A covering test named here exists in the
repository; where it does not exist yet the row says so. Rows 22 to 25 come
from a review of the time mode against the requirements and the plan, by
reading, before its RTL was written, and rows 26 to 31 from the same kind of
review of the split mode.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Lanes tied to phi slices with lockstep rows cannot carry a localized
       shower: 84 cells of two rows in one lane's columns need 146 slots
       against 104 at P = 6.
     - high
     - Records travel on any lane; the input is only row-ordered; hst sorts and
       merges each cycle, clu searches a 32-seed window, acc merges by cluster.
     - ``test-top-showers_p6`` and ``test-top-occupancy_p6``, ``_p12``, ``_p24`` (full occupancy, every record accepted, every word compared)
   * - 2
     - A word released on row count alone reaches clu about 12 cycles before
       the seeds of row h+3 exist, so a cell whose nearest seed is three rows
       ahead joins a farther seed.
     - high
     - A word of release row g is releasable S cycles after row g+5 closes, or
       S cycles after the TC end; the storage cap uses the same definition.
     - ``test-clu`` directed case: the only candidate three rows ahead while rows advance two per word
   * - 3
     - With 32 seeds on rows 20 and 28, one word closes clusters 0 to 31 and
       opens 32 to 63 in the same 32 banks while prp takes four per cycle.
     - high
     - Cluster store for all 128 clusters of two events; closing only marks;
       prp reads four consecutive IDs per cycle; forwarding by full ID.
     - ``test-acc`` with s = 0, 4 and 30, and ``test-top-latency_p6`` and ``_p12`` (128 seeds closing in bursts)
   * - 4
     - At P = 6, L = 126, N = 53, event k+2 writes its first records into the
       two-entry result store while frame k is still being sent.
     - high
     - Result store and key sets indexed by the slot sequence number modulo 4.
     - ``test-top-back_to_back_p6`` (L = 126, N = 53), ``test-top-back_to_back_p12`` (N = 107) and ``test-out``
   * - 5
     - Reaching 64 rows in 52 words at P = 6 needs cycles that close two rows
       while two rows are read, four accesses to one single-port bank.
     - medium
     - Histogram store banked by row parity, one write and one read per bank
       per cycle, each bank built from 1R1W register-file macros (row 16).
     - ``test-hst`` (a P = 6 event visiting 64 rows in 32 words)
   * - 6
     - With a reference lane defining the rows, one slipped word on that lane
       drops every other lane's records.
     - high
     - The row pair and the row close are voted among the usable lanes; records
       outside the pair are dropped and counted; a lane that disagrees on four
       cycles is declared misaligned. The sender's row rules hold for any set of
       voting lanes, so a lost lane cannot put the sender and the chip out of
       step.
     - ``test-top-lane_slip`` (lane 0 slips a word in its TC section), ``test-unp``,
       and ``test-top-lane_lost_15``, ``_16`` and ``_two`` (one or two lanes lost
       while the sender fills every active lane, every record of the other lanes
       accepted)
   * - 7
     - A readout ring of sixteen events is overwritten long before an L1A
       arrives, and a queued copy can read the next event under old tags.
     - high
     - Word-addressed ring sized for 512 crossings at P = 6 plus the copy
       queue; an event is held only if it stays intact until its copy ends,
       decided at acceptance.
     - ``test-top-rdo_node_events_p6`` (L1A latency 512, L1As on consecutive node events, every record full), ``test-top-rdo_l1a_latency1000`` (the same at the L1A latency limit of 1000), ``test-rdo-accept`` (acceptance decisions against the specification) and ``make formal`` task ``throttle:decision`` (every outcome, expired and overflow included, at reduced sizes). No simulation reaches an expired record, which cannot occur with the specified ranges.
   * - 8
     - An APB access cut by a reset of one domain has no defined outcome, and
       the first access after a reset can see a stale acknowledge.
     - medium
     - Resets synchronized into the other domain, the core waits for an idle
       request, the APB side for an idle acknowledge, PSLVERR while the core
       is in reset, and a status bit for a cut access.
     - ``test-rdo`` and ``test-top-resets`` (each reset alone, in mid-traffic, a cut write, the first access after each reset)
   * - 9
     - Eighteen-bit tower sums need 576 readout words per event against 512,
       and a 4096-word derandomizer throttles on every full record.
     - medium
     - Tower sums saturated to 16 bits in the readout and flagged; an
       8192-word derandomizer.
     - ``test-top-towers_full_p24`` (saturated towers in dense sections), ``test-top-rdo_duty_p*`` (throttle duty at 750 kHz) and ``make soak-readout`` (2,000 L1As with full packets at P = 6, 12 and 24, rdo alone)
   * - 10
     - The tower section cannot carry 2048 towers with four partials each at
       P = 6, and nothing says what happens beyond.
     - high
     - Partials zero-suppressed, TC and tower records share the packet, a fifth
       partial is dropped and flagged.
     - ``test-twr`` (fifth and sixth partials on one tower, four partials on every tower)
   * - 11
     - The latency budget omits the prp backlog: up to 74 clusters queued at
       the last close are about 19 cycles of intake.
     - medium
     - Budget recomputed at about 113 cycles against 126; L_MIN is measured.
       The budget later proved short for events at the Q cap whose clusters
       all close at the release end (about 145 cycles), so clu's release now
       ends by a deadline that bounds the work left, and the worst case is
       117 cycles against L_MIN = 120.
     - ``test-top-latency_p6`` and ``_p12``, ``test-top-deadline_q_cap_p8``,
       ``test-top-late_backlog_p6``, ``test-clu`` (deadline events), and ``make
       test-latency``, which measures L_MIN on these and the worst cases
       ``latency_worst_p6``, ``_p8`` and ``_p12``
   * - 12
     - One faulty lane in mid-row showing the next row cannot be told from a
       legal lone record: accepting the pair closes the row and drops the good
       lanes' cells, rejecting it drops a legal cell.
     - high
     - A three-row window with the pair chosen by lane counts, and rows closed
       only by a majority of voting lanes on their slot 1 rows, so a lone
       record is accepted without closing its row.
     - ``test-unp`` (a lone record in the next row, a faulty lane in mid-row)
   * - 13
     - At P = 6, N = 53, L = 126, L1A latency 512, a burst of four L1As
       outlives the ring while throttle stays low, so a valid L1A gets a short
       record.
     - high
     - The ring retention R is 12288 cycles, above the L1A latency plus (D + 1)
       longest copies for every D, and the backlog term of throttle keeps
       every held copy inside it.
     - ``test-top-rdo_node_events_p6`` (P = 6, N = 53, L = 126, L1A latency 512),
       ``test-top-rdo_l1a_latency1000`` (L1A latency 1000) and
       ``test-top-rdo_depth0``, ``_depth15`` (``THROTTLE_DEPTH`` 0 and 15)
   * - 14
     - RESYNC has no defined effect; clearing the event counter makes the next
       event share an out store entry with an event still being sent.
     - high
     - RESYNC clears only the L1A event counter; every per-event store is
       indexed by the slot sequence number, which RESYNC does not clear.
     - ``test-tfc`` (RESYNC with events in flight and with an L1A in the same slot) and ``test-top-l1a_resync``
   * - 15
     - Keeping the eight lowest seed indices can drop the nearest seed, so a
       cell joins a seed at squared distance 2 instead of 1.
     - medium
     - The eight nearest qualifying seeds are kept, ties to the lower ID, so
       the cell always joins the nearest seed.
     - ``test-clu`` (eleven candidates in a cell's radius) and the model self-test (nearest seed against the literal eight-candidate rule)
   * - 16
     - Rows close two per cycle and the row engine reads two rows per cycle a
       fixed lag behind, so with banking by row parity alone each single-port
       macro of the histogram store sees a write and a read in one cycle for
       most of an event.
     - high
     - Two banks by row parity, each of 1R1W register-file macros holding both
       ping-pong halves. A row is written in the cycle after it closes and read
       in the next one, so each bank takes at most one write and one read per
       cycle. S, counted from the closing word's entry into hst, grows from 12
       to 14, and Q and the clu FIFO depth are unchanged.
     - ``test-hst`` (two rows close on each of 32 cycles, 16 cells per row) with
       the store assertions of ``abd_hst_checker`` (one access per bank port per
       cycle, every row read once and only after its write)
   * - 17
     - Dense readout packets of at least 519 words cannot keep up with L1As
       480 cycles apart on average, so throttle stays high for most of a run
       even at zero occupancy.
     - high
     - The tower section is sparse or dense, whichever is shorter, with a
       header bit; the non-zero count is kept per event so the exact size is
       known at acceptance.
     - ``test-top-rdo_duty_p6_*``, ``_p12_*``, ``_p24_*`` (750 kHz Poisson L1As
       from empty to full occupancy), ``test-top-rdo_loaded_p6`` (full packets,
       sink ready one cycle in four with long stalls), ``make soak-readout``
       (2,000 L1As each at P = 6, 12 and 24 under the same backpressure) and
       ``make throttle-duty``; ``make formal`` task ``records:bmc`` (sparse and
       dense records written with exactly the length fixed at acceptance)
   * - 18
     - At P = 6 an event's 2048 sums arrive every 54 cycles, which a 256-bit
       ring and 32 tower banks cannot absorb.
     - high
     - A 1024-bit tower ring beside the 256-bit frame ring, and twr with 64
       banks draining 64 towers per cycle.
     - ``test-twr`` (ten back-to-back events at P = 6) and ``test-top-towers_p6``
   * - 19
     - A separate short-record queue overflows after a full copy at P = 24,
       N = 128, with L1As on each following crossing while throttle is low.
     - high
     - One ordered queue for full and short records, counted by throttle.
     - ``test-top-rdo_full_copy_p24``; ``make formal`` tasks
       ``throttle:depth0``, ``depth1``, ``depth3`` and ``depth15`` (any mix of
       short and full records from a sender within D, no refusal and no
       overflow record), and the same assertions in ``abd_rdo_checker``
   * - 20
     - Queued copies outlive the ring while throttle stays low, and a sparse
       copy's stalls make its copy time unknown at acceptance.
     - medium
     - Each event's exact copy time is kept in the pointer table, the retention
       covers the L1A latency plus (D + 1) longest copies, and throttle has a
       copy-backlog term.
     - ``test-top-rdo_node_events_p6`` and ``test-rdo-readout`` (copy times
       against the specification, including the worst carry patterns); ``make
       formal`` tasks ``throttle:depth*`` (every full copy ends within R of its
       frame header), ``throttle:decision`` (every acceptance decision as
       specified, for any sender) and ``ring:prove`` (a ring write waits at
       most one cycle and is never lost)
   * - 21
     - A commit lowering N or P shrinks the throttle reserve while L1As still
       select old events with larger packets, so a sender within D gets an
       overflow record.
     - medium
     - The reserve and the longest copy are the absolute maxima (N = 128).
     - ``test-top-rdo_commit_lower`` (N and P lowered with L1As at the
       throttle limit, no overflow record); ``make formal`` tasks
       ``throttle:depth*`` (every L1A may select a packet of M_MAX words and a
       copy of C_MAX cycles, whatever the configuration)
   * - 22
     - In time mode a ToA is matched to its record only by word position. At
       P = 12 a word lost on time lane 12 without a loss of alignment pairs
       record word w of lanes 0 to 2 with time word w + 1 for the rest of the
       event, so 420 records take their neighbours' ToA, and a record lane that
       slips inside a dense shower is missed by the vote in the same way.
     - high
     - Bits 61:60 of each time word carry the word index mod 4 and bits 63:62 a
       parity fold of the group's three record words. unp checks both on every
       time word (the fold only while the three record lanes are usable), and a
       failure untimes the group to the end of the event, counts on the time
       lane and sets it in the event's lanes with an error.
     - ``test-top-time_lane_faults`` (a word lost on a time lane and one lost on
       a record lane inside a dense event, every word compared with the model)
       and ``test-top-time_lane_mask`` (a masked record lane whose group stays
       timed); ``test-unp`` (index and fold failures, lanes masked and lost)
   * - 23
     - The plan took each ToA from the stored lane word at release, but the clu
       FIFO stores unpacked cells and unp never unpacks time words, so every
       cluster would have ``Et = 0``, and the lane state that decides whether
       a record is timed is gone by release.
     - medium
     - unp forms each record's ToA on arrival and it travels with the cell. In
       a time-mode word the payload of cell slots 24 to 31 holds the 24 ToA
       fields, with the word's epoch selecting the layout.
     - ``test-top-time_occupancy_p6``, ``_p12``, ``_p24`` (clusters with timed
       cells compared with the model), ``test-top-time_mode_change`` (time
       mode set and cleared, old-epoch words in the clu FIFO at the clear) and
       ``test-top-time_mode_change_full`` (old-epoch words in the FIFO at both
       commits); ``test-clu`` (both layouts in the FIFO at once)
   * - 24
     - Time mode cannot carry 288 records per crossing: 288 timed records need
       12,096 bits per crossing and 16 lanes carry 9,216.
     - medium
     - A limit of the mode, not a change of the target: time mode carries 216
       records per crossing on 12 record lanes, stated in the specification
       and the README, and the 288-per-crossing target stands with time mode
       clear.
     - ``test-top-occupancy_p6``, ``_p12``, ``_p24`` (288 per crossing, time
       mode clear) and ``test-top-time_occupancy_p6``, ``_p12``, ``_p24`` (216
       per crossing); the 2,000-event cases of both in ``make soak``
   * - 25
     - The growth of the acc cluster store was miscounted: the 381-bit bank
       word already fills nine 46-bit macros, and ``E*t`` needs its own held
       carry, so the word grows to 450 bits and each bank needs a tenth macro.
     - low
     - The bank word is 450 bits in ten ``fakeregfile_32x46`` macros per bank,
       320 in all, and the open-cluster registers grow to match.
     - ``make synth UNIT=acc`` (320 macros) and ``make pnr UNIT=acc`` (32
       macros at its layout size, routed and met at both corners), see
       ``syn/README.rst``
   * - 26
     - The first split rule divided the two seed weights by restoring division
       on 13-bit remainders after a 22 x 8 weight multiply, a 31-bit sum and a
       normalizing shift. At one subtract per stage that is 12 stages, which with
       acc's add takes L_MIN from 115 to 128, past the limit of 126.
     - high
     - The weights are compared in the log domain. sed gives each seed ``G`` in
       sixteenths of log2 of its smoothed value, the attenuation table is in the
       same unit, a 128-entry constant table gives the fraction from the
       difference, and each part is one 16 x 9 multiply. clu adds 4 stages with
       the two-nearest search and acc 1, so L_MIN is 120.
     - The stage table of the split path in ``doc/architecture.rst``;
       ``make test-latency`` with split mode and time mode in all four
       combinations; ``make synth UNIT=sed``, ``clu`` and ``acc`` (not yet run
       on the split RTL, see ``doc/known_issues.rst``)
   * - 27
     - With the first rule, seeds of ``A1 = 1,006,908`` at squared distance 1
       and ``A2 = 1,896,177`` at 2 and a cell of ``E = 65,200`` gave
       ``f = 98`` against 99.03 exact and ``E1`` 273.5 below the exact share,
       past the bound of 255.7, because flooring the fraction and truncating the
       weights erred the same way.
     - high
     - ``f`` is rounded from a table of the exact function of the difference,
       so ``|E1 - E / (1 + 2^(-D/16))| <= E / 512 + 1``, and the log of the seed
       value is bounded on its own (``|G / 16 - log2(A)| <= 0.06``).
     - ``test-clu-split`` (every ``D`` from -607 to 607 and at least 20,000
       shared cells against double precision), ``test-sed-weight`` (every
       ``A`` from 0 to 2^22 - 1), ``test-model`` (the rule itself over every
       ``A`` and 20,000 shared cells of model events)
   * - 28
     - A merged entry of 32 cells' ``E*y^2`` is 37 bits, so adding the primary
       and the secondary entry of one bank is a 38-bit add, past the one 32-bit
       add a stage may hold.
     - medium
     - The per-bank add adds the sums above 32 bits in two halves and holds
       the carry of the low half, like the bank's own sums, so it takes one
       stage, which is counted in the latency.
     - ``test-acc`` (both merged sets on every bank, sums against the model);
       ``make synth UNIT=acc`` and ``make pnr UNIT=acc`` (not yet run on the
       split RTL)
   * - 29
     - The plan claimed release 1.0 unchanged in every setting while L_MIN
       grows: ``LATENCY = 118`` is legal on release 1.0 and refused once the
       split stages are in the pipeline, whatever the split mode.
     - medium
     - The specification and the README state that L_MIN grows from 115 to 120
       in every mode; with split mode clear the records are unchanged.
     - ``make test-latency`` (L_MIN in the four mode combinations), ``test-rdo``
       (a write of ``L_MIN - 1`` refused, ``L_MIN`` taken), the latency changes of
       ``test-top-mode_change``
   * - 30
     - In split mode a shared cell counts in two clusters, so a check of the
       requirement that each cell joins at most one cluster fails on the first
       shared cell.
     - medium
     - A decision, not a weakening: the invariant holds and is checked with
       split mode clear, the reset state. In split mode the checker asserts
       that a cell's energy goes to at most two clusters in two parts whose sum
       is the cell's energy. The specification and the README say so.
     - ``abd_ctp_split_checker`` and ``abd_clu_checker`` in every whole-chip
       and clu test; ``test-top-split_showers`` and the split occupancy cases
       (shared cells compared with the model)
   * - 31
     - With the first rule and a table cut to zero beyond some distance, a cell
       whose two nearest seeds both weighed 0 went whole to s1, against the
       sentence that such seeds take no part.
     - low
     - The log-domain table has no zero weight, and the rule alone decides: a
       difference of 128 or more gives the whole cell to the heavier seed, s1
       or s2.
     - ``test-clu-split`` and ``test-clu`` (``D`` at -128, -127, 0, 127 and
       128, whole cells to s2)

