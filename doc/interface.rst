Abingdon-CTP interface specification
====================================

Abingdon-CTP takes one time-multiplexed event every P bunch crossings on 16 input
lanes, forms up to 128 clusters from its trigger cells and sends a fixed-format
frame on four output lanes a fixed number of cycles after the event's last input
word. This document is what is seen at the ports and registers, given exactly
enough to build a reference model and a testbench without reading the RTL. The
shared widths and field positions are in ``rtl/abd_ctp_defs.vh``, and the
register map for software is in ``include/abd_ctp_regs.h``.

Throughout, a cycle is one period of the 360 MHz core clock, a crossing (BX) is
nine cycles, ``>>`` is an arithmetic shift that rounds toward minus infinity,
``floor`` and ``round`` act on exact rational values, and ``round(x)`` is
``floor(x + 1/2)``.

Clocks and resets
-----------------

The core runs on ``clk`` at 360 MHz, locked at nine cycles per crossing. The APB
slave runs on ``pclk``, asynchronous to ``clk``. Lanes and fast control are
synchronous to ``clk``.

Each domain has its own synchronous reset: ``rst`` (active high, core) and
``presetn`` (active low, APB). Each reset is brought into the other domain
through a two-flop synchronizer.

* Lanes and fast control are ignored on every cycle with ``rst`` high, and an APB
  access made while the core is in reset completes with PSLVERR, on the cycles
  given under APB transfers.
* The core outputs are flops with a synchronous reset, so they follow ``rst``
  one cycle late. When ``rst`` is high on cycles ``r0`` to ``r1`` (sampled high
  at the rising edges that end them), the output lanes and the readout port are
  idle (all valids low) and ``m_throttle`` is high from cycle ``r0 + 1`` through
  cycle ``r1 + 1``, the first cycle with ``rst`` low. On cycle ``r0`` the outputs
  still carry the frame word, readout word and throttle that they would carry
  without the reset, and a readout word with ``m_rdo_ready`` high on that cycle
  is transferred. Valids are not gated with ``rst``, to avoid a path from
  ``rst`` to every output.
* A core reset returns every configuration register and table to its reset value
  in both banks, clears every counter and statistic, unlocks the schedule and
  drops the alignment of every lane. Events in flight are lost, and a frame
  being sent stops after its word of cycle ``r0``.
* An APB reset alone does not disturb the core. The core keeps running on its
  active configuration, and the shadow set keeps its contents. After an APB
  reset, PREADY stays low for a new access until the core's acknowledge has been
  seen idle.
* An access that an APB reset cuts short took effect if and only if the core had
  sampled it. ``STATUS.CUT_SEEN`` is set when an APB reset ended a transfer in
  progress, including one whose request had not yet reached the core, and
  ``STATUS.CUT_APPLIED`` tells whether that access was performed. A transfer is
  in progress from the rising edge of ``pclk`` that samples its setup phase with
  ``presetn`` high. An access that completes with PSLVERR in its first access
  cycle because the core is in reset is never in progress. A
  cut transfer took effect if and only if both bits are set. An access that the
  core sampled and refused counts as performed. Both bits clear when ``STATUS``
  is read.
* After a core reset, the core accepts an APB request only after the APB side
  has seen the core reset both rise and fall and the request line is low, so a
  request raised before the core reset ended is completed by the APB side with
  PSLVERR and never performed, however short the core reset was.
* ``pclk`` may run at any frequency from that of ``clk`` down to ``clk``/32
  (11.25 MHz), and the layout constraints time it at the fastest. We stop at
  ``clk``/32 because the shortest core reset that the APB side is sure to see,
  two ``pclk`` periods, is already 64 cycles there, and that is the range the
  handshake proof covers. ``rst`` must be held for at least two ``pclk``
  periods and ``presetn`` for at least eight ``clk`` cycles.

Top-level ports
---------------

The top module is ``abd_ctp``. Multi-lane buses are flattened with lane ``i``
in bits ``[64*i+63:64*i]``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 360 MHz
   * - ``rst``
     - in
     - 1
     - core synchronous reset, active high
   * - ``s_lane_data``
     - in
     - 1024
     - 16 input lanes of 64 bits
   * - ``s_lane_valid``
     - in
     - 16
     - a lane word is present this cycle
   * - ``s_fc_valid``
     - in
     - 1
     - fast-control slot, asserted on phase 0 of every crossing
   * - ``s_fc_bc0``
     - in
     - 1
     - bunch-counter zero, qualified by ``s_fc_valid``
   * - ``s_fc_l1a``
     - in
     - 1
     - level-1 accept, qualified by ``s_fc_valid``
   * - ``s_fc_resync``
     - in
     - 1
     - resynchronization, qualified by ``s_fc_valid``
   * - ``m_out_data``
     - out
     - 256
     - four output lanes of 64 bits
   * - ``m_out_valid``
     - out
     - 1
     - an output frame word is present
   * - ``m_out_sof``
     - out
     - 1
     - first word (header) of a frame
   * - ``m_rdo_data``
     - out
     - 64
     - readout stream
   * - ``m_rdo_valid``
     - out
     - 1
     - readout word valid
   * - ``m_rdo_last``
     - out
     - 1
     - last word (CRC) of a readout packet
   * - ``m_rdo_ready``
     - in
     - 1
     - readout sink ready
   * - ``m_throttle``
     - out
     - 1
     - throttle, registered, changes only on phase 0 outside a core reset
   * - ``pclk``
     - in
     - 1
     - APB clock
   * - ``presetn``
     - in
     - 1
     - APB synchronous reset, active low
   * - ``s_apb_psel``
     - in
     - 1
     - APB select
   * - ``s_apb_penable``
     - in
     - 1
     - APB enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - transfer error

Outputs are driven from flops. The readout port follows the usual valid/ready
rule: a word transfers on a cycle with ``m_rdo_valid`` and ``m_rdo_ready`` both
high, and once ``m_rdo_valid`` is raised the word and the valid hold until the
transfer.

Fast control and counters
-------------------------

Fast control carries one command slot per crossing, on the cycle in which
``s_fc_valid`` is high. That cycle is phase 0 of the crossing. After a core reset
the first ``s_fc_valid`` sets the phase, and from then on the phase counts 0 to 8
freely. A later ``s_fc_valid`` on a phase other than 0, or phase 0 without
``s_fc_valid``, is a spacing error: it is counted in ``FC_SPACING_ERRORS``, a
misplaced slot is ignored, and the phase is never moved.

The bunch counter, the orbit counter and the event counter live in tfc, and
every tag in the chip comes from them.

* The schedule is unlocked after a core reset. The first slot carrying BC0 locks
  it: that crossing is bunch 0 of orbit 0. An L1A in a slot before the lock is
  ignored (it advances no counter, counts in no statistic and makes no readout
  record), and a RESYNC there has no effect, because the event counter is
  still 0.
* Once locked, the bunch counter advances every crossing. On the last bunch of
  the orbit (``ORBIT_LENGTH - 1``) it wraps to 0 on the next crossing, and the
  orbit counter increments on that same crossing. An L1A on the last bunch is
  therefore tagged with the old orbit and bunch ``ORBIT_LENGTH - 1``, and the next
  crossing carries the new orbit and bunch 0. Counter copies that rolled over
  one crossing apart are the failure reported in the L1A timestamps section of
  M. Vojinović's thesis on the HGCAL electronics vertical slice, throttle and
  cluster properties, and tfc keeps the only copy for that reason.
* A BC0 on a crossing whose bunch is not 0, or bunch 0 without BC0, is counted
  in ``BC0_ERRORS``. A missing slot at bunch 0 is counted in both
  ``BC0_ERRORS`` and ``FC_SPACING_ERRORS``. The counters are never moved by BC0
  once locked.
* The event counter holds the number that the next accepted L1A receives. It is
  cleared by a core reset and by RESYNC, and it increments for every accepted
  L1A. It is 24 bits wide and wraps.
* RESYNC clears the event counter and nothing else. When RESYNC and L1A share a
  slot, the L1A is numbered 0. Counters of bunch and orbit, lane alignment,
  events in flight, queued L1As and the readout buffer are untouched. Every
  per-event store in the chip is indexed by the event-slot sequence number,
  which RESYNC does not clear.
* The orbit length is a configuration register (default 3564, range 1024 to
  4095) and changes, like all configuration, at an orbit boundary.

Event schedule
--------------

While the schedule is locked, event slots start at bunch 0 of every orbit and
then every P crossings. A slot that would not end before the orbit ends is not
used, so every orbit ends with a gap of ``ORBIT_LENGTH mod P`` crossings. Every
slot used gets the next value of the 16-bit slot sequence number ``seq``
(starting at 0 after a core reset, never cleared otherwise). Per-event stores
are indexed by ``seq`` modulo their number of entries.

Each slot has a packet of exactly ``9P`` words on every lane. Word ``j`` of the
slot that starts at bunch ``b`` is read from the deskew FIFOs on cycle
``T(b) + j``, where ``T(b)`` is the cycle on which the fast-control slot of
bunch ``b`` is received. Word ``9P - 1`` is the event's last input word. The
event's output frame starts (``m_out_sof``) exactly ``L`` cycles after the cycle
on which its last input word is read, that is on cycle ``T(b) + 9P - 1 + L``,
whatever the data, errors, occupancy or L1A traffic. ``L`` is a configuration
register in ``[L_MIN, 126]``; ``L_MIN`` is a design constant (120,
``ABD_LATENCY_MIN`` in the shared header) reported with the
measured results in the README. The split stages are in the pipeline in every
mode, so ``L_MIN`` is the same with ``SPLIT_MODE`` and ``TIME_MODE`` set or
clear, and a ``LATENCY`` below it is refused. A frame is sent for every slot used, even when
no lane is aligned.

Configuration epochs
--------------------

Every configuration register and table exists twice: an active bank and a
shadow bank. APB writes go to the shadow bank and APB reads return it. A write
of 1 to ``COMMIT.REQUEST`` asks for the shadow to become active at the next
orbit boundary.

