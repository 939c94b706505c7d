Test plan
=========

We verify the chip at two levels. Each unit with its own testbench is driven
from vectors that a Python script writes from the specification, and the
whole-chip testbench ``tb_ctp`` drives the ports through bus-functional models
of the lanes, fast control, APB and the two sinks. It compares every output
frame word on its cycle, every readout packet and the throttle on every crossing
with the reference model. Every test runs with assertions on, from a random
initial state (``--x-initial unique`` with ``+verilator+rand+reset+2``) and on a
fixed seed (``SEED``, 1 by default).

Rules are checked in two ways. Data are compared word by word with the model or
with an independent computation in the test's own script. Handshakes, FIFOs,
ownership and fixed latencies are asserted in the bound checkers in
``dv/checkers``. The cover points below sit in a ``COVER POINTS`` section at the
end of each checker module, as one named ``cover property`` each, so a build with
``--coverage-user`` counts them and ``make coverage`` lists every point that no
run of ``make test`` hit. A point shows that the interesting case
happened in a run. It does not check the outcome, which is the job of the
comparison and the assertions.

A point counts as hit for this plan when any run of any testbench hits it.
Verilator keeps one counter for all the instances of a checker in a generate
array (the 16 lanes of lnk, the banks of acc, the slots of twr), so such a point
is hit when any instance hits it. The same point in two testbenches gets two
counters, one per hierarchy.

Tests
-----

.. list-table::
   :header-rows: 1

   * - target
     - what it drives
   * - ``test-lnk``
     - lnk alone: skews, CRC and header errors, slipped and lost words,
       link down, lane mask and statistics
   * - ``test-tfc``
     - tfc alone: fast-control spacing, BC0 errors, orbit wraps, L1A and RESYNC
       in one slot, commits near the orbit boundary and the transition gap
   * - ``test-unp``
     - unp alone: the row vote, dropped records, per-cell arithmetic and towers
   * - ``test-twr``
     - twr alone: up to five partials per tower, saturation, reset in mid-event
   * - ``test-hst``
     - hst with sed: histogram, smoothing, seeds and both seed caps
   * - ``test-clu``, ``test-clu-macros``
     - clu alone, with and without RAM macros: release timing, Q cap,
       equidistant cells and the candidate limit
   * - ``test-acc``
     - acc alone: merging, forwarding, cap flags and event order
   * - ``test-prp``
     - prp accuracy over 20,000 random clusters and the edge clusters, then the
       unit on stimulus from the model
   * - ``test-bdt``
     - bdt alone: random tables, saturation, tree counts and table writes
   * - ``test-out``
     - out alone: ranking, threshold, slot count and arrival order
   * - ``test-rdo``
     - the APB slave and register file: register classes, commits, core and APB
       resets in mid-access, the first access after each reset
   * - ``test-rdo-accept``
     - the acceptance side of rdo: L1A outcomes, queue, throttle and rings
   * - ``test-rdo-readout``
     - the copy engine, derandomizer and packetizer with sink backpressure
   * - ``test-common``, ``test-common-macros``
     - the RAM wrappers and the sort network
   * - ``test-model``
     - the reference model's own checks
   * - ``test-top-<case>``
     - ``tb_ctp`` on a case file in ``dv/tests/cases`` (list below)
   * - ``test-top-directed-<name>``
     - ``tb_ctp`` on ``top_directed`` with one lane fault selected by name
   * - ``test-latency``
     - the smallest passing L by bisection on the two latency cases
   * - ``make formal``
     - the derandomizer with the packetizer, nothing lost or duplicated, at a
       reduced size

The top-level cases of ``make test`` are ``occupancy_p6``, ``_p12`` and ``_p24``
(2,000 events from empty to full), ``mode_change``, ``resets``, ``showers_p6``,
``back_to_back_p6`` and ``_p12``, ``latency_p6`` and ``_p12``, ``lane_errors``,
``lane_slip``, ``clustering``, ``l1a_resync``, the readout cases ``rdo_orbit_wrap``,
``rdo_burst``, ``rdo_node_events_p6``, ``rdo_full_copy_p24``, ``rdo_commit_lower``,
``rdo_ignore_throttle``, ``rdo_resync``, ``rdo_resets``, ``rdo_commit_inflight``
and the nine ``rdo_duty_p<P>_<class>`` cases, and ``trees_random``,
``trees_saturate``, ``trees_commit``, ``towers_full_p24`` and ``towers_p6``. The
directed lane tests are ``skew``, ``crc``, ``header``, ``slip``, ``drop``,
``silent``, ``late_bc0``, ``lost_mid``, ``misaligned_last1`` to ``_last3``,
``misaligned_before_bc0`` and ``misaligned_before_bc0_last4``.

