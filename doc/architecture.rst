Abingdon-CTP design notes
=========================

The chip processes one time-multiplexed event every P crossings as a fixed
pipeline. Nothing in the datapath waits on data: every unit runs on the schedule
that tfc derives from fast control, and every bus between units carries its
event's slot sequence number and epoch bit with it, so a unit needs no schedule
of its own beyond its pipeline depth. A unit that missed its deadline would show
as the late flag in the frame header, and the tests assert that it never fires.

Data flow
---------

- lnk reads the 16 deskew FIFOs in lockstep on the schedule, checks headers and
  CRCs and hands whole read cycles to unp.
- unp votes the cycle's row pair among the usable lanes, drops what falls
  outside it, calibrates and weights every cell and computes its histogram
  energy. It also carries the event-level information (tags, totals, lane
  flags) straight to out.
- hst sorts and merges each cycle's cells, adds them into two row accumulators,
  writes closed rows into the ping-pong histogram store and smooths two rows per
  cycle behind the fill. sed finds and numbers the seeds and streams them to clu
  and acc.
- clu holds each cycle's cells (a word) until every seed it can reach is final,
  then assigns all 32 cells of the word to their nearest seed in one cycle.
- acc merges one word's contributions by cluster and updates the cluster store,
  then sends closed clusters to prp four per cycle in ID order.
- prp computes the properties on four paths, bdt adds the tree score, and out
  ranks the clusters as they arrive and packs the frame L cycles after the last
  input word.
- twr adds the tower partials that unp unpacks into a ping-pong tower store and
  streams each event's sums to rdo during the next period.
- rdo holds the APB slave, the register file and the configuration port that
  writes every table in the units. It also keeps every sent frame and its tower
  sums in two rings, takes L1As into one ordered queue, copies full records into
  the derandomizer and sends them as packets with a CRC, and drives throttle.

Latency budget
--------------