* At the first crossing of the next orbit the banks swap and the one-bit epoch
  flips. The first slot of that orbit and every later one use the new bank. An
  event carries its epoch from its first word, and every unit reads the bank of
  its event's epoch, so the events in flight finish on the old configuration.
* The old bank stays in use until the frame of the last old-epoch event has
  ended. Then the active bank is copied into the shadow, so the shadow reads back
  the active values, and ``STATUS.COMMIT_BUSY`` clears.
* While a commit is pending or ``STATUS.COMMIT_BUSY`` is set, a write to any
  configuration register or table, or to ``COMMIT``, completes with PSLVERR and
  has no effect. Reads are always allowed.
* While the schedule is unlocked, a commit swaps the banks and flips the epoch
  at once.
* Transition gap. When the change would make the first new frame start before
  the last old frame has ended (P or L reduced), the first slot of the new orbit
  is delayed by the smallest whole number of crossings ``g`` that avoids it.
  With ``g_old`` the first slot of the old orbit (0 unless that orbit itself
  followed a transition gap) and ``e`` the bunch at which its last slot ends
  (``e = g_old + floor((ORBIT_LENGTH_old - g_old) / P_old) * P_old``), ``g`` is
  the smallest
  non-negative integer with
  ``9 * (ORBIT_LENGTH_old - e + g + P_new) + L_new >= 9 * P_old + L_old``,
  so the first new frame starts at the earliest on the cycle after the last old
  frame ends.
  Slots of the new orbit then start at bunches ``g``, ``g + P_new`` and so on,
  and the tail-gap rule counts from ``g``. A slot starting at a bunch other than
  0 carries no BC0 flag, so a hunting lane cannot align during such an orbit. The sender must follow the same rule.
  The new orbit length takes effect for the orbit that begins at the boundary.

Lane packets
------------

Every lane word is 64 bits. A packet is ``9P`` words: a header, the TC section
of ``T`` words, the tower section of ``W`` words, idle words, and a CRC word as
the last word of the period. ``1 + T + W + 1 <= 9P``.

Header word (word 0):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 63:56
     - marker, ``0xD5``
   * - 55
     - BC0 flag, set exactly when the slot starts at bunch 0
   * - 54:48
     - reserved, ignored
   * - 47:36
     - crossing tag, the bunch at which the slot starts
   * - 35:16
     - reserved, ignored
   * - 15:8
     - TC word count ``T``
   * - 7:0
     - tower word count ``W``

Words ``1..T`` are TC words and words ``T+1..T+W`` are tower words. Each carries
two 32-bit records: slot 0 in bits 31:0 and slot 1 in bits 63:32. Idle words are
ignored apart from the CRC.

Trigger-cell record:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:26
     - layer, 0 to 46
   * - 25:20
     - row (r/z bin), 0 to 63
   * - 19:12
     - phi bin, 0 to 191
   * - 11:10
     - cell type
   * - 9:0
     - raw energy

A record with raw energy 0 is a padding record. It carries a row for the row
vote and is never a cell.

Tower partial record:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31
     - valid
   * - 30:27
     - reserved, ignored
   * - 26:16
     - tower index ``t``, 0 to 2047
   * - 15:0
     - partial energy

CRC word: bits 31:0 hold the CRC-32 of words ``0..9P-2``, bits 63:32 are
ignored. The CRC is the Ethernet CRC-32 as computed by zlib: polynomial
``0x04C11DB7`` reflected, initial value ``0xFFFFFFFF``, final inversion, taken
over the bytes of the words in order, each word least significant byte first.
In Python, ``zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words[:-1]))``.

Lane timing and alignment
-------------------------

A lane delivers one word per cycle on average. Word ``j`` of a slot must arrive
(``s_lane_valid`` high) at least 2 and at most 28 cycles before its read cycle
``T(b) + j``. Within that window lanes may have any constant skew. A cycle with
``s_lane_valid`` low delivers no word. Each lane has a deskew FIFO of 32 words,
which keeps the order of the words that arrive, so a word lost on the link makes
every later word of the lane be read one cycle early relative to its packet (a
slipped word), and a word that arrives too late makes the read find the FIFO
empty. A word can be read from the
second cycle after the cycle on which it arrives; a read one cycle after its
arrival finds the FIFO empty. An aligned lane is read on every cycle, tail gaps
included.
Words in the orbit tail gap and before the schedule locks carry anything and are
discarded. A lane can align at the slot that locks the schedule.

* A lane that is not aligned discards words until it receives a header word
  with the marker and the BC0 flag. It keeps that word and the following ones in
  its FIFO. It becomes aligned at the read of word 0 of the next slot starting at
  bunch 0 if that header is then at the head of its FIFO. If the lane is still
  not aligned after the read of the cycle on which the 32nd word after the kept
  header arrives, the FIFO is flushed on that cycle. That word is dropped
  without being examined as a header, and the lane hunts again from the next
  word.
* An aligned lane is read in lockstep with the others, one word per cycle. Its
  header is checked at every word 0: marker, BC0 flag, crossing tag equal to the
  slot's bunch, and ``T + W + 2 <= 9P``. A failed check is a header error.
* An aligned lane loses alignment on a header error, on a read from an empty
  FIFO (link down or a missing word), on a FIFO overflow, or when the row vote
  declares it misaligned (below). Its remaining words of the event are ignored,
  it counts an alignment loss, and it hunts for the next BC0 header.
* A lane declared misaligned hunts the words that arrive from the cycle on which
  the judged TC word is read (``T(b) + j``) on, that cycle included. It keeps a
  BC0 header that arrived then, also when it has already read that header while
  the vote was pending (a lane that lost words runs ahead of its packet), and it
  becomes aligned at word 0 of the next bunch-0 slot as above. A word with the
  marker and BC0 flag that arrived before that cycle is never taken by the hunt.
* An alignment loss is counted once per loss. A lane that realigns after a vote
  loss and then fails the check of the header it realigned on counts two.
* The CRC is checked at word ``9P - 1`` of an aligned lane. A mismatch counts a
  CRC error and sets the event's CRC flag. The event's data from that lane were
  already used and are not withdrawn.
* Lanes whose bit is clear in ``LANE_MASK`` (inactive) are ignored by the
  events: they take no part in the vote, contribute nothing, set no flag and
  count no errors. Their alignment runs as for any lane, so a lane can be made
  active without waiting for an orbit. A failed header costs an inactive lane
  no alignment, an empty read or an overflow does, and an inactive lane counts
  nothing in its statistics.
* ``LANE_STAT`` words count the words read from an active lane while it is
  usable, plus its header words that failed the check. Words of tail and
  transition gaps are not counted. Packets count the packets whose lane was
  usable at word 0.
* A lane's counts and status bits change a fixed number of cycles, at most
  eight, after the read that causes them, the same for every lane, and a vote loss is counted
  when the vote is known (five cycles after the judged word is read). A header
  error is never held back for a vote that may follow. When a lane that read
  its BC0 header one word early fails the check of word 0, the loss is counted
  and the lane shows as not aligned at once. If the vote on an earlier TC word
  then realigns the lane at that word 0, that count stands for the vote's loss,
  the vote adds none, and the lane shows as aligned again from the cycle after
  the vote is known.
* A lane that loses alignment by itself (an empty read, an overflow or a failed
  header) after the judged word and before the vote is known counts that loss
  and shows as not aligned when it happens. That count stands for the vote's
  loss. The lane still hunts from the judged word, so a header whose failed
  check was that loss counts no header error and no word. If the hunt realigns
  the lane before the vote is known, the lane shows as aligned from the cycle
  after the vote is known, and a loss of that alignment before then (a failed
  check of the header it realigned on, for example) is counted when the vote is
  known.

A lane takes part in an event (is usable) from word 0 if it is active, aligned
and its header passes. It stays usable until it loses alignment.

Input contract and row vote
---------------------------

The upstream sender distributes the trigger cells of an event over the TC
sections of the lanes. A TC record may travel on any usable lane and in either
slot, and the rows of the cells must follow the row schedule below. Phi order
within a row is free.

The chip keeps an open row ``o`` per event (0 at word 0); every row below ``o``
is closed. On each TC cycle (a cycle in which at least one usable lane is inside
its TC section) the voting lanes are the usable lanes inside their TC section,
``n`` in number. Each voting lane presents two records.

1. The window is the rows ``o``, ``o+1`` and ``o+2``.
2. ``A_lo`` is the number of voting lanes with a record (cell or padding) in row
   ``o``, and ``A_hi`` the number with a record in row ``o+2``. The cycle's row
   pair is ``{c, c+1}`` with ``c = o + 1`` if ``A_hi > A_lo`` and ``c = o``
   otherwise.
3. A record of a voting lane is accepted if its row is in the pair. A cell is an
   accepted record with nonzero raw energy, a layer of at most 46, a row below
   ``GEOMETRY.ROWS`` and a phi below ``GEOMETRY.PHI_BINS``. Every record of a
   voting lane that is not accepted, and every nonzero-energy accepted record
   that fails one of the other checks, is dropped and counted in the lane's
   ``DROPPED_RECORDS`` and sets the event's drop flag.
4. Rows close by majority. For ``v`` in ``{o+1, o+2}``, the vote for ``v``
   passes when more than half of the ``n`` voting lanes have a slot 1 record
   with row at least ``v`` (``2 * count > n``). The new open row is ``o`` plus
   the number of passing votes. A lone record in a higher row is accepted
   without closing the current row, so one faulty lane cannot close a row, and
   while the other voting lanes keep to the sender's rules below it moves the
   pair only on a cycle where none of them has a record in the open row.
5. A voting lane disagrees on a cycle when one of its records lies outside the
   pair. A lane that disagrees on 4 cycles of one event is declared misaligned
   and loses alignment after that cycle.
6. At the end of the TC section, every row closes. The TC section of the event
   ends after word ``T_max``, the largest ``T`` of the lanes usable at word 0 (or
   at word 0 when ``T_max`` is 0).