Lanes (lnk)
-----------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - header check at word 0 (marker, BC0 flag, crossing tag, ``T + W + 2``)
     - ``test-lnk``, ``test-top-directed-header``, ``test-top-lane_errors``
     - ``cover_header_error``
   * - CRC-32 at word ``9P - 1``
     - ``test-lnk``, ``test-top-directed-crc``, ``test-top-lane_errors``
     - ``cover_crc_error``
   * - alignment loss and the hunt for the next BC0 header
     - ``test-lnk``, ``test-top-lane_errors``, ``test-top-lane_slip``,
       ``test-top-directed-silent``, ``-drop``, ``-slip``
     - ``cover_align_loss``
   * - read from an empty FIFO (link down, a late or missing word)
     - ``test-lnk``, ``test-top-directed-silent``, ``test-top-lane_errors``
     - ``cover_empty_read``
   * - FIFO overflow of a hunting lane
     - ``test-top-directed-late_bc0``, ``test-top-rdo_resets``
     - ``cover_fifo_overflow``
   * - loss declared by the row vote, with the lane put back on its judged word
     - ``test-lnk``
     - ``vote_realigned_seen``, ``vote_rewind_seen``
   * - a lane lost in mid-event and on each of the last three words of its
       packet
     - ``test-top-directed-lost_mid``, ``-misaligned_last1`` to ``_last3``,
       ``-misaligned_before_bc0``, ``-misaligned_before_bc0_last4``
     - ``cover_align_loss``, ``cover_vote_misaligned``
   * - skew anywhere in 2 to 28 cycles, per lane
     - ``test-top-directed-skew``, every top-level case with ``skew`` or
       ``skew_seed``
     - none, the skew is not visible to the checker
   * - a BC0 header that arrives late
     - ``test-top-directed-late_bc0``
     - none

Fast control and schedule (tfc)
-------------------------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - orbit wrap with the counters in one copy
     - ``test-tfc``, ``test-top-l1a_resync``, ``test-top-mode_change``
     - ``cover_orbit_wrap``
   * - L1A on the last bunch of the orbit, tagged with the old orbit
     - ``test-tfc``, ``test-top-l1a_resync``, ``test-top-rdo_orbit_wrap``
     - ``cover_l1a_last_bunch``
   * - RESYNC and L1A in one slot (the L1A is numbered 0)
     - ``test-tfc``, ``test-top-l1a_resync``
     - ``cover_l1a_with_resync``
   * - commit while the schedule is unlocked takes effect at once
     - ``test-tfc``, every top-level case (configuration is written before
       the first BC0)
     - ``cover_commit_unlocked``
   * - transition gap when P or L is reduced
     - ``test-tfc``, ``test-top-mode_change``
     - ``cover_transition_gap``
   * - commit with old-epoch events in flight
     - ``test-tfc``, ``test-top-mode_change``, ``test-top-rdo_commit_inflight``,
       ``test-top-trees_commit``
     - ``cover_commit_busy_traffic``
   * - BC0 errors and fast-control spacing errors, counted, phase never moved
     - ``test-tfc`` (no top-level case sends them on purpose)
     - ``cover_bc0_error``, ``cover_spacing_error``
   * - fixed output latency ``L`` whatever the data
     - ``test-top-latency_p6``, ``_p12``, ``test-latency``, the occupancy cases
       (``a_frame_phase`` in the top checker)
     - none, the latency is asserted on every frame