The work after an event's last input word is bounded by clu's release deadline
(``K = 42``, specified under the cell release in ``doc/interface.rst``). The
deadline ends the release early enough that the last group of four clusters
leaves clu's emulation of the hand-off by ``E + K + 1``, with ``E = 9P - 2 + S``,
whatever the occupancy. The rest of the path is a fixed pipeline, so the budget
below, in cycles after the last input word, is exact for every input.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - last input word to cycle ``E`` at clu's release decision (lnk, unp, the
       TC end on its way to clu, and ``S``)
     - 23
   * - release and hand-off within the deadline, ``K + 1``
     - 43
   * - release decision to the banks of acc (clu's candidate pipeline and split
       stages, acc's sort, merge, route and pair sum)
     - 20
   * - close to the hand-off of a group, and the hand-off of the last group
     - 5
   * - prp
     - 13
   * - bdt and out: the last cluster reaches out 9 cycles before the header
     - 9
   * - the rest of the measured figure (registers at the unit boundaries)
     - 4
   * - worst case
     - 117
   * - ``L_MIN``, with a margin of 3 cycles
     - 120

``make test-latency`` measures it. With ``L_MIN`` lowered to 100 on a copy of
the design, every case that reaches the deadline (the worst cases at P = 6, 8
and 12, the Q cap cases at P = 8 and P = 6 and the dense last rows at P = 12 in
all four modes) passes at L = 117 and fails at L = 116, and no other case needs
more than 106 at P = 6. The limit is 126.

Timing, fast control and lanes
------------------------------

tfc registers the fast-control port, so every crossing is seen one cycle after
its port cycle T(b) and every schedule output is a register. Word 0 of a slot
and ``phase0`` are strobed at T(b) + 2, and ``frm_start`` at T(b) + 9P + L - 5.
Frame starts wait in a four-entry queue keyed by a 10-bit due time, and the frame
end recorded per epoch tells when the old bank is free. The transition gap is
recomputed every cycle in four stages from both banks and the end of the last
slot. Division by nine is a multiply by 57 and a shift, which is exact below 512.

lnk holds 16 deskew FIFOs of 32 x 64 bits in flops behind ``abd_ram_1r1w``. We
decide on each lane word three cycles after it arrives, so a word is read only if
it arrived two cycles before its read, and an aligned lane pops a word on every
cycle. The header check and the 64-bit CRC step (a constant XOR matrix, at most
52 terms and six XOR levels per bit) follow the RAM read. T_max takes two stages,
and ``m_lnk`` leaves four cycles after the read strobe.

The row vote's pulse comes five cycles after the judged read, so each lane keeps
four cycles of pointer history and hunts the entries written since that read,
which a pop does not erase. Every arriving word is written, also while a lane
hunts. A lane that loses alignment by itself within those cycles holds the first
BC0 header among its last four words and may align on it at a bunch-0 word 0.
That alignment stands only if the pulse comes, and it is hidden from the status
until then. Without a pulse the lane falls back to the hunt from its loss.

The held header is the right one only for a pulse that judges a read before it.
When a later BC0 header was written before that word 0, ``abd_lnk_second`` reads
the later header's stream as well, from its own copy of the last eight FIFO
writes (8 x 64 bits per lane), and carries it through a header check and its own
usable and out stages. The pulse takes that stream when the hunt from the judged
read finds the later header first, and the end of the window takes it when the
later header is the first written since the loss. Either pick moves the lane's
read pointer onto the stream and replaces the held words in whichever stage the
stream's word 0 has reached. Any other outcome drops it. The CRC that runs one
word behind is free in this window, so the stream uses it. A pulse on the
bunch-0 word 0 read itself steers the lane's own read, so no stream starts
then.

Unpacker
--------

The unpacker is a five-stage pipeline with a fixed latency of five cycles per
word. The first stage holds the only loop: the open row, compared with every
slot 1 row, two 16-bit popcounts, the majority compare and an add of 0 to 2.
Pair selection, acceptance, the disagreement counters and the lane mask sit in
the same stage, because a misaligned lane must leave the vote on the next word.
Each later stage holds one multiply (E1, then E, then H) together with the table
lookup for the next one. The weighted total is summed in fours over two stages
and accumulated one word behind the output, which is safe because the CRC word
carries no records. The tables (47 gains and regions, 4 weights, 64 prescales)
are double-banked in about 2,400 flops, so 32 cells a cycle read them without RAM
ports.

Register file
-------------

The register file lives in the core domain behind one four-phase request and
acknowledge. The APB side holds its request until the transfer completes and
reports its own view of a core reset back. The core takes a request only after
that view has risen and fallen, so an access answered with PSLVERR is never
performed.

Histogram and seeds
-------------------

We merge each cycle's 32 cells by {row of the pair, phi} without sorting them: one
stage compares every pair of cells, the next forms each bin's total as a
carry-save tree over its matching cells, and a third adds the two halves. The
merged entries are scattered into three 192-bin row accumulators indexed by row
mod 3. Three are needed because a pair {o+1, o+2} can arrive while row o is
still open. A closed row, up to two per cycle, is written into the histogram
store in the cycle after it closes, and the accumulator restarts from zero for
the row three above.

* Phi smoothing is a Wallace tree over the 13 shifted neighbours kept in
  carry-save form, and the r/z kernel adds three carry-save rows with one
  carry-propagate adder, so both take one stage.
* sed tests the 3x3 neighbourhood in one stage, ranks each row's candidates by
  eight-bin groups in the next, and in the last stage applies both caps as a
  kept prefix per row and compacts up to 32 seeds.

The histogram store holds the 64 x 192 bins of two events (ping-pong by event).
It is two banks by row parity, each one ``abd_ram_1r1w`` of 64 words of 3,840
bits holding both halves, which maps to 60 ``fakeregfile_64x64`` macros. Two
rows that close together always differ in parity, and the row engine reads a row
in the cycle after its write, so each bank sees at most one write and one read
per cycle, which the hst checker asserts. Every address bit reaches the 60
macros of a bank, so each bank has its own register copy of the event half, and
its read address is registered from its write address. The row engine takes its
rows only from the store. This adds two cycles, and S is 14, counted from the
entry of a row's closing word into hst. sed uses no RAM. sed clears its stored
row below at reset and at each event end, rather than muxing the first message
into the comparators, whose select would fan out to 8,448 inputs.

The row engine takes two rows a cycle and ends an event two rows past its last
touched row. At a TC end up to three rows are open, so the engine can need three
more cycles. The next event's first TC message comes at word 1, at least three
cycles after a TC end at word ``9P - 2``, and meets the engine no earlier than its
last take, whose rows hold no cell. An event with ``T_max = 0`` instead sends its
TC end alone at word 0, only two cycles after such a TC end. It touches no row,
so the engine holds its start (sequence number, epoch and the start itself) in
registers for that one cycle, and its take follows the previous event's last take
as a word-1 start would. The start decision compares the next row with the
touched end, both registers, which equals the engine's end test while the input
is closed and keeps the take path as short as before.

The per-bin logic of hst sits in two slice modules. Neither has parameters, so
every instance is the same module and a hierarchical synthesis maps each once:

* ``abd_hst_scatter_bin`` has one instance per phi bin (192). It selects the
  merged totals of its bin in the lower and upper row of the pair and holds that
  bin of the three row accumulators with their saturating adds, as one packed
  register written every cycle. The compare of the 32 merged keys with each bin
  is decoded once in ``abd_hst_engine``, and each slice receives 32 match bits
  per row. The slot controls (accumulate, the slots of the two rows and the
  slots taken this cycle) are formed from the row engine's next state and
  registered in ``abd_hst_engine``, one copy for every eight slices, as the
  merged totals are for every 16. The hst checker compares every copy with the
  current-cycle controls.
* ``abd_hst_smooth_bin`` has one instance per bin and row lane (2 x 192). It
  receives the 13 bins centred on its own, with zeros past either end of the
  row, the half-width of its row, whether its bin and row lie inside the
  geometry, and the two rows above in carry-save form. It returns its own phi
  sum in carry-save form for the rows below and registers its smoothed bin.
  The half-width and the row's inside flag are looked up in the store's read
  cycle and registered in ``abd_hst_smooth_window``, one copy for every eight
  slices of a lane, and the bin's inside flag is registered in the slice. This
  is exact because an event's configuration bank does not change while the
  event is in flight.

The rest of the unit's logic sits in three more modules, so that every gate of
hst lies in a module that can be laid out on its own:

* ``abd_hst_merge`` merges the entries of one cycle that fall in the same bin
  and holds the register copies of the merged totals.
* ``abd_hst_engine`` holds the half-width table and its configuration read,
  the bin keys, the control delay line, the bin match decode, the row engine
  and event state, the slot control copies, the store write, the two store
  banks, the read control and read data, and the lookup of the smoothing
  controls.
* ``abd_hst_smooth_window`` holds the two-row window in carry-save form, the
  row control copies, the bins' inside flags and the output register.

``abd_hst`` and ``abd_hst_smooth`` contain only the size check, the instances
and their wiring. Note that yosys-slang copies a module for every instance
unless instance caching is enabled (``--disable-instance-caching=false``), so
the flow needs that option for the slices to be shared.

Clustering
----------

We keep each input word whole in a 96-word FIFO made of two ``abd_ram_1r1w``
instances. Positions, valid mask, pair and floor (685 bits) are read on the
release decision, and the rest of the cells (1088 bits) five cycles later, so the
search pipeline carries 20 bits per cell instead of 54. Both RAMs are written
from a register one cycle after the admission decision, which comes late from
the unp inputs and cannot also drive the write enables of the 28 macros. This is
safe because the releasable count is registered from the registered row
counters, so a word is read two cycles after its store at the earliest.

Release never searches the FIFO. Each of two event slots holds 64 counters of
stored words by release row and the open row delayed by S. The releasable count
is one registered counter read at that level, and the storage cap is stored
minus releasable. Seeds go into a 128 x 23 flop table (position and weight
``G``) and a 64-entry table of first IDs per row, written at 32 seeds per cycle
through a five-level lane rotator. A released word reads its window at
first(c-3) through a seven-level rotator. The 32 x 32 distance checks feed a
five-level tournament that keeps the nearest and the second nearest seed of each
cell, ties to the lower ID, split over three stages. Beside the compare of its
last level, the weights and the attenuations of the four finalists are looked
up, so the split module (``abd_clu_split``, three stages) takes registered
inputs. The split stages run in every mode, and the word reaches ``m_clu`` ten
cycles after its release decision, four more than without them. The last stage
(the primary and secondary part and the seed IDs) and the carry of the event end
to ``m_clu`` are in ``abd_clu_output``.

.. list-table::
   :header-rows: 1

   * - cycle
     - logic
     - widest operation
   * - 3
     - distances, first level (order of each seed pair)
     - 9-bit subtract, 5-bit add and compare
   * - 4
     - three merge levels, 16 pairs to 2
     - three 6-bit compares in series, with muxes
   * - 5
     - last merge level, weight (16:1) and attenuation (19:1) lookups
     - 6-bit compare beside the lookups
   * - 6
     - ``D`` and ``-D``, its magnitude
     - 11-bit four-term add
   * - 7
     - fraction table and its mirror
     - 128-entry table
   * - 8
     - the two rounded parts
     - 16 x 9 multiply
   * - 9
     - primary and secondary part, IDs
     - 16-bit zero test, 7-bit add

The release deadline is tested in ``abd_clu_deadline`` beside the release
decision. Each event slot counts ``t - E`` from the event's first word, loaded
with ``9P - 2 + S`` from ``P`` of its epoch's bank, and adds ``G`` from the seed
count. ``H`` is counted for the event of the send slot from the closed IDs of
its released words, which the first-ID table gives at row ``f - 3`` in the stage
of the window base. The decision on cycle ``t`` therefore sees the words
released up to ``t - 2``, which are all that ``H(t)`` depends on. From ``E`` the
test runs on every cycle on which the send slot's event holds stored words, so
a discard does not wait for a releasable word. For ``P`` from 6 to 24 the other
slot needs no test, because the event before ends by its own ``E + K + 1``, at
least 11 cycles before the next event's ``E``. A discard therefore never falls
on the end of the event before, and the event ends on the discard cycle.

A discard moves the read pointer to the slot's end pointer, and the energy of
the discarded words is the event's word energy less that of its released words,
whose sums a third ``abd_ram_1r1w`` (96 x 21 bits) keeps beside the FIFO.

The worst FIFO occupancy that ``make test-clu`` measures is 51 of 96 words.

Cluster accumulator
-------------------

We sort the clustered cells of each released word by the low five bits of their
cluster ID, which are enough because a word touches at most 32 consecutive IDs.
After the squares and the products, a segmented sum in carry-save form merges the
cells of each cluster, and a compaction and expansion network places each total
on bank ID mod 32. A word reaches the banks ten cycles after it leaves clu.

The secondary parts of shared cells take a second sort, merge and route network
of the same modules, side by side with the primary one and with the same
latency. Both sets of a word lie in its window of 32 consecutive IDs, so a bank
receives at most one entry from each, and two entries of one bank belong to one
cluster. A pair stage adds them before the bank update, the sums above 32 bits
in two halves with the carry of the low half held, so the stage holds one add of
32 bits and the pair costs one cycle. It is present in every mode, and with no
shared cell the secondary network stays empty.

Each bank holds its open cluster in a register keyed by event and ID and writes
it back to a 16 x 457 bank RAM (four events of four slots, ten
``fakeregfile_32x46`` macros) when another cluster arrives. The shared count is
kept saturated at 127 in the held cluster and the bank word. The carry-save pair
of the segmented sum is registered before its add, and totals above 32 bits are
added in two halves with the carry kept, so no stage holds an add wider than 32
bits. The seed window cap means a cluster takes no cells after the cluster 32
IDs above it has taken one, so the RAM read port serves the hand-off alone. Sums
above 32 bits keep their carry out of bit 31 until they are sent.

A cluster closes when a word whose floor passes its seed row plus 3 reaches the
banks, or at the event end. Groups of four leave in ID order, one per cycle, four
cycles after the closing update, and the event end leaves 12 cycles after clu's
event end plus one cycle per queued group.

The seed rows and counts, and the end side of the hand-off, are kept per tag
(``seq`` mod 4), like the bank RAM, so four events fit. The word side stays one
per half, because the words of an event follow the end of the event before it.
At P = 6, counted from the cycle on which an event's word 0 is on the unp bus:

- Its seed state is needed until its event end reaches the hand-off, at most
  125 cycles (a TC end at word 52, 40 stored words released from 14 cycles
  after it, 10 cycles in clu and 9 in acc).
- The seeds of the event two later can arrive after 118 cycles, those of the
  event three later after 172 cycles. Two tags would therefore not be enough at
  P = 6, and three would.
- Its end side is needed until its last group has left. Behind the hand-offs of
  the two events before it, of 33 cycles each at most, that is at most 83 cycles
  after its event end, while the event four later ends 124 cycles after it at
  the earliest.

The tag of each half's word-side event comes from a register, so the seed
state of both halves is selected ahead of the late choice of the hand-off half,
and the close test sees a two-way select there.

The repeated logic of acc is cut into slice modules so that synthesis with the
hierarchy kept can map each kind once. Every instance of a kind has the same
parameters, and what differs between instances arrives on ports. The fourteen
sums of a cell share one carry-save vector of 334 bits, in which a carry never
crosses into the next field, so one node module serves every field.

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - contents
   * - ``abd_acc_moments``
     - 64
     - squares and products of one sorted cell (stages A and B)
   * - ``abd_acc_segment_node``
     - 258
     - one 4:2 step of the segmented prefix over all fourteen sums
   * - ``abd_acc_segment_total``
     - 64
     - carry-save registers and final adds of one entry (stages C and D)
   * - ``abd_acc_route_mux``
     - 20
     - one level of the compaction or expansion network
   * - ``abd_acc_pair``
     - 32
     - sum of the primary and the secondary entry of one bank
   * - ``abd_acc_bank``
     - 32
     - held cluster, its accumulation and the bank RAM
   * - ``abd_acc_resolve``
     - 4
     - held carries added back for one output lane

The hand-off keeps one register copy of the read tag and slot for every bank,
loaded with the values of the next cycle, because a single driver cannot reach
the 32 kept bank modules within the cycle.

acc's top holds instances only. The sort masks, the unclustered energy tree,
the word side band and the bank tag copies sit in ``abd_acc_word``, so that
every gate of acc lies in a module that is laid out on its own.

Note that yosys-slang elaborates one module per instance unless instance
caching is on (``--disable-instance-caching=false``). Without it the slices are
still mapped one small module at a time, but each instance is mapped again.

Properties and output
---------------------

prp runs four identical 13-stage lanes, so a cluster group leaves 13 cycles after
it enters. Each lane normalizes E to 24 bits, refines a 256-entry seed with one
Newton step and multiplies the normalized sums by the 20-bit reciprocal in four
partial products. The widths are formed from the exact numerator E*S2 - S1^2
(twelve 16 x 16 limb products, a carry-save tree and a carry-select add), scaled by
the exponent of E and passed through eight radix-4 root digits. No stage holds
more than one 16 x 16 multiply or one add of at most 32 bits after a carry-save
step.

out keeps four sets (seq mod 4): tags, counts and sent energy in flops, ranks and
a ranked bit per cluster, and the records in four 128 x 256 result-store banks
(ID mod 4). Each arriving group is compared with the stored energies of its event
and the ranks are updated in three cycles. The sent energy is summed three cycles
after the event end. At frame time one rank lookup per cycle addresses the store.
The last cluster must arrive 9 cycles before the frame header.

The output entry of an event (seq mod 4) is taken by the first of its clusters,
its unp tags and its prp event end, and released once the last slot of its frame
has been looked up. Every cluster is ranked on arrival, and eligibility is taken
once tags and end are both held: 128 comparisons with the threshold, a popcount
two cycles later and a carry-save sum of the sent energies three cycles after
that. Eligible clusters are the leading ranks.

Time mode
---------

Time mode adds an energy-weighted cluster time from the front end's time of
arrival. With ``TIME_MODE`` clear every unit behaves as it did before, so the
time path only has to be correct in a time-mode event and silent in any other.

- unp forms each record's ToA on arrival, because the lane state that decides
  whether a record is timed (time lane usable, inside its TC section, group not
  failed) is gone by the time clu releases the word. ``abd_unp_time`` folds the
  three record words of each group and compares the word index in stage 1,
  beside the vote, and keeps one failed bit per group for the event. The vote
  drops the time lanes from the voting set, and the ToA of each cell travels
  with the time lane's word that the pipeline already carries, so no stage is
  added.
- clu stores the 24 ToA fields of a time-mode word in the payload RAM of cell
  slots 24 to 31, which never hold a cell in time mode (8 x 34 bits against 240
  needed), so neither RAM grows. The word's epoch selects the layout at the write
  and at the release. This is safe because a bank keeps its values until the last
  frame of its epoch has ended, long after its words have left clu.
- acc treats ``Et`` and ``E*t`` as two more sums. Stage B of the moments forms
  them with one 16 x 10 multiply, and ``E*t`` keeps a held carry like the other
  sums above 32 bits. The held cluster and the bank word grow from 381 to 450
  bits, so each bank takes ten ``fakeregfile_32x46`` macros instead of nine, 320
  in all.
- prp runs a second reciprocal on ``Et`` beside the one on ``E`` in each lane,
  with its own copy of the table, and a ratio path like the means with
  ``k = 14``. It adds no stage.
- bdt passes the new record bits through, and out writes the event's
  ``TIME_MODE`` into the frame header.

The ToA bus between the units carries the ToA of a timed cell and 0 otherwise,
so a cell is timed exactly when its ToA on the bus is not 0 and no separate timed
bit is needed.

Time mode carries 216 records per crossing instead of 288, because four of the
16 lanes carry time words. The 288-per-crossing target stands with time mode
clear.

Split mode
----------

Split mode shares a cell within reach of two seeds between them by a weight of
each seed, its smoothed value attenuated by the distance. The weights are
compared in the log domain, so the whole rule is table lookups, small adds and
one 16 x 9 multiply per part, and no divide. The split stages are in the
pipeline in every mode, so ``L_MIN`` rose from 115 to 120 for every mode, and
with ``SPLIT_MODE`` clear every record is unchanged.

- sed computes ``G`` for every candidate bin beside the local-maximum test
  (leading one and six-bit fraction) and the rank stage (the 64-entry table and
  the add), and hands it out with the kept seeds, so S and the seed bus timing
  are unchanged. Doing it per kept seed would need one more stage on the seed
  bus, because a seed's slot is known only at the end of the last stage.
- clu keeps ``G`` beside each seed in its table and window, keeps the two nearest
  seeds in its tournament and computes the parts in ``abd_clu_split``, as in the
  table under Clustering. It adds four cycles.
- acc sorts, merges and routes the secondary parts in a second network beside
  the first, adds the two entries of a bank in one pair stage and keeps the
  shared count saturated at 127 in the bank word (457 of the 460 bits of its ten
  macros). It adds one cycle.
- prp carries the shared count beside the energy and the cell count into the
  record, and out writes the event's ``SPLIT_MODE`` into the frame header.

Every stage of the split path holds at most one add of 32 bits or one 16 x 16
multiply:

.. list-table::
   :header-rows: 1

   * - unit, stage
     - logic
     - widest operation
   * - sed, local maximum
     - leading one of the 22-bit S2 and six-bit fraction select
     - five-level shift
   * - sed, rank
     - 64-entry ``LOG2_FRAC`` table and ``16 x msb`` added
     - 9-bit add
   * - clu, cycles 3 to 5
     - two-nearest tournament, weight and attenuation lookups
     - 6-bit compares and muxes
   * - clu, cycle 6
     - ``D`` and ``-D``
     - 11-bit four-term add
   * - clu, cycle 7
     - ``F`` and ``256 - F``
     - 128-entry table
   * - clu, cycle 8
     - ``E1`` and ``E2``, each rounded
     - 16 x 9 multiply
   * - clu, cycle 9
     - primary and secondary part, IDs
     - 16-bit zero test, 7-bit add
   * - acc, pair
     - primary plus secondary entry of a bank
     - 32-bit add, the high halves of the wide sums beside it

The parts are ``E1 = (E * f + 128) >> 8`` and ``E2 = (E * (256 - f) + 127) >>
8``. The two products add to ``256 E + 255``, and their low bytes together can
only make 255, so ``E1 + E2 = E`` without a subtraction after the multiply.

Trees
-----

bdt sits between prp and out and delays the whole prp bus by six cycles, so
records and event ends keep their order. Stages 1 to 4 each evaluate one tree
level for the four clusters of a cycle and all 32 trees: a 12-way feature
select, a 16-bit compare and the next node index. Stage 4 also picks the leaf,
stage 5 adds the leaves in groups of eight and stage 6 adds the four groups and
saturates. The tables of both banks are flops, about 31,000 of them, and every
level reads the bank of its own event's epoch, which bdt keeps in a four-entry
table by seq filled from the first-word strobe.

Towers
------

twr keeps two halves of 2,048 sums of 18 bits in 64 banks by tower index mod 64.
A slot of the unp bus always carries towers of the same two banks, so the 32
partials of a cycle meet in no bank, and each slot owns its banks outright. A
read-modify-write with forwarding takes a tower's partials on consecutive
cycles, and a count per tower drops the fifth. Instead of sweeping a half clear,
every entry has an empty flag that the drain and a core reset set, so an event
that starts right after a reset gets complete sums. The drain reads 64 towers a
cycle, saturates them to 16 bits, counts the non-zero ones and sends row ``r``
``4 + r`` cycles after the event's last word.

Readout
-------

rdo taps the output port and writes each frame's header and sent records into
the frame ring, and takes twr's rows into the tower ring at slot ``seq mod 256``.
Both rings are single-port macros in two banks by row parity. A write that meets
a copy read on its bank waits in a short queue, so reads never wait. While the
tower rows arrive, rdo counts the non-zero towers of every group of 16 and
computes the sparse decision, the payload size and the exact copy time, which go
into a pointer table indexed by crossing modulo 1024 with a crossing tag.

An L1A is looked up in the pointer table on the cycles after its slot, decided
on cycle ``t0 + 5`` from the state at ``t0 + 3`` and pushed into a 16-entry queue
with its header and tag words already formed. A separate copy schedule in the
acceptance logic follows the specified timing exactly, so ``Q`` and ``B`` are
counted from the definition rather than from the engine, and the checker asserts
that the engine takes each record on that very cycle. Throttle is formed at
``t0 + 7`` from three compares against limits that are recomputed every cycle from
the active bank.

The copy engine is paced by each record's copy time. It writes up to four
consecutive words a cycle into the derandomizer, four 2048 x 64 banks by word
address mod 4 built from register-file macros, and compacts sparse towers 16 per
cycle with a carry of one entry between groups. The packetizer reads one word a
cycle through a four-entry fetch buffer, so the sink's ready reaches no RAM pin,
and computes the CRC with the same 64-bit step as the lanes.

Top-level testbench
-------------------

The testbench drives ``abd_ctp`` with one bus-functional model per port group. The
lane model forms every lane packet itself from the case's transactions (records
per lane and slot, tower partials and per-lane options): header, TC and tower
sections, idle words, the CRC word, skew and the faults (CRC error, corrupted
header, slipped, dropped or late words, silence). The fast-control model sends
BC0 every orbit and L1As from a list or a seeded Poisson source that holds back
while throttle was high a set number of crossings earlier, and logs what it
sent. The APB master runs on ``pclk`` with random gaps, the output monitor checks
every frame word on its cycle against the model, and the readout sink applies
seeded backpressure, assembles packets and checks their CRC. Because the L1As
follow throttle, the readout is checked after the run: the model takes the sent
L1As and the port's transfer cycles and compares every packet word and the
throttle of every crossing. Directed lane-fault tests are task calls selected by
``+test=``. Every unit's bound checker is compiled into the top-level testbench
as well as into its own.