The sender cannot know which lanes the chip reads, so its rules hold for any
set of voting lanes. They apply to the records of one TC cycle on every active
record lane inside its TC section (the sender's lanes):

* every record of the cycle lies in two consecutive rows;
* no record lies below the floor ``F``, the highest slot 1 row of any earlier
  TC cycle of the event (0 on the first);
* no record lies above ``U + 2``, where the reach ``U`` is the largest row
  ``r`` such that on some earlier TC cycle of the event every one of the
  sender's lanes had its slot 1 record in row ``r`` or above (0 on the first).

The open row then stays between ``U`` and ``F`` whichever lanes vote, so the
pair takes every record of the voting lanes, and every record of a lane that
stays usable is accepted whatever other lanes are lost. A faulty lane that
stays usable is not covered. With three or more voting lanes it can neither
close a row nor hold one open, but on a cycle where no other voting lane has a
record in row ``o`` and exactly one has a record in row ``o+2`` it can move the
pair down and drop that lane's records of row ``o+2``. With two voting lanes it
can hold a row open.

The reference sender, used by the tests, keeps the cells sorted by row and
fills its lanes lane by lane (slot 0, then slot 1). A cycle whose lowest
remaining row ``r`` is at most ``U + 2`` carries the rows ``r`` and ``r + 1``,
or ``r`` alone when ``r = U + 2``, and fills its empty slots with padding
records of the higher of them. Otherwise, and when no cell remains, the cycle
carries only padding records of row ``min(U + 2, 63)``, which raises the reach.
When the lane-by-lane order would leave the reach too low for the rows of the
next cycle and filling slot 0 of every lane first gives a higher reach, the
cycle is filled slot 0 first, which keeps dense events within their packets.
A row that receives no record is simply empty. The chip accepts 32 records per
cycle, every cycle, with none lost.

Tower partials travel in the tower section. The partial for tower ``t`` must
travel on lane ``t mod 16`` in slot ``(t div 16) mod 2``; one in the wrong lane
or slot is dropped and counted. A tower takes at most four partials per event;
a fifth is dropped and sets the event's tower flag. TC and tower records share
the packet, whose capacity is ``2 * (9P - 2)`` record slots per lane.

Time mode
---------

With ``TIME_MODE`` set, the records of an event also carry their time of
arrival (ToA), a 10-bit value measured across the 25 ns crossing by the front
end, where 0 means that no time was measured (M. Vojinović's thesis, chapter 2,
on the ADC, ToT and ToA measurements). The record has no free bit, so the ToA
travels on lanes of its own. ``TIME_MODE`` is a banked scalar like every other
setting, so an event is in time mode when the bank of its epoch has it set. A
commit that sets or clears it changes nothing in the events in flight. With
``TIME_MODE`` clear every lane is a record lane, exactly as described above.

Lane groups. In a time-mode event lanes 0 to 11 are record lanes and lanes 12
to 15 are time lanes. Group ``g`` (0 to 3) is record lanes ``3g``, ``3g + 1``
and ``3g + 2`` with time lane ``12 + g``.

Time word. Word ``j`` of a time lane's TC section (packet word ``j``, so the
first is word 1) carries the ToA of the records of packet word ``j`` of its
group's three record lanes.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 63
     - fold: parity of the odd-numbered bits of the three record words
   * - 62
     - fold: parity of the even-numbered bits of the three record words
   * - 61:60
     - ``j mod 4``
   * - ``10f + 9 : 10f``
     - ToA of field ``f`` (0 to 5), the record in slot ``s`` of record lane
       ``l`` being field ``f = 2 * (l - 3g) + s``

The three record words of the fold are the 64-bit words read on the group's
record lanes on the same cycle, whatever they carry (TC, tower, idle or CRC
words), so bit 62 is the XOR of bits 0, 2, ... 62 of all three and bit 63 the
XOR of bits 1, 3, ... 63.

A time lane is not a record lane. Its TC words are never unpacked: they take no
part in the row vote, carry no cell, enter no histogram and are never counted as
dropped records, and a time lane is never declared misaligned by the vote. Its
header, CRC and alignment are checked and counted as on any lane, its tower
section carries tower partials as on any lane, and its TC count takes part in
``T_max``, so a cycle on which only a time lane is inside its TC section is a
TC cycle with no voting lane. The row schedule applies to the record lanes,
and in a time-mode event the voting lanes are the usable record lanes.

Pairing check. On every word ``j`` of a time-mode event on which time lane
``12 + g`` is usable and inside its TC section, the chip checks that bits 61:60
equal ``j mod 4``, and, when the three record lanes of the group are all usable
on that word, that bits 63:62 equal the fold of their three words. A record
lane that is masked, not usable at word 0 or lost during the event stops the
fold check without failing it, so the group stays timed by the index check
alone. A record lane declared misaligned by the vote stops it from the word
after the judged word. The first failed check of an event fails the group: every record of the
group is untimed from that word, inclusive, to the end of the event, the time
lane's ``LANE_STAT[12 + g][7]`` counts one (at most one per event), and the
time lane is set in the event's lanes with an error (frame header lane 3 bits
15:0). No frame header flag is set for it. The count can be read back from
the cycle of the event's frame header on. An inactive time lane is not
checked and counts nothing.

Timed records. A cell in slot ``s`` of record lane ``l`` of group ``g`` on word
``j`` of a time-mode event is timed when all of these hold, and untimed
otherwise:

* its ToA (field ``2 * (l - 3g) + s`` of the time lane's word read on the same
  cycle) is not 0;
* time lane ``12 + g`` is usable on that word (active, aligned and passing its
  header at word 0, and not lost since) and ``j`` is at most the time lane's
  own TC count;
* the group has not failed its pairing check on an earlier word or on this word
  of the event.

An untimed cell is clustered as usual and adds nothing to the time sums. With
``TIME_MODE`` clear no cell is timed. A lost or repeated word need not cost
alignment. On a time lane it fails the index check on the next word. On a
record lane it fails the fold check on each later word with probability 3/4
for random data, so usually within a few words, and the records between the
loss and the failure keep the ToA of the words they were read with. A time lane that loses alignment or whose TC section ends
before its record lanes' leaves the later records of its group untimed. A CRC
error on a time lane flags the event as on any lane, and the times already
used stand, as records do.

Capacity. In a time-mode event the 12 record lanes carry at most
``2 * (9P - 2)`` records each, 216 per crossing, and the chip accepts all of
them at 24 per cycle with none lost. This is a limit of the mode: a record and
its ToA need 42 bits, so 288 timed records per crossing need 12,096 bits of the
9,216 that 16 lanes carry. With ``TIME_MODE`` clear the capacity is 288 records
per crossing.

Per-cell arithmetic
-------------------

For an accepted cell with raw energy ``e``, layer ``l``, type ``t``, row ``r``
and phi ``p``:

* ``E1 = (e * GAIN[l]) >> 8`` with the 12-bit gain of the layer table, and
  ``E = (E1 * TYPE_WEIGHT[t]) >> 6`` with the 8-bit type weight. ``E`` is the
  cell energy (16 bits, never saturates).
* The cell's region is ``REGION[l]`` (0, 1 or 2; 3 means the cell counts in no
  region).
* The histogram energy is ``H = (E * PRESCALE[r]) >> 8`` with the 8-bit row
  prescale.

The weighted input total of an event is the sum of ``E`` over its cells.

Histogram and smoothing
-----------------------

The histogram has ``GEOMETRY.ROWS`` rows (1 to 64) and ``GEOMETRY.PHI_BINS``
phi bins (1 to 192). Bin ``B[r][p]`` is the sum of ``H`` over the event's cells
in that bin, saturated to ``2^20 - 1``. Bins outside the geometry are zero, and
phi does not wrap.

Phi smoothing with the half-width ``w = HALF_WIDTH[r]`` (0 to 6) of the row:
``S1[r][p] = sum over i in [-w, w] of (B[r][p+i] >> |i|)`` (22 bits).

r/z smoothing: ``S2[r][p] = (S1[r-1][p] + 2 * S1[r][p] + S1[r+1][p]) >> 2``
(22 bits), with rows outside the geometry zero.

Seeds
-----

A bin ``(r, p)`` inside the geometry is a seed candidate when
``S2[r][p] >= SEED_THRESHOLD``, ``S2[r][p]`` is strictly greater than its
neighbours ``(r-1, p-1)``, ``(r-1, p)``, ``(r-1, p+1)`` and ``(r, p-1)``, and at
least equal to ``(r, p+1)``, ``(r+1, p-1)``, ``(r+1, p)`` and ``(r+1, p+1)``,
neighbours outside the geometry being zero. A plateau of equal values therefore
gives one seed, its first bin in raster order.

Candidates are taken in raster order (row, then phi). A candidate is kept when
fewer than 128 seeds of the event have been kept and fewer than 32 seeds have
been kept in rows ``r-7`` to ``r``. Otherwise it is dropped, and the event's seed
cap flag or window cap flag is set (both when both apply) and the matching
statistic counts. Kept seeds are numbered 0, 1, 2 ... in raster order; the
number is the cluster ID. Any 8 consecutive rows therefore hold at most 32
consecutive IDs.

Every kept seed also gets a weight ``G`` (9 bits, unsigned), its smoothed value
``A = S2[r][p]`` on a base-2 log scale in sixteenths. With ``n = msb(A)`` the
position of the leading one of ``A`` and ``m`` the six bits below it
(``m = (A * 64 >> n) mod 64``, so bits below bit 0 are zero),
``G = 16 * n + LOG2_FRAC[m]``, where ``LOG2_FRAC[m] = round(16 * log2(1 + m /
64))``. ``A`` of 0 or 1 gives ``G = 0``. ``G`` is at most ``16 * 21 + 16 = 352``,
and ``|G / 16 - log2(A)| <= 0.06`` for every ``A`` from 2 to ``2^22 - 1``. The
table, for ``m`` from 0 to 63:

.. code-block:: text

   m  0..15:  0  0  1  1  1  2  2  2  3  3  3  4  4  4  5  5
   m 16..31:  5  5  6  6  6  7  7  7  7  8  8  8  8  9  9  9
   m 32..47:  9 10 10 10 10 11 11 11 11 11 12 12 12 12 13 13
   m 48..63: 13 13 13 14 14 14 14 14 15 15 15 15 15 15 16 16