Unpacking (unp)
---------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - pair raised when ``A_hi > A_lo``
     - ``test-unp``, every top-level case with cells
     - ``cover_pair_raised``
   * - two rows closing on one cycle
     - ``test-unp``, the occupancy cases
     - ``cover_two_rows_close``
   * - 32 cells accepted on one cycle, none lost
     - ``test-unp``, every top-level case with full events
     - ``cover_full_cycle``
   * - a lane declared misaligned after four disagreeing cycles
     - ``test-unp``, ``test-top-lane_errors``
     - ``cover_vote_misaligned``
   * - records dropped and counted, the drop flag set
     - ``test-unp``, ``test-top-lane_errors``
     - ``cover_record_dropped``
   * - per-cell arithmetic (gain, type weight, prescale, region)
     - ``test-unp``, every top-level case through the frame totals
     - none, compared word by word

Towers (twr)
------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - a fifth partial is dropped and sets the tower flag
     - ``test-twr``, ``test-top-towers_p6``
     - ``cover_fifth_partial``
   * - every tower non-zero (count 2048, dense section)
     - ``test-twr``, ``test-top-towers_full_p24``
     - ``cover_every_tower``
   * - a sum above ``0xFFFF`` sets the saturation bit
     - ``test-twr``, ``test-top-towers_p6``, ``test-top-towers_full_p24``
     - ``cover_saturated``
   * - two partials of one tower on consecutive cycles (forwarded update)
     - ``test-twr``, ``test-top-towers_p6``, ``test-top-towers_full_p24``
     - ``forwarded_update``

Histogram and seeds (hst, sed)
------------------------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - histogram, phi and r/z smoothing, bit exact
     - ``test-hst``, every top-level case through the clusters
     - none, compared word by word
   * - next event starting while the row engine ends the previous one
     - ``test-hst``, ``test-top-occupancy_p6``
     - ``cover_event_handover``
   * - more than 128 local maxima (seed cap)
     - ``test-hst``, ``test-top-clustering``, ``test-top-back_to_back_p6``
     - ``cover_seed_cap``
   * - more than 32 seeds in 8 rows (window cap)
     - ``test-hst``, ``test-top-clustering``
     - ``cover_window_cap``

Clustering (clu)
----------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - storage cap Q = 40 sets the Q cap flag
     - ``test-clu``, ``test-top-showers_p6``
     - ``cover_q_cap``
   * - FIFO holding 40 words or more
     - ``test-clu``, ``test-top-showers_p6``
     - ``cover_fifo_deep``
   * - a word of the next event stored while the previous event is released
     - ``test-clu``, ``test-top-back_to_back_p6``
     - ``cover_two_events_stored``
   * - a cell equidistant from two seeds goes to the lower ID
     - ``test-clu`` (directed), ``test-top-clustering``
     - none, the tie is decided inside the comparison tree
   * - more than eight qualifying seeds, nearest kept
     - ``test-clu`` (directed)
     - none

Accumulation, properties and trees (acc, prp, bdt)
--------------------------------------------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - cells of one cluster merged in one cycle
     - ``test-acc``, every top-level case with showers
     - ``cover_cells_merged``
   * - read-modify-write forwarding on a cluster still held
     - ``test-acc``
     - ``cover_forwarded_update``
   * - 128 clusters in one event
     - ``test-acc``, ``test-top-clustering``
     - ``cover_max_clusters``
   * - energy invariant, bit for bit
     - every top-level case (frame header lanes 2 and 3)
     - none
   * - means and fractions within 1 LSB, widths within 2 LSB
     - ``test-prp``
     - none
   * - an event end on the cycle of the next event's first group
     - ``test-prp``
     - ``cover_end_beside_group``
   * - a cluster with ``E = 0`` has every property 0
     - ``test-prp`` (one cluster in 25 has no cells)
     - ``cover_zero_energy_cluster``
   * - score saturated at 32767 and at -32768
     - ``test-bdt``, ``test-top-trees_saturate``
     - ``cover_score_max``, ``cover_score_min``
   * - 32 trees in use
     - ``test-bdt``, ``test-top-trees_random``, ``test-top-trees_saturate``
     - ``cover_all_trees``
   * - table writes to the shadow bank while events are scored
     - ``test-bdt``, ``test-top-trees_commit``
     - ``cover_table_write_in_traffic``

