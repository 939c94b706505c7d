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
- prp computes the properties on four paths, and out ranks the clusters as they
  arrive and packs the frame L cycles after the last input word.
- rdo holds the APB slave, the register file and the configuration port that
  writes every table in the units; the readout path is not built yet.

Latency budget
--------------

The budget after the event's last input word, in cycles, from the plan:

.. list-table::
   :header-rows: 1

   * - step
     - budget
   * - lnk and unp pipeline
     - 6
   * - seeds of the last rows (S)
     - 12
   * - clu residual drain (at most Q = 40 words) and candidate pipeline
     - 45
   * - acc sort, merge, route, update
     - 7
   * - prp backlog at the last close (at most 19) and pipeline
     - 33
   * - bdt
     - 6
   * - out sort and frame start
     - 4
   * - total, target for L_MIN
     - about 113, limit 126