``G`` is computed whatever the split mode and is used only in split mode.

Cell release and the storage cap
--------------------------------

Cells are clustered only when every seed they can reach is final. We number the
TC cycles of an event from 1 (word 1) and continue the numbering past the end
of its packet. Row ``x`` closes at cycle ``close(x)``, the cycle at whose end
the open row first exceeds ``x``, or at ``T_max`` when the TC section ends
first. ``S = 14`` is a design constant.

* A word is the set of cells accepted on one TC cycle. Its pair ``{c, c+1}`` and
  its floor ``f`` (the open row at the start of its cycle) are recorded with it.
  Words without cells are not stored.
* The release row ``g`` of a word is the largest cell row of that word and of
  every earlier word of its event, stored or not. The word becomes releasable at cycle
  ``close(g + 5) + S``, rows above 63 closing at ``T_max``.
* Words are released in arrival order, one per cycle, as soon as they are
  releasable and every earlier word (including those of the previous event) has
  been released.
* Storage cap ``Q = 40``. A word arriving on cycle ``k`` is not stored when 40 or
  more stored words of its event are not yet releasable at ``k``. Its cells are
  unclustered, and the event's Q cap flag is set.
* Release deadline ``K = 42``, counted from cycle ``E = 9P - 2 + S``, the
  cycle on which the words of a TC section of full length are all releasable.
  On the first cycle ``t >= E`` on which the event still has stored words not
  yet released and ``(t - E) + B(t) > K``, those words are discarded: their
  cells are unclustered, the event's Q cap flag is set, and the release of the
  event ends on ``t``.
  ``B(t)`` is the number of the event's cluster groups not handed off before
  ``t`` (below). The first word of the next event can be released from cycle
  ``t + 1``.

The deadline bounds the work left after the event's last input word, so every
frame starts on its cycle at any ``LATENCY`` from ``L_MIN``. It counts the
hand-off of the event's clusters to prp, which is modelled as follows. The kept
seeds of an event form ``G = ceil(n / 4)`` groups of four consecutive IDs
(group ``i`` holds IDs ``4i`` to ``4i+3``, the last one possibly fewer). On a
cycle ``t``, ``C(t)`` is the number of leading groups whose clusters are all
closed by the words of the event released before ``t``: a cluster of seed row
``s`` is closed by a released word of floor ``f > s + 3``, and a group of fewer
than four IDs counts only once the event's seed count is final (from
``T_max + S``). The number of groups handed off before cycle ``t`` is
``H(t)``: 0 up to the event's first release cycle ``r0``, and from there
``H(t + 1) = H(t) + 1`` when ``H(t) < C(t)``, ``H(t)`` otherwise.
``B(t) = G - H(t)``, with ``G`` from the final seed count. Since ``t + B(t)``
never decreases, the last group of an event is handed off by ``E + K + 1``.

Cluster assignment
------------------

A released word is compared with the kept seeds of rows ``c-3`` to ``c+4``,
which are at most 32 consecutive IDs. For each of its cells (row ``r``, phi
``p``, layer ``l``), a seed ``(rs, ps)`` is a candidate when
``|r - rs| <= 3``, ``|p - ps| <= 3`` and ``(r - rs)^2 + (p - ps)^2 <= R2[l]``
(``R2`` from the layer table, 0 to 18). When more than eight seeds qualify, the
eight with the smallest squared distance are kept, ties going to the lower ID.
The cell joins the kept candidate with the smallest squared distance, a tie
going to the lower ID. The result is the nearest qualifying seed, so the
eight-candidate limit never discards the nearest seed. A cell with no candidate
is unclustered. With ``SPLIT_MODE`` clear each cell joins at most one cluster.

Split mode. With the event's ``SPLIT_MODE`` set, a cell with two or more kept
candidates gives a part of its energy ``E`` to each of its two nearest. ``s1`` is
the nearest candidate at squared distance ``d1`` and ``s2`` the second nearest at
``d2``, ties going to the lower ID in both places, so ``s1`` is the seed the cell
joins with the mode clear. A cell with one candidate goes whole to ``s1``.

* ``D = (G(s1) - SPLIT_ATTEN[d1]) - (G(s2) - SPLIT_ATTEN[d2])``, signed, from
  -607 to 607 (11 bits), with ``SPLIT_ATTEN`` from the event's bank.
* The fraction of ``s1`` is ``f = 256`` for ``D >= 128``, ``f = 0`` for
  ``D <= -128``, ``f = F[D]`` for ``D`` from 0 to 127 and ``f = 256 - F[-D]``
  for ``D`` from -127 to -1, where ``F[D] = round(256 / (1 + 2^(-D/16)))``
  (9 bits, ``F[0] = 128``). Note that no entry of ``F`` lies at a half, so the
  rounding direction of a half never arises.
* The parts are ``E1 = (E * f + 128) >> 8`` for ``s1`` and ``E2 = E - E1`` for
  ``s2`` (16 bits each), so ``E1 + E2 = E`` exactly.
* A cell is a member of each of ``s1`` and ``s2`` whose part is not zero. A cell
  of energy 0 is a member of ``s1`` only. A cell that is a member of both is
  shared.

The table ``F`` for ``D`` from 0 to 127:

.. code-block:: text

   D   0..15: 128 131 134 136 139 142 145 147 150 153 155 158 161 163 166 168
   D  16..31: 171 173 176 178 180 183 185 187 189 191 193 195 197 199 201 203
   D  32..47: 205 207 208 210 212 213 215 216 218 219 220 222 223 224 225 226
   D  48..63: 228 229 230 231 232 233 233 234 235 236 237 238 238 239 240 240
   D  64..79: 241 242 242 243 243 244 244 245 245 246 246 246 247 247 248 248
   D  80..95: 248 249 249 249 249 250 250 250 250 251 251 251 251 252 252 252
   D 96..111: 252 252 252 253 253 253 253 253 253 253 253 254 254 254 254 254
   D 112..127: 254 254 254 254 254 254 254 255 255 255 255 255 255 255 255 255

A difference of 128 or more, a factor of 256 between the attenuated weights,
gives the whole cell to the heavier seed, which can be ``s2``. A cell
equidistant from two seeds of equal ``G`` has ``D = 0`` and is split in halves,
the odd unit going to ``s1``, the lower ID. For every shared cell
``|E1 - E / (1 + 2^(-D/16))| <= E / 512 + 1``. Seeds dropped by a cap are not
candidates, and cells left unstored by the Q cap are unclustered, as with the
mode clear.

Cluster sums
------------

Each cluster sums over its member cells, with ``x`` the row, ``y`` the phi bin
and ``l`` the layer, the quantities below. Every sum but the shared count never
saturates. In split mode every energy sum of a cluster takes the cell's part for
that cluster in place of ``E`` (``E``, the moments, the region sums, ``Et`` and
``E*t``), while the cell count and the first and last layer count each member
cell once. The shared count is the number of shared member cells, saturated at
127, and is zero with ``SPLIT_MODE`` clear.

.. list-table::
   :header-rows: 1

   * - sum
     - width
   * - ``E``
     - 29
   * - ``E*x``, ``E*l``
     - 35
   * - ``E*x^2``, ``E*l^2``
     - 41
   * - ``E*y``
     - 37
   * - ``E*y^2``
     - 45
   * - ``E`` of region 0, 1, 2
     - 29 each
   * - cell count
     - 13
   * - first layer, last layer
     - 6 each (smallest and largest layer; 0 and 0 for a cluster without cells)
   * - ``Et``, the energy ``E`` of the timed cells
     - 29
   * - ``E*t``, ``E`` times ToA over the timed cells
     - 39
   * - shared cells
     - 7 (saturates at 127)

A cluster closes when a word whose floor ``f`` exceeds its seed row plus 3 is
released, or when the release of its event ends (after its last stored word, or
on the cycle on which the deadline discards the rest). A cluster whose seed bin has no
cell can have no cells at all; it is still a cluster.

The unclustered energy of an event is the sum of ``E`` over its unclustered
cells. The energy invariant holds bit for bit in every mode: the sum of all
cluster energies plus the unclustered energy equals the weighted input total.

With ``SPLIT_MODE`` clear each cell joins at most one cluster. In split mode
that invariant cannot hold, because a shared cell counts in two clusters.
What holds instead is that a cell's energy goes to at most two clusters, in
two parts whose sum is the cell's energy. ``SPLIT_MODE`` is clear after reset.

Cluster properties
------------------

The properties of a cluster are computed from its sums with the integer
algorithm in this section, which the reference model reproduces bit for bit. A
cluster with ``E = 0`` has every property 0. Separately, means and fractions
are within 1 LSB and widths within 2 LSB of the exact values rounded to the
output format.

Property algorithm
~~~~~~~~~~~~~~~~~~

Every step below is an integer operation on the sums of one cluster, and every
division is by a power of two and rounds toward minus infinity. ``S1`` and
``S2`` stand for the first and second moment of one coordinate (``E*x`` and
``E*x^2``, ``E*y`` and ``E*y^2``, or ``E*l`` and ``E*l^2``), and ``Sr`` for the
energy of one region.

Reciprocal of the energy. We normalize ``E`` to 24 bits and refine a table
value with one Newton step.

* ``n`` is the position of the leading one of ``E`` (0 to 28), and
  ``M = floor(E * 2^23 / 2^n)``, so ``2^23 <= M < 2^24``.
* The table has 256 entries of 16 bits,
  ``T[i] = round(2^31 / (2^15 + 128*i + 64))``, and is indexed by
  ``i = floor(M / 2^15) mod 256``, the eight bits below the leading one.
* ``d = 2^39 - M * T[i]`` (signed, ``|d| <= 2^30``).
* ``R1 = 16 * T[i] + floor(T[i] * floor(d / 2^16) / 2^19)``. ``R1`` approximates
  ``2^43 / M`` from below, is less than ``2^20`` and has a relative error below
  ``5e-6`` for every ``M``.

Means and fractions. With ``k = 16`` for a mean (``S = S1``, result u8.8) and
``k = 23`` for a fraction (``S = Sr``, result u1.15):