Output (out)
------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - more eligible clusters than slots sets the truncation flag
     - ``test-out``, ``test-top-clustering`` and most cases with clusters
     - ``cover_truncated``
   * - all 128 slots used (``N = 128`` at P = 24)
     - ``test-out``, ``test-top-mode_change``, ``test-top-occupancy_p24``
     - ``cover_all_slots``
   * - clusters below ``OUT_THRESHOLD`` not eligible
     - ``test-out`` (every top-level case keeps the threshold at 0)
     - ``cover_below_threshold``
   * - clusters of an event arriving before its tags
     - ``test-out``, ``test-top-mode_change``, ``test-top-rdo_burst``
     - ``cover_clusters_before_tags``

Readout, throttle and APB (rdo)
-------------------------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - queue of 16 records full
     - ``test-rdo-accept``, ``test-top-rdo_ignore_throttle``
     - ``cover_queue_full``
   * - refused L1A, then the lost-L1A flag in the next record
     - ``test-rdo-accept``, ``test-top-rdo_ignore_throttle``,
       ``test-top-rdo_resets``
     - ``cover_refused``, ``cover_lost_flag``
   * - short record flagged overflow
     - ``test-top-rdo_ignore_throttle``
     - ``cover_short_overflow``
   * - short record without a target event (not held)
     - ``test-rdo-accept``, every case with L1As
     - ``cover_not_held``
   * - full record with a dense and with a sparse tower section
     - ``test-rdo-accept``, ``test-top-towers_full_p24``, ``test-top-towers_p6``
     - ``cover_full_dense``, ``cover_full_sparse``
   * - throttle rising before the buffer fills, and L1As sent under it
     - ``test-rdo-accept``, ``test-top-rdo_burst``, ``test-top-rdo_ignore_throttle``
     - ``cover_throttle_rise``, ``cover_l1a_throttled``
   * - derandomizer within one maximum packet of full
     - ``test-rdo-accept``, ``test-top-rdo_ignore_throttle``
     - ``cover_derand_nearly_full``
   * - copy backlog longer than one maximum copy
     - ``test-rdo-accept``, ``test-top-rdo_burst``
     - ``cover_copy_backlog``
   * - ring retention: an event copied late in its hold
     - ``test-rdo-accept``, ``test-top-rdo_node_events_p6`` (L1A latency 512)
     - none
   * - backpressure on the readout port
     - ``test-rdo-readout``, every top-level case with a random ready
       (``rdo_duty``, ``rdo_burst``, ``rdo_resets``)
     - ``cover_port_backpressure``
   * - packets sent back to back
     - ``test-rdo-readout``, ``test-top-towers_full_p24``
     - ``cover_packets_back_to_back``
   * - a record waiting for the copy engine
     - ``test-rdo-readout``, ``test-top-rdo_burst``
     - ``cover_record_waits``
   * - APB access during a core reset completes with PSLVERR
     - ``test-rdo``, ``test-top-rdo_resets``
     - ``cover_apb_in_core_reset``
   * - APB reset cutting an access (``CUT_SEEN``, ``CUT_APPLIED``)
     - ``test-rdo``, ``test-top-resets``
     - ``cover_apb_cut``
   * - access in the first cycle after each reset ends
     - ``test-rdo``, ``test-top-resets``, ``test-top-rdo_resets``
     - ``cover_access_after_apb_reset``, ``cover_access_after_core_reset``

Top level
---------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - every output word on its fixed cycle, over 2,000 events from empty to
       full at P = 6, 12 and 24
     - ``test-top-occupancy_p6``, ``_p12``, ``_p24``
     - none, every word is compared
   * - core reset in the middle of a frame and of a readout packet
     - ``test-top-rdo_resets``
     - ``cover_reset_during_frame``, ``cover_reset_during_packet``
   * - mode change requested with events in flight
     - ``test-top-mode_change``, ``test-top-rdo_commit_inflight``
     - ``cover_commit_busy_traffic``, ``cover_transition_gap``
   * - no lost or duplicated L1A record at 750 kHz with throttle on
     - the ``rdo_duty`` cases, ``make formal``
     - ``cover_throttle_rise``
   * - lanes dropped from ``LANE_MASK`` and brought back at orbit boundaries,
       with the vote over the remaining lanes, faults on inactive lanes that
       count nothing, and a lost inactive lane that realigns on the BC0 slot
       where it becomes active again
     - ``test-top-lane_mask``
     - none, the frames and the lane statistics are compared
   * - ``OUT_THRESHOLD`` raised at an orbit boundary, with clusters at, just
       below and above the threshold and the energy invariant in the header
     - ``test-top-out_threshold``
     - ``cover_below_threshold``
   * - clusters of zero energy, one without cells and one whose cells have a
       type weight of zero, scored by a tree on the layer span (feature 11)
     - ``test-top-zero_energy``
     - ``cover_zero_energy_cluster``
   * - core reset whose first cycle has throttle low and a readout word
       transferring, which the testbench requires
     - ``test-top-rdo_reset_busy``
     - ``cover_reset_during_packet``
   * - an orbit of a whole number of slots (1026 crossings at P = 6), so the
       vote pulse of a lane lost on a late TC word of the last slot meets the
       BC0 slot: a lane one word ahead realigns on the BC0 header it read before
       the pulse, lanes two and three words ahead realign on the same slot, and
       a held BC0 header that fails its check (crossing tag or length) counts a
       second alignment loss
     - ``test-top-gapless-<name>`` on ``top_directed_gapless``, where the name
       gives the lead in words, the skew, the judged word and the header fault
       (``TOP_GAPLESS`` in ``dv/tb/tb.mk``)
     - ``vote_hold_seen``, ``vote_redirect_seen``, ``vote_two_ahead_seen``,
       ``vote_relost_seen``, ``vote_double_loss_seen``

Cover point results
-------------------

We counted the points with a build of each testbench with ``--coverage-user``
added to the Verilator command line, each run writing its own ``coverage.dat``
(``+verilator+coverage+file+``), and summed the ``user`` points of every file by
checker and name. Every unit test of the table above ran once with ``SEED = 1``.
The top-level cases run were ``back_to_back_p6``, ``clustering``,
``l1a_resync``, ``lane_errors``, ``lane_slip``, ``mode_change``,
``occupancy_p6``, ``rdo_burst``, ``rdo_commit_inflight``, ``rdo_duty_p6_full``,
``rdo_ignore_throttle``, ``rdo_node_events_p6``, ``rdo_orbit_wrap``,
``rdo_resets``, ``resets``, ``showers_p6``, ``towers_full_p24``, ``towers_p6``,
``trees_commit`` and ``trees_saturate``, and the directed tests ``crc``,
``drop``, ``header``, ``late_bc0``, ``silent`` and ``slip``.