* ``A = floor(S * 2^k / 2^n)``
* result ``= floor((A * R1 + 2^27) / 2^28)``

Widths. The variance is formed from an exact integer numerator, because the
difference of the two moments cancels completely for a cluster at a single
position.

* ``Z = E * S2 - S1^2``, exact and never negative.
* ``V = floor(Z / 4^(n - 8))`` when ``n >= 8``, and ``V = Z * 4^(8 - n)``
  otherwise.
* ``q`` is the integer square root of ``V`` (the largest ``q`` with
  ``q^2 <= V``), plus 1 when ``V - q^2 > q``, which rounds the root to nearest.
* result ``= floor((q * R1 + 2^19) / 2^20)``

Cluster time. ``T`` is the mean ToA of the timed cells, ``E*t / Et`` in u10.6.
The reciprocal steps above are applied to ``Et`` in place of ``E``, giving its
own ``n_t``, ``M_t`` and ``R1_t``. Then ``A_t = floor(E*t * 2^14 / 2^n_t)`` and
``T = floor((A_t * R1_t + 2^27) / 2^28)``, limited to ``0xFFFF``. A cluster
with ``Et = 0`` has ``T = 0``. Since ``Et <= E`` and every ToA is at most 1023,
``A_t`` stays below ``2^25`` and nothing is limited. ``T`` is within 1 LSB of
the exact mean rounded to u10.6 over the edge clusters (one timed cell, ToA 1
and 1023, the largest energies, no timed cell) and 20,000 random clusters.

Every result is limited to ``0xFFFF``, and a cluster with ``E = 0`` has every
property 0. For the sums of a real cluster (coordinates within the histogram
and layer ranges, region energies at most ``E``) nothing is limited, and the
intermediate values stay within these bounds:

.. list-table::
   :header-rows: 1

   * - value
     - bound
   * - ``d``
     - ``-2^31 < d <= 2^30``
   * - ``R1``
     - ``2^19 - 1 <= R1 < 2^20``
   * - ``A``
     - below ``2^25``
   * - ``Z``
     - below ``2^72``
   * - ``V``
     - below ``2^32``
   * - ``q``
     - below ``2^16``

We scale the radicand by the exponent of ``E`` rather than by its own leading
one. The width is ``sqrt(Z) / E``, so ``q`` is the width in units of ``2^-8``
to within the factor ``E / 2^n`` that ``R1`` removes, and no leading-zero count
of ``Z`` is needed. The table has 256 entries and ``M`` keeps 24 bits because
with 128 entries or a 16-bit ``M`` the error of the mean phi alone reaches about
0.75 and 1.5 LSB respectively.

Over the edge clusters (one cell, equal energies, every cell at a corner or at
the highest row and phi, 8191 cells of the largest cell energy) and 20,000
random clusters, the largest errors against a double-precision computation
rounded half up to the output format are 1 LSB for the means and fractions and
1 LSB for the widths, and a cluster at a single position has every width 0.

Output selection
----------------

A cluster is eligible when ``E >= OUT_THRESHOLD``. Eligible clusters are ranked
by descending ``E``, equal energies by ascending cluster ID. The effective slot
count is ``N = min(OUT_COUNT, 128, 9P - 1)``. Slot ``i`` (0-based) carries the
cluster of rank ``i`` when ``i`` is below both ``N`` and the number of eligible
clusters, and is empty otherwise. The energy of clusters not sent is the sum of
``E`` over every cluster not placed in a slot, eligible or not, and the number
of clusters sent is the smaller of ``N`` and the number of eligible clusters.
When more clusters are eligible than ``N``, the truncation flag is set.

Output frame
------------

A frame is ``9P`` cycles long. ``m_out_sof`` and ``m_out_valid`` are high on
cycle 0, which carries the header. Cycles 1 to ``N`` carry slots 0 to ``N - 1``
with ``m_out_valid`` high; an empty slot is all zeros. On the other cycles of
the frame and between frames ``m_out_valid`` is low and ``m_out_data`` is zero.
Lane ``k`` is ``m_out_data[64*k+63:64*k]``.

Header:

.. list-table::
   :header-rows: 1

   * - lane
     - bits
     - field
   * - 0
     - 63:56
     - marker, ``0xC5``
   * - 0
     - 55
     - epoch
   * - 0
     - 54:50
     - P
   * - 0
     - 49
     - split mode of the event
   * - 0
     - 48
     - time mode of the event
   * - 0
     - 47:36
     - bunch tag (the slot's first bunch)
   * - 0
     - 35:20
     - slot sequence number ``seq``
   * - 0
     - 19:12
     - effective ``N``
   * - 0
     - 11:10
     - reserved, zero
   * - 0
     - 9:0
     - flags (below)
   * - 1
     - 63:32
     - orbit tag
   * - 1
     - 31:24
     - number of clusters (kept seeds), 0 to 128
   * - 1
     - 23:16
     - number of eligible clusters
   * - 1
     - 15:8
     - number of clusters sent
   * - 1
     - 7:0
     - reserved, zero
   * - 2
     - 63:32
     - weighted input total
   * - 2
     - 31:0
     - unclustered energy
   * - 3
     - 63:32
     - energy of clusters not sent
   * - 3
     - 31:16
     - lanes usable at word 0
   * - 3
     - 15:0
     - lanes with an error in this event (below)

Flags (bit of lane 0):

.. list-table::
   :header-rows: 1

   * - bit
     - flag
   * - 0
     - CRC error on a usable lane
   * - 1
     - header error on an active lane
   * - 2
     - an active lane was not usable at word 0 or lost alignment during the event
   * - 3
     - a record was dropped
   * - 4
     - seed cap (128 per event) reached
   * - 5
     - window cap (32 in 8 rows) reached
   * - 6
     - Q cap reached
   * - 7
     - more eligible clusters than slots
   * - 8
     - a tower received a fifth partial
   * - 9
     - late: a unit missed its deadline (never expected)

The late flag is set when the last cluster of the event has not reached the
output unit 9 cycles before the frame header is due. The frame is sent on its
cycle all the same, with the clusters that had arrived.

The lanes with an error in this event are the active lanes with a header error
at word 0, a CRC error, a loss of alignment at or after word 0 (an empty read at
word 0 of a lane that was aligned counts) or a dropped record. A lane that is
still hunting when the event starts is not among them; it sets flag 2 only.

The sent cluster energies plus the energy of clusters not sent plus the
unclustered energy equal the weighted input total.

Cluster record (256 bits):

.. list-table::
   :header-rows: 1

   * - lane
     - bits
     - field
   * - 0
     - 63
     - valid
   * - 0
     - 62:56
     - cluster ID
   * - 0
     - 55
     - time valid, ``Et > 0``
   * - 0
     - 54:48
     - shared cells, saturated at 127
   * - 0
     - 47:32
     - cell count (13 bits, zero-extended)
   * - 0
     - 31:0
     - energy ``E`` (29 bits, zero-extended)
   * - 1
     - 63:48
     - mean row, u8.8
   * - 1
     - 47:32
     - mean phi, u8.8
   * - 1
     - 31:16
     - mean layer, u8.8
   * - 1
     - 15:0
     - tree score, signed
   * - 2
     - 63:48
     - region 0 fraction, u1.15
   * - 2
     - 47:32
     - region 1 fraction, u1.15
   * - 2
     - 31:16
     - region 2 fraction, u1.15
   * - 2
     - 15:12
     - reserved, zero
   * - 2
     - 11:6
     - first layer
   * - 2
     - 5:0
     - last layer
   * - 3
     - 63:48
     - row width, u8.8
   * - 3
     - 47:32
     - phi width, u8.8
   * - 3
     - 31:16
     - layer width, u8.8
   * - 3
     - 15:0
     - cluster time ``T``, u10.6 (0 when time valid is clear)

Time valid and ``T`` are zero in every record of an event with ``TIME_MODE``
clear, and the shared cells are zero in every record of an event with
``SPLIT_MODE`` clear.

Towers
------

For each event, tower ``t`` sums the partial energies it receives into 18 bits,
which cannot overflow with at most four partials. Partials are taken in the order
they arrive (word order, then lane, then slot 0 before slot 1). A partial that
arrives when its tower already holds four is dropped: it sets the event's tower
flag (frame header flag 8) and counts once per event in ``CHIP_STAT[8]``. A tower
without partials is zero, and a partial of energy zero counts as a partial.

The completed sums go to the readout saturated to 16 bits. An event's tower
saturation bit is set when any sum exceeds ``0xFFFF``, and its non-zero count is
the number of towers whose sum is not zero. Both travel with the sums into the
readout packet.

A core reset empties the tower store at once, so an event whose first word
follows the reset, even by one cycle, gets complete sums. An event cut by a reset
sends no rows and no tower flag.

Trees
-----

Up to ``TREE_COUNT`` trees of depth 4 are evaluated for every cluster record.
Each tree has 15 nodes and 16 leaves. Node ``n`` (0 to 14, children ``2n + 1``
and ``2n + 2``) compares feature ``FEATURE[n]``, an unsigned 16-bit value, with
its unsigned 16-bit ``THRESHOLD[n]`` and goes to the right child (``2n + 2``)
when the feature is greater than the threshold, to the left child otherwise.
Node numbers 15 to 30 are the leaves, and reaching node ``m`` takes the signed
12-bit value ``LEAF[m - 15]``. The score is the sum of the leaves reached in
trees ``0`` to ``TREE_COUNT - 1``, saturated to the signed 16-bit range
``[-32768, 32767]`` (with at most 32 leaves of 12 bits the sum itself never
overflows 17 bits). With ``TREE_COUNT`` 0 the score is 0. The score is written
to bits 15:0 of lane 1 of the cluster record, two's complement.

.. list-table::
   :header-rows: 1

   * - feature
     - value
   * - 0
     - mean row
   * - 1
     - mean phi
   * - 2
     - mean layer
   * - 3
     - region 0 fraction
   * - 4
     - region 1 fraction
   * - 5
     - region 2 fraction
   * - 6
     - row width
   * - 7
     - phi width
   * - 8
     - layer width
   * - 9
     - energy ``E`` saturated to ``0xFFFF``
   * - 10
     - cell count
   * - 11
     - last layer minus first layer

Features 0 to 8 are the 16-bit record fields as sent. Feature 11 is the last
layer minus the first layer when the last layer is at least the first, and 0
otherwise, zero-extended to 16 bits (a cluster without cells has both layers 0,
so 0). An event is scored with the tree tables of its own epoch, so a commit
never changes the score of an event in flight. Tree tables have no reset value
beyond zero: a core reset clears both banks.

Readout
-------

rdo keeps every event whose frame is sent in two rings, a frame ring and a tower
ring, found through one crossing-indexed pointer table. Every L1A that tfc
accepts produces exactly one record in one ordered queue of ``K = 16`` entries.
A copy engine takes the records in order, reads a full record's event out of the
rings and writes it into the derandomizer (8192 words of 64 bits), and the
packetizer sends each record as one packet with a CRC on the valid/ready readout
port. Throttle emulates the queue, the derandomizer and the rings exactly, as
the throttle chapter of M. Vojinović's thesis on the HGCAL electronics vertical
slice, throttle and cluster properties does for the front-end buffers.

Time reference
~~~~~~~~~~~~~~

Crossings are numbered ``X`` from the crossing whose slot locked the schedule
(``X = 0``) across orbit wraps and commits, and ``t0(X)`` is the phase 0 cycle of
crossing ``X``, the cycle in which its fast-control slot is received. Event ``j``
is the event whose slot starts at crossing ``X_j``; its frame header leaves the
output port on cycle ``W_j``; its period is ``P_j``.

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - ``K``
     - 16
     - L1A queue entries, full and short records alike
   * - ``R``
     - 12288 cycles
     - retention: an event stays intact in both rings at least until
       ``W_j + R``
   * - ``M_MAX``
     - 1030 words
     - largest packet in the derandomizer (``2 + 4 + 4 * 128 + 512``)
   * - ``C_MAX``
     - 387 cycles
     - upper bound of any copy time (``1 + 129 + 2 * 127 + 3``)
   * - ``A``
     - 5 cycles
     - an L1A of crossing ``X`` is accepted on cycle ``t0(X) + A``

Event rings
~~~~~~~~~~~

The frame header and the sent cluster records (``s_j`` records, the header's
clusters-sent count) are written into the frame ring as they leave the output
port, one 256-bit row per cycle. The 2048 tower sums, saturated to 16 bits, are
written into the tower ring in 32 rows of 64 towers, together with the event's
non-zero count ``z_j`` and tower saturation bit. An event is available to an L1A
from cycle ``W_j + 9 * P_j`` (after its frame has ended) and stays intact at
least until ``W_j + R``. The frame ring holds 16384 rows and the tower ring 256
events, so the bound R leaves a margin to the first overwrite. Each ring is
built from single-port macros in two banks by row parity. A ring write that
meets a copy read on its bank waits in a short queue. Rows are written in
address order, so the banks alternate and the queue drains on the following
cycles. A copy read never waits and no write is lost.

Packet size and copy time
~~~~~~~~~~~~~~~~~~~~~~~~~

A full record of event ``j`` carries ``4 + 4 * s_j + T_j`` payload words, where
the tower section is sparse when ``ceil(z_j / 2) < 512`` and then has
``T_j = ceil(z_j / 2)`` words, and is dense with ``T_j = 512`` words otherwise.
Its size in the derandomizer is ``2 + payload`` words (header, tag word and
payload; the CRC word is added at the port). A short record has no payload and
a size of 2 words.

The copy engine writes up to four consecutive derandomizer words per cycle. The
copy time of a record is the number of cycles the engine spends on it:

* short record: 1 cycle;
* full record: ``c_j = 1 + (1 + s_j) + tau_j``, one cycle for the header and
  tag words, one per frame row, and ``tau_j`` for the towers;
* dense towers: ``tau_j = 128``;
* sparse towers: the 2048 towers are scanned in 128 groups of 16 (group ``g``
  holds towers ``16g`` to ``16g + 15``). With ``n_g`` the non-zero towers of the
  group and a carry ``k_g`` (``k_0 = 0``), ``e_g = n_g + k_g``. The group writes
  ``floor(e_g / 2)`` words and passes ``k_(g+1) = e_g mod 2`` on, except group
  127, which writes ``ceil(e_g / 2)`` words. The group takes one cycle for
  every four words it writes, rounded up, and at least 1 cycle, and ``tau_j`` is
  the sum over the groups. A group takes 1 or 2 cycles, except that group 127
  takes 3 when it writes 9 words (a carried entry and 16 non-zero towers).

The copy of record ``k``, accepted on cycle ``a_k``, runs on cycles ``s_k`` to
``e_k = s_k + c_k - 1`` with ``s_k = max(a_k + 1, e_(k-1) + 1)``, so the engine
takes the next record on the cycle after the previous one ends.

Buffer state
~~~~~~~~~~~~

Three quantities are defined at the start of each cycle ``c``, counting the
records accepted on cycles before ``c``:

* ``O(c)``, derandomizer occupancy: the sizes of those records less the packet
  words (every word but the CRC word) transferred on the readout port on cycles
  before ``c``. A record therefore reserves its exact size at acceptance, and the
  words it has written count until they leave the port.
* ``Q(c)``, queue entries: those records whose copy ends on cycle ``c`` or later.
* ``B(c)``, copy backlog: ``max(0, F(c) - c)``, where ``F(c)`` is the cycle after
  the last copy cycle of those records (0 when there are none).

L1A acceptance
~~~~~~~~~~~~~~

An L1A in the slot of crossing ``X`` refers to target crossing
``X - LAT``, where ``LAT`` is the ``L1A_LATENCY`` active at crossing ``X``. The
target event is the event ``j`` with ``X_j = X - LAT`` when there is one and it is
available on cycle ``a = t0(X) + A``; an L1A on any other crossing, or whose
target lies before crossing 0, has no target event. Only one crossing in ``P`` is
this node's, so most L1As get short records.

The decision is taken with ``O``, ``Q`` and ``F`` at ``c = t0(X) + 3`` and with
``a = t0(X) + 5``, in this order:

1. When ``Q(c) = K`` or ``8192 - O(c) < 2``, not even a short record fits: the
   L1A is refused. It is counted in ``L1A_REFUSED`` and the lost-L1A flag is set
   in the header of the next record accepted.
2. With no target event, or with ``a + c_j - W_j > R`` (expired even with an idle
   engine), the record is short and flagged not held.
3. The record is full when ``8192 - O(c) >= 2 + payload`` and
   ``max(a + 1, F(c)) + c_j - 1 - W_j <= R``; its copy then ends before the event
   can be overwritten.
4. Otherwise the record is short and flagged overflow.

Every record that is not refused is counted in ``L1A_ACCEPTED``, and the event
counter advances for every L1A that tfc accepts, refused or not.

Throttle
~~~~~~~~

``m_throttle`` during crossing ``X + 1`` (from cycle ``t0(X) + 9`` through
``t0(X) + 17``) is high when any of the following holds at
``c = t0(X) + 7``, with ``D`` (``THROTTLE_DEPTH``) and ``LAT`` from the bank
active on cycle ``c``:

* ``8192 - O(c) < (D + 1) * M_MAX``;
* ``K - Q(c) < D + 1``;
* ``B(c) > R - 9 * LAT - (D + 1) * C_MAX``.

So the L1A of crossing ``X`` counts in the throttle of crossing ``X + 1``.
``M_MAX`` and ``C_MAX`` are absolute maxima, never the current configuration's,
because L1As keep selecting old events with larger packets for an L1A latency
after a commit that lowers N or P. A sender that holds its L1As within ``D``
crossings of throttle rising never sees an overflow or a refusal. ``D`` from 7
upwards keeps throttle high, because ``8 * M_MAX`` exceeds the derandomizer. An
L1A received on a crossing with throttle high is counted in ``L1A_THROTTLED``
whatever its outcome. After a core reset, ``m_throttle`` stays high until
crossing 1 after the schedule locks.

Packet format
~~~~~~~~~~~~~

Packets leave in acceptance order. Each is its derandomizer words followed by a
CRC word, which has ``m_rdo_last`` high. The port timing is otherwise free: the
valid may drop between any two words.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - header
     - 63:56
     - marker, ``0x5A``
   * - header
     - 55
     - full record
   * - header
     - 54
     - not held (no target event, or expired)
   * - header
     - 53
     - tower saturation (full records)
   * - header
     - 52
     - sparse tower section (full records)
   * - header
     - 51
     - overflow
   * - header
     - 50
     - lost L1A: an L1A was refused since the previous record
   * - header
     - 49:48
     - reserved, zero
   * - header
     - 47:24
     - event number
   * - header
     - 23:12
     - bunch of the L1A's crossing
   * - header
     - 11:0
     - payload word count
   * - tag
     - 63:32
     - orbit of the L1A's crossing
   * - tag
     - 31:16
     - target event ``seq`` (zero without a target event)
   * - tag
     - 15
     - target event epoch (zero without a target event)
   * - tag
     - 14:12
     - reserved, zero
   * - tag
     - 11:0
     - non-zero tower count ``z_j`` (full records, zero otherwise)

The event number, bunch and orbit are the tags tfc gives the L1A, so an L1A on
the last bunch of an orbit carries that bunch and the old orbit. The payload of a
full record is the frame header (lanes 0 to 3 as four words), each sent cluster
record (lanes 0 to 3), and the tower section. A dense section is 512 words, word
``w`` holding tower ``4w + k`` in bits ``16k + 15:16k``. A sparse section lists
the non-zero towers in ascending index as 32-bit entries (bits 31:16 the tower
index, bits 15:0 its sum), two to a word with the first in bits 31:0; an odd last
entry leaves bits 63:32 zero.

The CRC word holds in bits 31:0 the zlib CRC-32 of all earlier words of the
packet, each least significant byte first, and zero in bits 63:32. In Python,
``zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words))``.

Resets, commits and RESYNC
~~~~~~~~~~~~~~~~~~~~~~~~~~