The counts were taken on the design as it stood before the APB handshake fix
and before the directed tests of lanes lost on their last words. Three cases
(``resets``, ``rdo_orbit_wrap`` and ``trees_saturate``) therefore stopped at an
access without PREADY, and ``rdo_resets`` failed on the frame word of the first
reset cycle. Their points up to the failure are counted. The top-level hits of
``cover_spacing_error`` and ``cover_bc0_error`` do not come from a designed
test. They follow the end of fast control in ``rdo_orbit_wrap`` and
``trees_saturate`` while the testbench waited on the failed access, and one BC0
error follows the core reset of ``rdo_resets``.

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - unit tests
     - top-level runs
   * - ``cover_cells_merged``
     - acc
     - 4345 (``test-acc``)
     - 112496
   * - ``cover_max_clusters``
     - acc
     - 15 (``test-acc``)
     - 3373
   * - ``cover_forwarded_update``
     - acc_bank
     - 23725 (``test-acc``)
     - 570230
   * - ``cover_score_max``
     - bdt
     - 12 (``test-bdt``)
     - 542
   * - ``cover_score_min``
     - bdt
     - 24 (``test-bdt``)
     - 540
   * - ``cover_zero_energy_cluster``
     - bdt
     - 0
     - 0
   * - ``cover_all_trees``
     - bdt
     - 122 (``test-bdt``)
     - 1052
   * - ``cover_table_write_in_traffic``
     - bdt
     - 32 (``test-bdt``)
     - 44
   * - ``cover_q_cap``
     - clu
     - 35 (``test-clu``)
     - 6
   * - ``cover_fifo_deep``
     - clu
     - 2429 (``test-clu``)
     - 85
   * - ``cover_two_events_stored``
     - clu
     - 885 (``test-clu``)
     - 29914
   * - ``cover_reset_during_frame``
     - ctp
     - not in a unit test
     - 2
   * - ``cover_reset_during_packet``
     - ctp
     - not in a unit test
     - 2
   * - ``cover_event_handover``
     - hst
     - 1 (``test-hst``)
     - 142
   * - ``cover_header_error``
     - lnk
     - 2 (``test-lnk``)
     - 7
   * - ``cover_crc_error``
     - lnk
     - 2 (``test-lnk``)
     - 6
   * - ``cover_align_loss``
     - lnk
     - 7 (``test-lnk``)
     - 15
   * - ``vote_realigned_seen``
     - lnk_lane
     - 1 (``test-lnk``)
     - 0
   * - ``vote_hold_seen``
     - lnk_lane
     - not built in these runs
     - not built in these runs
   * - ``vote_rewind_seen``
     - lnk_lane
     - 1 (``test-lnk``)
     - 0
   * - ``cover_empty_read``
     - lnk_lane
     - 19 (``test-lnk``)
     - 11
   * - ``cover_fifo_overflow``
     - lnk_lane
     - 0
     - 17
   * - ``cover_truncated``
     - out
     - 61 (``test-out``)
     - 5476
   * - ``cover_all_slots``
     - out
     - 12 (``test-out``)
     - 88
   * - ``cover_below_threshold``
     - out
     - 36 (``test-out``)
     - 0
   * - ``cover_clusters_before_tags``
     - out
     - 31 (``test-out``)
     - 466
   * - ``cover_end_beside_group``
     - prp
     - 50 (``test-prp``)
     - 0
   * - ``cover_queue_full``
     - rdo
     - 1917 (``test-rdo-accept``)
     - 4088
   * - ``cover_refused``
     - rdo
     - 81 (``test-rdo-accept``)
     - 100
   * - ``cover_lost_flag``
     - rdo
     - 14 (``test-rdo-accept``)
     - 13
   * - ``cover_short_overflow``
     - rdo
     - 0
     - 4
   * - ``cover_not_held``
     - rdo
     - 33 (``test-rdo-accept``)
     - 578
   * - ``cover_full_dense``
     - rdo
     - 1 (``test-rdo-accept``)
     - 25
   * - ``cover_full_sparse``
     - rdo
     - 48 (``test-rdo-accept``)
     - 185
   * - ``cover_throttle_rise``
     - rdo
     - 3 (``test-rdo-accept``)
     - 62
   * - ``cover_l1a_throttled``
     - rdo
     - 115 (``test-rdo-accept``)
     - 267
   * - ``cover_derand_nearly_full``
     - rdo
     - 3404 (``test-rdo-accept``)
     - 3160
   * - ``cover_copy_backlog``
     - rdo
     - 5980 (``test-rdo-accept``)
     - 13473
   * - ``cover_apb_in_core_reset``
     - rdo
     - 24 (``test-rdo``)
     - 1
   * - ``cover_apb_cut``
     - rdo
     - 148 (``test-rdo``)
     - 3
   * - ``cover_access_after_apb_reset``
     - rdo
     - 181 (``test-rdo``)
     - 3
   * - ``cover_access_after_core_reset``
     - rdo
     - 1 (``test-rdo``)
     - 25
   * - ``cover_port_backpressure``
     - rdo_readout
     - 30612 (``test-rdo-readout``)
     - 17569
   * - ``cover_packets_back_to_back``
     - rdo_readout
     - 571 (``test-rdo-readout``)
     - 354
   * - ``cover_record_waits``
     - rdo_copy
     - 11886 (``test-rdo-readout``)
     - 22585
   * - ``cover_seed_cap``
     - sed
     - 7 (``test-hst``)
     - 2621
   * - ``cover_window_cap``
     - sed
     - 20 (``test-hst``)
     - 1687
   * - ``cover_orbit_wrap``
     - tfc
     - 31 (``test-tfc``)
     - 34
   * - ``cover_l1a_last_bunch``
     - tfc
     - 8 (``test-tfc``)
     - 3
   * - ``cover_l1a_with_resync``
     - tfc
     - 1 (``test-tfc``)
     - 1
   * - ``cover_commit_unlocked``
     - tfc
     - 1 (``test-tfc``)
     - 25
   * - ``cover_transition_gap``
     - tfc
     - 11 (``test-tfc``)
     - 1
   * - ``cover_commit_busy_traffic``
     - tfc
     - 2894 (``test-tfc``)
     - 748
   * - ``cover_bc0_error``
     - tfc
     - 2 (``test-tfc``)
     - 2
   * - ``cover_spacing_error``
     - tfc
     - 3 (``test-tfc``)
     - 1682
   * - ``cover_fifth_partial``
     - twr
     - 8 (``test-twr``)
     - 686
   * - ``cover_every_tower``
     - twr
     - 2 (``test-twr``)
     - 96
   * - ``cover_saturated``
     - twr
     - 19 (``test-twr``)
     - 963
   * - ``forwarded_update``
     - twr_slot
     - 11714 (``test-twr``)
     - 455410
   * - ``cover_vote_misaligned``
     - unp
     - 9 (``test-unp``)
     - 3
   * - ``cover_two_rows_close``
     - unp
     - 694 (``test-unp``)
     - 147726
   * - ``cover_pair_raised``
     - unp
     - 717 (``test-unp``)
     - 175706
   * - ``cover_full_cycle``
     - unp
     - 34 (``test-unp``)
     - 111601
   * - ``cover_record_dropped``
     - unp
     - 13 (``test-unp``)
     - 3