* RESYNC clears only the event counter. Events in the rings, queued records and
  the derandomizer are untouched.
* A core reset discards every event in the rings, every queued record and the
  derandomizer contents, clears ``O``, ``Q``, ``F``, the lost-L1A flag and the
  statistics. The port goes idle as stated under clocks and resets, so a packet
  being sent is cut after its word of cycle ``r0``.
* An APB reset alone does not disturb the readout.
* A commit changes ``L1A_LATENCY`` and ``THROTTLE_DEPTH`` from the crossing on
  which the banks swap. Records already accepted keep their sizes and copy times,
  and events already written keep their contents, so a commit that lowers N or P
  changes nothing for them.

Readout proofs
~~~~~~~~~~~~~~

``make formal`` proves the readout rules below with SymbiYosys at reduced
sizes, set through the parameters of the rdo modules. A sender obeys throttle
``D`` crossings late when it sends an L1A on crossing ``X`` only if
``m_throttle`` was low on crossing ``X - D``. The target event of every L1A is
taken as any event whose frame header ``W`` satisfies
``9 * P <= a - W <= 9 * LAT + 5 - 9 * P``, with any packet size up to
``M_MAX`` and any copy time up to ``C_MAX``, so a commit that lowers N or P is
covered. The same properties are concurrent assertions in ``abd_rdo_checker``
and ``abd_rdo_readout_checker``, which run in every rdo unit test and every
top-level test. There the sender is followed from reset, and the throttle
assertions stop applying once it sends an L1A the rule forbids, or ``D``
changes while the readout holds records.

.. list-table::
   :header-rows: 1

   * - task
     - design and reduced sizes
     - environment
     - proved
   * - ``throttle:depth0``, ``depth1``, ``depth3``, ``depth15``
     - ``abd_rdo_accept`` with ``K = 4``, 48 derandomizer words,
       ``M_MAX = 12``, ``C_MAX = 30``, ``R = 300``
     - a sender ``D`` crossings late (``D = 3`` is the largest that lets
       throttle fall at these sizes, as ``D = 6`` is at full size), any
       ``LAT`` up to 1000, any port backpressure
     - by k-induction (depth 3): no L1A is refused, no overflow record is
       made, ``O`` never exceeds the derandomizer, ``Q`` never exceeds ``K``,
       and every full record's copy ends by ``W + R``
   * - ``throttle:decision``
     - as above
     - L1As on any crossing, throttle ignored
     - by k-induction (depth 3): every L1A is refused, or gets a full, short
       or overflow record, exactly as the acceptance rules above decide, and
       every full record's copy ends by ``W + R``
   * - ``records:bmc``
     - ``abd_rdo_accept`` and ``abd_rdo_copy`` with ``K = 2``, 32
       derandomizer words, one tower row per event and at most one cluster
       record, sparse and dense tower sections with 0, 1, 9 or 16 non-zero
       towers in each group of 16
     - any L1A and port pattern, an L1A possible every four cycles
     - to depth 20: every accepted record is written into the derandomizer
       exactly once, in acceptance order, as one packet whose length is the
       one fixed at acceptance, and no write exceeds the free space
   * - ``derand:prove``
     - ``abd_rdo_derand`` and ``abd_rdo_packet`` with 16 words
     - any well-framed write stream within the free space, any backpressure
     - by k-induction: every word leaves the port once and in order, one CRC
       word closes each packet of the write stream
   * - ``ring:prove``
     - ``abd_rdo_ring`` with 16 rows of 32 bits and its four-row queues
     - no bank written, and no bank read, on two cycles in a row; a row read
       at least three cycles after its write
     - by k-induction: a queue never holds more than one row, and a read
       returns the row's last written value

The records bound of 20 cycles reaches, from reset, a refused L1A behind a
full queue of two and the third record written behind two others. The port
side of the record order follows from the derandomizer proof, because the
packets at the port are exactly the packets of the write stream. The two ring
rules are asserted in ``abd_rdo_checker`` for both rings, and the copy
engine's reads are also asserted in ``records:bmc``.

APB transfers
-------------

The APB slave hands each access to the core through a four-phase request and
acknowledge, and each of the two crosses its clock boundary through a two-flop
synchronizer. The slave raises the request at the end of the setup phase once
it has seen the acknowledge of the previous access low, and asserts PREADY once
it has seen the acknowledge high. The request falls when the transfer
completes, and the core drops the acknowledge when it has seen the request low.

PREADY is asserted no later than five ``pclk`` periods plus ten ``clk``
periods after the end of the setup phase. An access therefore has at most
``5 + floor(10 * f_pclk / f_clk)`` wait cycles:

.. list-table::
   :header-rows: 1

   * - ``pclk``
     - wait cycles at most
   * - equal to ``clk`` (360 MHz)
     - 15
   * - 100 MHz
     - 7
   * - slower than ``clk``/10 (36 MHz), down to ``clk``/32
     - 5

The worst case is an access set up right after the previous one. The previous
request falls when that transfer completes, one ``pclk`` period before the new
setup phase ends. The core drops its acknowledge within four ``clk`` cycles of
the fall, the slave raises the new request within three ``pclk`` cycles after
that, the core acknowledges within six ``clk`` cycles (four for the registers
that the register file answers itself), and PREADY follows within three
``pclk`` cycles.

The bound holds for every access that is not cut by an APB reset, including
those that meet a core reset. Counting the ``pclk`` rising edges after ``rst``
rises or falls:

* An access whose setup phase ends between the third rising edge after ``rst``
  rises and the second rising edge after it falls, both included, completes in
  its first access cycle with PSLVERR and is not performed.
* An access in progress when ``rst`` rises, or whose setup phase ends on the
  first or second rising edge after it, gets PSLVERR with PREADY driven from the
  third rising edge after the rise, so the master takes PREADY on the fourth,
  unless PREADY came earlier. Whatever it wrote is cleared by the core reset.
* An access whose setup phase ends on the third rising edge after ``rst`` falls,
  or later, is performed as usual.
* An APB reset ends the access in progress without PREADY. The first access
  after it waits two ``pclk`` cycles for the acknowledge synchronizer to refill,
  which the bound covers.

``make formal`` proves the bound with SymbiYosys on ``abd_rdo_apb`` and
``abd_rdo_regs``. The master makes any sequence of reads and writes over eight
registers that include every kind (answered by the register file, forwarded to
a unit, read-only), the units answer with any data and hit, and either reset
may come at any time and last any allowed length.

.. list-table::
   :header-rows: 1

   * - task
     - ``pclk``
     - proved by PDR
   * - ``handshake:prove``
     - each half period anywhere from one ``clk`` half period to 32, so the
       ratio may drift over the whole range
     - at most 15 wait cycles, and each step above within its count of rising
       edges of the clock that takes it (4 ``clk``, 3 ``pclk``, 6 ``clk``,
       3 ``pclk``), which sum to the bound in time at any ratio
   * - ``handshake:div4``
     - ``clk``/4 from any phase, next to 100 MHz
     - at most 7 wait cycles
   * - ``handshake:div32``
     - ``clk``/32 from any phase
     - at most 5 wait cycles

``handshake:cover`` reaches two completed accesses, PSLVERR during a core reset
and a wait of 15 cycles, so the bound is met exactly at ``pclk`` equal to
``clk``. ``abd_rdo_checker`` asserts the bound in every simulation, with the
two clock periods measured (``ready_within_bound``).

Register map
------------

The APB data width is 32 bits. Unmapped addresses complete with PSLVERR, and so
do writes to read-only registers. Configuration registers and tables are banked
(shadow and active) as described under configuration epochs. Statistics are
32-bit saturating counters in the core domain, cleared by a core reset and by a
write of 1 to ``STAT_CLEAR``.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0xABDC0001``
   * - ``0x0004``
     - ``STATUS``
     - RO
     - 0 commit pending, 1 commit busy, 2 active epoch, 3 schedule locked,
       4 ``CUT_SEEN``, 5 ``CUT_APPLIED``
   * - ``0x0008``
     - ``COMMIT``
     - WO
     - 0 request
   * - ``0x000C``
     - ``STAT_CLEAR``
     - WO
     - 0 clear all statistics
   * - ``0x0010``
     - ``EVENT_COUNT``
     - RO
     - event counter (next L1A number)
   * - ``0x0014``
     - ``ORBIT_COUNT``
     - RO
     - orbit counter
   * - ``0x0100``
     - ``TM_PERIOD``
     - RW, banked
     - 4:0 P, 6 to 24 (reset 6)
   * - ``0x0104``
     - ``LATENCY``
     - RW, banked
     - 6:0 L, ``L_MIN`` to 126 (reset 126)
   * - ``0x0108``
     - ``OUT_COUNT``
     - RW, banked
     - 7:0 N, 0 to 128 (reset 16)
   * - ``0x010C``
     - ``LANE_MASK``
     - RW, banked
     - 15:0 active lanes (reset ``0xFFFF``)
   * - ``0x0110``
     - ``ORBIT_LENGTH``
     - RW, banked
     - 11:0, 1024 to 4095 (reset 3564)
   * - ``0x0114``
     - ``L1A_LATENCY``
     - RW, banked
     - 9:0 crossings, 1 to 1000 (reset 500)
   * - ``0x0118``
     - ``THROTTLE_DEPTH``
     - RW, banked
     - 3:0 D (reset 2)
   * - ``0x011C``
     - ``GEOMETRY``
     - RW, banked
     - 6:0 rows, 1 to 64 (reset 64); 15:8 phi bins, 1 to 192 (reset 192)
   * - ``0x0120``
     - ``SEED_THRESHOLD``
     - RW, banked
     - 21:0 (reset 64)
   * - ``0x0124``
     - ``OUT_THRESHOLD``
     - RW, banked
     - 28:0 (reset 0)
   * - ``0x0128``
     - ``TREE_COUNT``
     - RW, banked
     - 5:0 trees in use, 0 to 32 (reset 0)
   * - ``0x012C``
     - ``TIME_MODE``
     - RW, banked
     - 0 lanes 12 to 15 carry the ToA of lanes 0 to 11 (reset 0)
   * - ``0x0130``
     - ``SPLIT_MODE``
     - RW, banked
     - 0 cells within reach of two seeds are shared (reset 0)
   * - ``0x0400 + 4l``
     - ``LAYER[l]``, l = 0..46
     - RW, banked
     - 11:0 gain (reset 256); 13:12 region (reset 0 for layers 0 to 12, 1 for
       13 to 25, 2 for 26 to 46); 20:16 R2 (reset 8)
   * - ``0x0500 + 4t``
     - ``TYPE_WEIGHT[t]``, t = 0..3
     - RW, banked
     - 7:0 weight (reset 64)
   * - ``0x0600 + 4r``
     - ``ROW[r]``, r = 0..63
     - RW, banked
     - 7:0 prescale (reset 128); 10:8 half-width, 0 to 6 (reset 1)
   * - ``0x0700 + 4d``
     - ``SPLIT_ATTEN[d]``, d = 0..18
     - RW, banked
     - 7:0 attenuation at squared distance ``d`` in sixteenths of a factor of
       two (reset ``8d``)
   * - ``0x0800 + 0x20k + 4i``
     - ``LANE_STAT[k][i]``, k = 0..15
     - RO
     - i = 0 words, 1 packets, 2 header errors, 3 CRC errors, 4 alignment
       losses, 5 dropped records, 6 status (bit 0 aligned, bit 1 usable),
       7 time check errors (lanes 12 to 15, zero on the others)
   * - ``0x0A00 + 4i``
     - ``CHIP_STAT[i]``
     - RO
     - i = 0 BC0 errors, 1 fast-control spacing errors, 2 events, 3 seed cap
       events, 4 window cap events, 5 Q cap events, 6 truncated frames,
       7 late frames, 8 tower overflows, 9 L1As accepted, 10 L1As throttled,
       11 L1As refused, 12 records not held, 13 overflow records, 14 packets
       sent, 15 readout words sent (CRC words included)
   * - ``0x2000 + 0x80t + 4n``
     - ``TREE_NODE[t][n]``, t = 0..31, n = 0..14
     - RW, banked
     - 15:0 threshold; 19:16 feature (0 to 11)
   * - ``0x2040 + 0x80t + 4k``
     - ``TREE_LEAF[t][k]``, k = 0..15
     - RW, banked
     - 11:0 signed leaf value (tree tables reset to 0)

A write with a field value outside its stated range completes with PSLVERR and
has no effect. Reads of ``COMMIT`` and ``STAT_CLEAR`` return zero. Reserved bits read as zero and are ignored on write. When an APB
write and a commit meet (the write sampled by the core on the cycle the banks
swap), the write is refused, because a pending commit refuses writes from the
moment it is requested. A core-side update of a statistic and ``STAT_CLEAR`` on
the same cycle leave the counter cleared.

Each ``CHIP_STAT`` count changes within a bound of its cause:

* a fast-control count (0 and 1) within four cycles of the cycle that it counts;
* an event count (2 to 8) after the first cycle of its slot and by the cycle of
  the first word of its frame;
* an L1A count (9 to 13) within ten cycles of the fast-control slot that
  carries the L1A;
* a readout count (14 and 15) within two cycles of the transfer on the readout
  port.

Internal interfaces
-------------------

The units pass data on fixed-latency buses without backpressure. Every bus
carries the event's ``seq`` and epoch with it, so a unit needs no schedule of its
own beyond its pipeline depth. Names below are the signal prefixes used in the
top level.

* ``sch_*`` (tfc): the read strobe of packet word ``j`` with ``seq``, epoch, P,
  bunch, orbit and first/last-word markers; the frame start with ``seq``; the
  commit handshake with rdo (``commit_req``, ``commit_busy``, ``active_epoch``).
  ``sch_lane_valid`` and ``sch_lane_bc0`` (tfc to lnk) hold one register copy
  per group of four lanes of the read strobe and of the bunch 0 slot flag (word
  0 of a slot at bunch 0). They equal ``sch_valid`` and ``sch_first`` with a zero
  bunch on every cycle, and each lane group reads its own copy, because a single
  flop cannot drive every kept lane within the cycle.
* ``cfg_*`` (rdo to every unit with tables): ``cfg_valid``, ``cfg_write``,
  ``cfg_addr`` (word address), ``cfg_wdata``, ``cfg_bank``; each unit answers
  ``cfg_rdata`` and ``cfg_hit`` one cycle later. ``cfg_copy`` with ``cfg_bank``
  copies the other bank into ``cfg_bank`` in one cycle. Scalar registers of both
  banks are exported by rdo as ``cfg_scalars0`` and ``cfg_scalars1``. rdo
  drives every unit with its own register copy of the fields that the unit
  reads, and all copies carry the same values on the same cycles. Every unit
  takes ``cfg_valid``, ``cfg_write`` and the whole of ``cfg_addr``. A unit's
  ``cfg_wdata`` holds only its bits of the written word, at their places in
  the word (clu's ``cfg_wdata[20:16]`` is the R2 field of ``LAYER``).

  .. list-table::
     :header-rows: 1

     * - unit
       - ``cfg_wdata``
       - ``cfg_bank`` and ``cfg_copy``
       - ``stat_clear``
     * - tfc, lnk, twr, sed, out
       - none
       - no
       - yes
     * - unp
       - 13:0
       - yes
       - yes
     * - hst
       - 10:8
       - yes
       - no
     * - clu
       - 20:0 (R2 of ``LAYER`` in 20:16, ``SPLIT_ATTEN`` in 7:0)
       - yes
       - yes
     * - bdt
       - 19:0
       - yes
       - no

* ``lnk_*`` (lnk to unp): the 16 words of a read cycle, the per-lane usable,
  TC-word and tower-word bits, the event's ``T_max`` and per-lane error bits.
* ``unp_lane_misaligned`` (unp to lnk): a one-cycle pulse per lane, registered
  after the vote, five cycles after lnk read the judged word. lnk treats the lane
  as lost right after that read and hunts the words written since, also when the
  lane has lost alignment by itself in between. The word read next has already
  left lnk marked usable, so unp masks it, and lnk withdraws its word count and
  CRC error.
* ``unp_*`` (unp to hst, clu, acc, twr): 32 cell slots (valid, row, phi, layer,
  ``E``, ``H``, region), the open row before and after the cycle, the pair, the
  TC-end strobe, the event's weighted input total and its flags; and 32 tower
  slots. Cell slot ``2l + s`` holds the record of slot ``s`` of lane ``l``.
  ``unp_cell_toa`` holds each cell slot's ToA when the cell is timed and 0
  otherwise, so a cell is timed exactly when its ToA on the bus is not 0.
* ``sed_*`` (sed to clu and acc): up to 32 kept seeds per cycle in raster
  order with the first ID, their rows and phis and their weights ``G``
  (``sed_seed_weight``, 9 bits per seed); the rows finished; the seed count and
  cap flags at the end of the event.
* ``clu_*`` (clu to acc): the released word's 32 cells with a clustered bit and
  the ToA of ``unp_cell_toa``, the word's floor, the release end of an event,
  and the energy of cells not stored. Each clustered cell has a primary part:
  ``clu_cell_id`` with the part's energy in the cell's energy field. A shared
  cell (``clu_cell_shared``) also has a secondary part, ``clu_cell_second_id``
  and ``clu_cell_second_energy``. The primary part is ``s1``'s unless only
  ``s2`` is a member, so every clustered cell has a primary part of which it is
  a member, and the two parts of a shared cell are ``s1``'s and ``s2``'s, in
  that order. An unclustered cell keeps its whole ``E`` in the energy field.
  With ``SPLIT_MODE`` clear no cell is shared and the primary part is the
  whole cell.
* ``acc_*`` (acc to prp): four consecutive closed clusters per cycle with all
  their sums (``ABD_CSUM_*`` of the shared header, the shared count included),
  and the event end with the cluster count, totals and flags.
* ``prp_*`` (prp to bdt): four clusters per cycle with their record fields.
* ``bdt_*`` (bdt to out): the ``prp_*`` bus delayed by the fixed tree latency,
  with the score written into each record. bdt takes each event's epoch from the
  ``sch_*`` strobe of the event's first word.
* ``twr_*`` (twr to rdo and out): for each event, 32 rows of 64 tower sums on
  consecutive cycles (``twr_valid``, ``twr_seq``, ``twr_row`` 0 to 31, ``twr_sums``
  with tower ``64r + k`` saturated to 16 bits in bits ``16k + 15:16k``), and with
  the last row the non-zero count (12 bits, 0 to 2048) and the saturation bit.
  The rows of event ``seq`` start after its last tower partial and end before its
  frame header. On cycles without ``twr_valid`` or ``twr_event_valid`` the
  fields that go with them are zero. ``twr_event_*`` carries the event's tower flag to out at least 9
  cycles before the frame header. Counted from the cycle on which the event's
  last word is on the ``unp_*`` bus, ``twr_event_*`` comes 1 cycle later and row
  ``r`` comes ``4 + r`` cycles later.

* Inside rdo, the acceptance side (pointer table, rings, queue, throttle,
  statistics) hands records to the copy engine: ``rec_valid`` with ``rec_record``
  (the head record, laid out as the ``ABD_RD_*`` fields of the shared header) and
  ``rec_take`` from the engine on the first cycle of the record's copy, which
  is the cycle after the previous copy ends or after the record is accepted. The
  engine reads the rings through ``frame_read_*`` (row address) and
  ``tower_read_*`` (event slot times 32 plus row), with the data two cycles
  later, because the rings register every macro pin. The engine's derandomizer
  writes therefore run one cycle behind its copy cycles. It reports every port
  transfer as ``sent_word`` (any word but a CRC word) or
  ``sent_packet`` (a CRC word), from which ``O`` and the statistics are counted.

An event's clusters leave acc and prp in ID order, and its event end follows its
last cluster. out accepts an event's clusters, its prp event end and its unp event
bus in any order, because clusters seeded in the first rows close long before the
event's last input word carries its tags. All three must be in 9 cycles before the
event's frame header.