Known gaps
----------

These cases have no test, or their point was not hit in the runs above:

- ``cover_zero_energy_cluster`` was never hit. ``test-prp`` sends clusters with
  ``E = 0`` and compares their properties, but the point sits in the bdt
  checker, which ``test-prp`` does not build, and no event of ``test-bdt`` or of
  the top-level runs gave a cluster without cells.
- ``cover_fifo_overflow`` was not hit by ``test-lnk``, which has no case that
  fills a hunting lane's FIFO. It was hit at the top level only, by
  ``directed-late_bc0`` and by lanes that kept sending through the core reset of
  ``rdo_resets``.
- ``vote_realigned_seen``, ``vote_rewind_seen``, ``cover_end_beside_group`` and
  ``cover_below_threshold`` were hit by their unit tests only. Every top-level
  case keeps ``OUT_THRESHOLD`` at 0.
- ``cover_short_overflow`` was hit only by ``test-top-rdo_ignore_throttle``.
  ``test-rdo-accept`` never gives a short record flagged overflow.
- ``cover_event_handover`` was hit once in ``test-hst``. At the top level only
  ``occupancy_p6`` reached it.
- Every top-level case keeps ``THROTTLE_DEPTH`` at 2 and ``LANE_MASK`` at
  ``0xFFFF``. An inactive lane is checked in ``test-lnk`` only, and the throttle
  at any other depth (a depth of 7 or more keeps it high) has no test.
- No test holds an event for the longest ``L1A_LATENCY`` (1000 crossings). The
  longest in a case is 512 crossings (``rdo_node_events_p6``), and ring
  retention has no cover point.
- The expired outcome of an L1A cannot occur with the specified ranges, and no
  test reaches an overflow caused by the copy backlog alone.
- The tie between equidistant seeds and the eight-candidate limit have directed
  cases in ``test-clu`` but no cover point, because neither is visible on the
  signals the clu checker sees.
- ``vote_hold_seen`` was added to the lane checker after these runs, and the
  directed tests ``lost_mid``, ``misaligned_last1`` to ``_last3`` and the two
  ``misaligned_before_bc0`` tests are newer than the design we ran. The cases
  ``occupancy_p12``, ``occupancy_p24``, ``back_to_back_p12``, ``latency_p6``,
  ``latency_p12``, ``rdo_full_copy_p24``, ``rdo_commit_lower``, ``rdo_resync``,
  eight of the nine ``rdo_duty`` cases, ``trees_random`` and the directed
  ``skew`` test were not run with coverage either, so their hits are not in the
  table.
