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
   * - ``test-lnk-second-bc0``
     - the lanes of ``test-lnk`` with one more lane lost alone near a second
       BC0 header
   * - ``test-lnk-two-bc0-pulse``
     - the lanes of ``test-lnk`` with three more lanes lost alone with two BC0
       headers in their last words, two with a pulse between the headers and
       one with a pulse on the first
   * - ``test-lnk-two-bc0-window``
     - ``test-lnk-two-bc0-pulse`` once for each of the losses and the status of
       lanes 3, 1 and 5, read on every cycle around the BC0 slot of orbit 10,
       and once each for the status of a plain realignment and of two lanes
       leaving and joining ``LANE_MASK``
   * - ``test-lnk-word0-pulse``
     - the lanes of ``test-lnk`` with three more lanes lost alone with two BC0
       headers in their last words and a pulse on the bunch-0 word 0 read, then
       the same case once for each of the losses and the status of those lanes
       read on every cycle around it
   * - ``test-tfc``
     - tfc alone: fast-control spacing, BC0 errors, orbit wraps, L1A and RESYNC
       in one slot, commits near the orbit boundary and the transition gap
   * - ``test-unp``
     - unp alone: the row vote, dropped records, per-cell arithmetic, towers,
       and table writes, reads and copies on both banks
   * - ``test-twr``
     - twr alone: up to five partials per tower, saturation, reset in mid-event
   * - ``test-hst``
     - hst with sed: histogram, smoothing, seeds with their weights and both
       seed caps
   * - ``test-sed-weight``
     - the seed weight of sed for every smoothed value from 0 to 2^22 - 1,
       against the formula in real arithmetic, and the worst error of
       ``G / 16`` against ``log2(A)``
   * - ``test-clu``, ``test-clu-macros``
     - clu alone, with and without RAM macros: release timing, Q cap,
       equidistant cells, the candidate limit, R2 copies into both banks and
       split-mode events
   * - ``test-clu-split``
     - the split datapath of clu (``abd_clu_split``) alone, on every seed
       difference ``D`` from -607 to 607 and on random shared cells, against
       the model and against the exact share in double precision
   * - ``test-acc``
     - acc alone: merging, forwarding, cap flags, event order, the two parts
       of shared cells, and events at P = 6 released at the Q cap as late as
       the specification allows, with the seeds of later events at their
       earliest
   * - ``test-prp``
     - prp accuracy over 20,000 random clusters and the edge clusters, then the
       unit on stimulus from the model, with one cluster for each of the 256
       entries of the reciprocal seed table
   * - ``test-bdt``
     - bdt alone: random tables, saturation, tree counts and table writes, with
       time valid and ``T`` passed through in records with and without a time
   * - ``test-out``
     - out alone: ranking, threshold, slot count (``OUT_COUNT`` up to 255) and
       arrival order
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
   * - ``test-top-gapless-<name>``
     - ``tb_ctp`` on ``top_directed_gapless`` with one lane realignment corner
       selected by name (``TOP_GAPLESS`` in ``dv/tb/tb.mk``)
   * - ``test-latency``
     - the smallest passing L by bisection on the two latency cases, and on
       the same cases with time mode set (``top_time_latency_p6``, ``_p12``),
       with split mode set (``top_split_latency_p6``, ``_p12``) and with both
       set (``top_split_time_latency_p6``, ``_p12``), and on the
       specification's worst case at P = 6, 8 and 12
       (``top_latency_worst_p6``, ``_p8``, ``_p12``, see Latency below); a case
       that fails at L = 126 is reported and fails the target
   * - ``make formal``
     - the readout proofs at reduced sizes and the APB handshake proofs, as
       listed in the interface specification (readout proofs, APB transfers)
   * - ``make soak-readout``
     - rdo alone in ``tb_rdo_soak`` with model frames and towers, 2,000
       throttled Poisson L1As per case at P = 6, 12 and 24 under heavy
       backpressure, outside CI
   * - ``make gate-reset GATE_UNIT=<unit>``
     - outside CI: the unit's netlist from ``make synth UNIT=<unit>`` in Icarus
       with the ASAP7 cell models, from an unknown state with idle inputs,
       every control output 0 or 1 on each of the 200 cycles after a reset of
       4 cycles (a bench for each of the twelve units, watching its valid,
       first, last, end, per-lane valid, APB, commit and throttle outputs)

The top-level cases of ``make test`` are ``occupancy_p6``, ``_p12`` and ``_p24``
(the first 3,100 crossings, three orbits, of their 2,000-event lists from empty
to full), ``mode_change``, ``resets``, ``showers_p6``,
``back_to_back_p6`` and ``_p12``, ``latency_p6`` and ``_p12``, ``lane_errors``,
``lane_slip``, ``clustering``, ``l1a_resync``, the readout cases ``rdo_orbit_wrap``,
``rdo_burst``, ``rdo_node_events_p6``, ``rdo_full_copy_p24``, ``rdo_commit_lower``,
``rdo_ignore_throttle``, ``rdo_resync``, ``rdo_resets``, ``rdo_commit_inflight``,
the nine ``rdo_duty_p<P>_<class>`` cases, ``rdo_loaded_p6``, ``rdo_depth0``,
``rdo_depth15``, ``rdo_l1a_latency1000`` and ``rdo_reset_busy``, then
``trees_random``, ``trees_saturate``, ``trees_commit``, ``towers_full_p24``,
``towers_p6``, ``lane_mask``, ``out_threshold``, ``zero_energy``, ``late_release_p6``,
``late_backlog_p6`` and ``smoke``
(a short run with trees, towers, overlapping showers and L1As, time mode and
split mode set with four ``SPLIT_ATTEN`` entries at the first orbit boundary,
which ``make gate-smoke`` also plays on the netlists), and
the APB cases ``apb_pclk_equal`` (``pclk`` equal to ``clk``) and
``apb_pclk_div32`` (``clk``/32, the slowest supported), and the time-mode cases
``time_occupancy_p6``, ``_p12`` and ``_p24`` (three orbits, as above),
``time_mode_change``, ``time_mode_change_full``, ``time_lane_faults``,
``time_lane_mask``, ``time_short_section`` and ``time_resets``, and the
split-mode cases ``split_occupancy_p6``, ``_p12`` and ``_p24``,
``split_time_occupancy_p6``, ``_p12`` and ``_p24`` (three orbits, as above),
``split_showers``, ``split_caps``, ``split_mode_change``,
``split_lane_faults`` and ``split_resets``, the lost-lane cases
``lane_lost_15``, ``lane_lost_16`` and ``lane_lost_two`` (below), and the two deadline cases
``deadline_q_cap_p8``, ``empty_after_full_p6`` and ``wait_discard_p7`` (Latency
below). The directed lane tests are ``skew``, ``crc``, ``header``, ``slip``, ``drop``,
``silent``, ``late_bc0``, ``lost_mid``, ``misaligned_last1`` to ``_last3``,
``misaligned_before_bc0`` and ``misaligned_before_bc0_last4``. The 17
``test-top-gapless-*`` tests are listed under Top level below.

``make soak`` runs the twelve occupancy cases (time mode and split mode clear
and set) whole, 2,000 events each, and the readout soak runs, outside CI. On the
data of one run of each of the three cases with both modes clear, the
three-orbit cases of ``make test`` hit exactly the same line, branch and cover
points of the RTL and the checkers as the 2,000-event runs (2,495, 2,501 and
2,505 points at P = 6, 12 and 24), and every output word is compared in both.
The six split-mode soaks ran whole on commit 73bad99 and passed, alone and with
time mode: 2,008, 2,004 and 2,002 frames at P = 6, 12 and 24, every word compared
with no mismatch, and every frame starting 126, 120 and 126 cycles after its
last input word. Their events shared 65,048, 89,758 and 194,455 cells in split
mode alone and 63,794, 71,632 and 159,341 with time mode, with 6,768 to 44,111
sent records carrying a shared count.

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
   * - a lane that loses alignment by itself between the judged word and the
       pulse: empty reads with a BC0 header arriving before them, the pulse
       before, on and after the bunch-0 word 0 read, a failed word 0 of a slot
       not at bunch 0, a held BC0 header that fails its check before the pulse,
       and the same empty read and failing header without a pulse
     - ``test-lnk``, ``test-top-gapless-vote_*``
     - ``vote_late_seen``, ``tentative_kept_seen``, ``tentative_undo_seen``,
       ``tentative_relost_seen``
   * - a pulse on the cycle a deferred word 0 header error takes effect, on a
       lane whose header arrived before the judged word
     - ``test-lnk`` (lane 10 at the start of orbit 10)
     -
   * - a lane lost alone on an empty read with a BC0 header look-alike just
       before the loss and the BC0 header just after it, and no pulse
     - ``test-lnk-second-bc0`` (lane 5 at the start of orbit 10)
     - ``second_pick_by_end_seen``, ``second_pick_check_seen``
   * - a lane lost alone on an empty read with a BC0 header look-alike three
       cycles and the BC0 header one cycle before the loss, a bunch-0 word 0
       read next, and a pulse after it that judges a read between the two
       arrivals (or on the cycle of the second). The generator stops unless
       its reference shows that cycle and aligns the lane on the second header.
     - ``test-lnk-two-bc0-pulse`` (lanes 3 and 1 at the start of orbit 10)
     - ``second_pick_by_pulse_seen``, ``second_pick_usable_seen``,
       ``second_pick_out_seen``
   * - the same loss with a pulse that judges the read on the cycle the
       look-alike arrives. The generator stops unless its reference aligns the
       lane on the look-alike at that word 0.
     - ``test-lnk-two-bc0-pulse`` (lane 5 at the start of orbit 10)
     - ``second_dropped_seen``
   * - the losses and status of lanes 3, 1 and 5 of the two cases above on
       every cycle from 12 cycles before the BC0 slot to 24 after it: the loss
       counted and the lane shown as lost three cycles after its empty read,
       and shown as aligned from the cycle after its pulse
     - ``test-lnk-two-bc0-window``
     - none, every read is compared with the model
   * - a lane lost alone on an empty read with a BC0 header look-alike and the
       BC0 header among its last four arrivals, and a pulse that judges TC word
       67 of the last slot and comes on the bunch-0 word 0 read itself. The
       lane's own read is steered to the header that the hunt from the judged
       read finds first, and no second stream starts. Lanes 3 and 5 (skew 2,
       look-alike on word 70 or on word 69, which arrives on the judged read)
       keep the look-alike, and lane 7 (skew 3, look-alike on word 69, which
       arrives before it) keeps the BC0 header. The generator stops unless its
       reference shows each lane active and usable on a TC word at the judged
       read, the two arrivals, the pulse on the word 0 read and the alignment
       on the expected header. Every output word and register read is compared,
       and the losses and status of the three lanes are read on every cycle
       around the slot. The cover point counts an active lane whose pulse comes
       with the bunch-0 word 0 strobe while it holds a header after its own
       loss, with two words of marker and BC0 flag among the four that arrived
       before its loss read, whose read is steered there and which starts no
       second stream.
     - ``test-lnk-word0-pulse`` (lanes 3, 5 and 7 at the start of orbit 10)
     - ``second_word0_pulse_seen``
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
       (``a_frame_phase`` in the top checker), ``test-top-deadline_q_cap_p8``
       and ``test-top-late_backlog_p6`` (Latency below)
     - none, the latency is asserted on every frame
   * - at P = 6 and L = 126, an event released at the Q cap after T_max + S
       followed by two events without TC words, whose seeds come at their
       earliest
     - ``test-top-late_release_p6``
     - ``cover_seeds_two_events_ahead``
   * - at P = 6 and L = 126, an event whose 24 groups all leave acc after a
       late release end (known failure, the frame misses its deadline)
     - ``test-top-late_backlog_p6``
     - none, ``event_complete_before_frame`` stops the run at the first frame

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
   * - every record of the lanes that stay usable accepted while other lanes
       are lost, the sender filling every active lane by the sender's rules
     - ``test-model`` (``lost_lanes_lose_nothing_else``),
       ``test-top-lane_lost_15``, ``_16``, ``_two``
     - none, the case fails at generation on any drop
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
     - ``test-hst``, ``test-top-occupancy_p6``, ``test-top-empty_after_full_p6``
     - ``cover_event_handover``
   * - event with ``T_max = 0`` whose TC end comes two cycles after a full
       packet's, while the row engine still takes three open rows, at P = 6
       and 24 (its start is held one cycle), and an event with ``T_max = 1``
       after the same full packet
     - ``test-hst``
     - ``cover_start_held``
   * - more than 128 local maxima (seed cap)
     - ``test-hst``, ``test-top-clustering``, ``test-top-back_to_back_p6``
     - ``cover_seed_cap``
   * - more than 32 seeds in 8 rows (window cap)
     - ``test-hst``, ``test-top-clustering``
     - ``cover_window_cap``
   * - seed weight ``G`` of every kept seed, bit exact, with seeds at the
       seed threshold, of ``S2 = 1`` (threshold 0) and of the largest ``S2``
       that the histogram can make (3,112,947)
     - ``test-hst``
     - ``cover_weight_zero``, ``cover_weight_top_octave``,
       ``cover_full_cycle_with_weights``
   * - ``G`` of every ``A`` from 0 to 2^22 - 1, and
       ``|G / 16 - log2(A)| <= 0.06`` from 2 up
     - ``test-sed-weight``
     - none, exhaustive

Clustering (clu)
----------------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - storage cap Q = 40 sets the Q cap flag
     - ``test-clu``, ``test-top-showers_p6``, ``test-top-deadline_q_cap_p8``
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
   * - release deadline K = 42 from E = 9P - 2 + S: every stored word of the
       event not yet released discarded, the Q cap flag set, and the next
       event's first word on the following cycle
     - ``test-clu`` (the Q cap at T_max = 9P - 2 at P = 6 and 12, a capped
       event whose first words wait behind the previous event's residual, and
       two short events released after T_max + S and before E),
       ``test-top-latency_p12``
     - none
   * - the model's release deadline against a cycle-by-cycle reference of
       the FIFO and ``H(t)`` written from the text, on streams of 840
       synthetic and 80 front-end events with tail and transition gaps: the
       test on every cycle from E (also below the legal P, where words still
       wait at E), the last hand-off of every event by
       E + K + 1, no idle cycle from E while a word waits, events before the
       first discard as without the deadline, the energy invariant with
       discards, and the release carried across the chip's events, whose
       frames equal those without the deadline for every event that keeps
       its words
     - ``test-model``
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
   * - at P = 6, the seeds of an event arrive before the event two earlier,
       released at the Q cap after T_max + S, has ended in acc
     - ``test-acc`` (``late``)
     - ``cover_seeds_two_events_ahead``
   * - an event ends while the event two earlier still hands off 24 groups
     - ``test-acc`` (``late``)
     - ``cover_end_during_hand_off_two_before``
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
     - ``test-rdo-accept``, ``test-top-rdo_node_events_p6`` (L1A latency 512),
       ``test-top-rdo_l1a_latency1000`` (L1A latency 1000)
     - none
   * - ``THROTTLE_DEPTH`` at 0 and at 15 (throttle always high)
     - ``test-top-rdo_depth0``, ``test-top-rdo_depth15``
     - ``cover_throttle_rise``, ``cover_l1a_throttled``
   * - backpressure on the readout port
     - ``test-rdo-readout``, every top-level case with a random ready
       (``rdo_duty``, ``rdo_burst``, ``rdo_resets``), long stalls in
       ``test-top-rdo_loaded_p6``, ``test-top-rdo_depth0`` and
       ``make soak-readout``
     - ``cover_port_backpressure``
   * - packets sent back to back
     - ``test-rdo-readout``, ``test-top-towers_full_p24``
     - ``cover_packets_back_to_back``
   * - a record waiting for the copy engine
     - ``test-rdo-readout``, ``test-top-rdo_burst``
     - ``cover_record_waits``
   * - APB access during a core reset completes with PSLVERR
     - ``test-rdo``, ``test-top-rdo_resets``, ``test-top-apb_pclk_equal``,
       ``test-top-apb_pclk_div32``
     - ``cover_apb_in_core_reset``
   * - APB reset cutting an access (``CUT_SEEN``, ``CUT_APPLIED``)
     - ``test-rdo``, ``test-top-resets``, ``test-top-apb_pclk_equal``,
       ``test-top-apb_pclk_div32``
     - ``cover_apb_cut``
   * - access in the first cycle after each reset ends; after a core reset
       that is the setup phase ending on the third ``pclk`` edge after ``rst``
       falls, which must be performed, and the second edge must be refused
     - ``test-rdo``, ``test-top-resets`` (APB reset, and the second edge after
       the core reset), ``test-top-time_resets`` (both resets), and at both
       ends of the ``pclk`` range ``test-top-apb_pclk_equal`` and
       ``test-top-apb_pclk_div32``
     - ``cover_access_after_apb_reset``, ``cover_access_after_core_reset``
   * - PREADY within five ``pclk`` periods plus ten ``clk`` periods of the
       setup phase, for ``pclk`` from ``clk`` down to ``clk``/32
     - ``handshake:prove``, ``handshake:div4`` and ``handshake:div32`` of
       ``make formal``; ``ready_within_bound`` in every test with rdo, at
       ``pclk`` equal to ``clk``, 100 MHz and ``clk``/32
     - ``handshake:cover`` (a wait of 15 cycles at ``pclk`` equal to ``clk``)

Top level
---------

.. list-table::
   :header-rows: 1

   * - rule or case
     - checked by
     - cover point
   * - every output word on its fixed cycle, over 2,000 events from empty to
       full at P = 6, 12 and 24
     - ``make soak`` (``soak-occupancy_p6``, ``_p12``, ``_p24``), and the first
       three orbits of each in ``test-top-occupancy_p6``, ``_p12``, ``_p24``
     - none, every word is compared
   * - core reset in the middle of a frame and of a readout packet
     - ``test-top-rdo_resets``
     - ``cover_reset_during_frame``, ``cover_reset_during_packet``
   * - mode change requested with events in flight
     - ``test-top-mode_change``, ``test-top-rdo_commit_inflight``
     - ``cover_commit_busy_traffic``, ``cover_transition_gap``
   * - no lost or duplicated L1A record at 750 kHz with throttle on
     - the ``rdo_duty`` cases, ``test-top-rdo_loaded_p6``, ``make formal``
       and, outside CI, ``make soak-readout``
     - ``cover_throttle_rise``
   * - lanes lost while the sender keeps filling every active lane, in events
       with a shower of 5 to 40 cells in every fifth row. ``lane_lost_15`` (15
       lanes active) loses lane 13 on a wrong crossing tag (bit 40), lane 14 on
       a link outage in its TC section and lane 8 on a bad header, one per
       orbit. ``lane_lost_16`` loses lanes 2, 8 and 15 the same ways with 16
       lanes active, in events of which some end the TC section of lane 0 or 5
       early. ``lane_lost_two`` loses lanes 13 and 14 together, then lane 1
       with 15 lanes active and record lane 10 in time mode. A lost lane hunts
       to the next orbit, and the case fails at generation when another lane
       drops a record or is lost
     - ``test-top-lane_lost_15``, ``test-top-lane_lost_16``,
       ``test-top-lane_lost_two``
     - none, the frames are compared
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
   * - a lane voted out on word 49 of the last slot that reads its FIFO empty
       before the vote is known, while the BC0 header of the next slot arrives
       (before the empty read at each of the four cycles that leave room for
       it, and after an empty read from a missing or a late word). The lane
       must align on that header with one alignment loss. The plan run fails
       unless the model shows the empty read and the header arrival between the
       judged read and the vote.
     - ``test-top-gapless-vote_bc0_then_missing_skew2`` to ``_skew5``,
       ``-vote_missing_then_bc0``, ``-vote_late_then_bc0``
     - ``vote_late_seen``, ``tentative_kept_seen``
   * - a lane at skew 2 that loses word 51 of slot 170, whose word 52 has the
       header marker and BC0 flag, so it reads its FIFO empty three cycles before
       the BC0 slot with no vote pending, while the real BC0 header arrives on the
       next cycle. The lane must align on that header at word 0 of slot 171 with
       one alignment loss.
     - ``test-top-gapless-alone_second_bc0``
     - none, the frames and the lane statistics are compared
   * - a lane at skew 2 whose word 52 of slot 170 has the header marker and BC0
       flag and whose CRC word is lost, voted out on word 51, so it reads its
       FIFO empty on the cycle before the BC0 slot with that word and the BC0
       header of slot 171 among its last four words, and the vote is known two
       cycles after word 0 of slot 171. The lane must align on the BC0 header
       at that word 0 with one alignment loss. The plan run fails unless the
       model shows both arrivals around the judged read and takes the second
       at word 0 between the empty read and the vote.
     - ``test-top-gapless-vote_between_two_bc0``
     - none, the frames and the lane statistics are compared
   * - a lane at skew 4 that loses the CRC word of slot 170 and fails the check
       of word 0 while the vote on its word 51 is pending. The BC0 header arrived
       a cycle before the judged read, so the lane hunts past it, with one
       alignment loss counted at the failed check, no header error, and no use
       in slot 171.
     - ``test-top-gapless-vote_header_before_judged``
     - none, the frames and the lane statistics are compared
   * - ``LANE_STAT`` of the lane of the six vote window cases and the three cases
       above: status read at crossing 1016 and losses at crossing 1022 (before
       slot 170's last words), losses at crossing 1027 and status, words and
       packets at crossing 1028 (after the vote), and words, packets and status
       at crossing 1100 beside the exact reads of header errors and losses
     - the same ``test-top-gapless-*`` cases, checked after the run by the
       readout check
     - none, every read is compared with the model

Latency
~~~~~~~

No frame may be late, so every whole-chip run checks the late flag and the
late-frame count in three places. The frame header is compared word by word
with the model, which never sets flag 9. The testbench prints a line starting
``FAIL out: late frame`` for the first frames that carry the flag, and
``event_complete_before_frame`` and ``frame_never_late`` in out's checker
report ``late frame`` in their messages. Every case ends with a read of
``CHIP_STAT[7]`` (late frames) 128 cycles before the end of the run, compared
with the model's count of zero. Out's checker also prints how many cycles each
late event ended after its deadline (five cycles before its frame start) and
the smallest margin of the run, and ``+out_margins`` prints the margin of every
event. A whole-chip run goes on past failed assertions, up to 1,000 errors, so
that it ends with its summary and its coverage data.

.. list-table::
   :header-rows: 1

   * - case
     - purpose
   * - ``top_deadline_q_cap_p8``
     - frames on time when events reach the Q cap with many seeds at P = 8,
       ``LATENCY`` 126, N = 40. Its 100 ``crowded`` events alternate between
       random draws (60 to 95 percent of the record slots as cells in 2 to 12
       rows, 5 percent in the 6 rows above, T_max 68 to 70, spread or at the
       full rate, records dealt to random lanes and slots or placed by the
       reference sender) and 50 draws at T_max = 70, chosen by the model from
       4,000 because 40 words wait at the TC end, at least 57 clusters close at
       the release end and the last word is releasable 13 or 14 cycles after
       the TC end. A ``worst`` event (below) follows every 25 of them, so
       that some events would be late without the release deadline.
   * - ``top_wait_discard_p7``
     - a deadline discard of an event whose words waited behind the rest of
       the event before, at P = 7, ``LATENCY`` 126, N = 40: full-rate
       ``crowded`` events at T_max = 61 alternate with ``worst`` events of 11
       and 12 rows, so that the release of one event runs into the next
       (``cover_deadline_discard_after_wait`` of the clu checker). The events
       are redrawn with the seed, so only the default seed reaches the cover
       point.
   * - ``top_latency_worst_p6``, ``_p8``, ``_p12``
     - the specification's worst case for ``make test-latency`` (``worst``
       generator): a band of 3 rows spread over the TC section, so that 40
       words wait at the TC end, then 12 rows of 16 isolated maxima crossed at
       the full rate in the last words, past the Q cap, so that both seed
       caps are reached and every kept seed closes at the event end, at
       T_max = 9P - 2, half of the events with their records in lane order
       and half dealt to random lanes and slots
   * - ``top_empty_after_full_p6``
     - an event without TC words right after a TC section that fills the
       packet, at P = 6, ``LATENCY`` 126, N = 54: the even slots hold 32 cells
       in each of rows 0 to 51 with T = 52 on 15 lanes and T = 5 on one, so the
       sender falls behind and three rows are still open when word 52 is read
       (the packets hold 1,570 of the 1,664 cells, and the reference sender
       sends the row-ordered cells that fit). Half of the odd slots have
       T = 0 and W = 0 on every lane, and the others T_max = 1 or 2, with
       padding only or with two to six cells.

Before clu's release deadline, the ``worst`` events of
``top_deadline_q_cap_p8`` ended up to 9 cycles past their deadline at
``LATENCY`` 126 and 15 at 120. With it, every case passes at both, and ``make
test-latency``, run on a copy with ``L_MIN`` lowered to 100, gives 117 as the
smallest passing ``LATENCY`` of every case that reaches the deadline
(``latency_p12`` in all four modes, ``latency_worst_p6``, ``_p8``, ``_p12``,
``deadline_q_cap_p8`` and ``late_backlog_p6``), and at most 106 for the others.

These three arms were reached by no run of ``make test`` in the CI runs above
up to commit ``4d892bc`` (line numbers of commit ``4b228af``; later changes have
moved them to 134, 171 and 465), and two more since the time mode and the lnk
second stream (``doc/known_issues.rst``):

- ``abd_unp_tables.v`` line 114, the dropped-record counter held at
  ``0xFFFFFFFF``. It takes 2^32 dropped records, far beyond any simulation.
- ``abd_out.v`` lines 170 and 459, an event still open when its frame starts,
  which qualifies it at once and counts a late frame. The release deadline
  keeps every event within 117 cycles of its last input word and a ``LATENCY``
  below 120 is refused, so no test reaches them; ``make test-latency`` on a copy
  with ``L_MIN`` lowered does.
- ``abd_unp_tables.v`` line 155, the time lane check-error counter held at
  ``0xFFFFFFFF``, for the same reason as the dropped-record counter.
- ``abd_lnk_lane.v`` line 685, the implicit arm of a second-stream pick whose
  word 0 is neither in the usable nor in the out stage. A stream starts only on
  a bunch-0 word 0 read, so the arm is dead, and ``second_word0_placed`` in
  ``abd_lnk_checker.sv`` asserts it on every cycle.

Known gaps
----------

These cases have no test, or their point was not hit in the runs above:

- ``cover_fifo_overflow`` was not hit by ``test-lnk``, which has no case that
  fills a hunting lane's FIFO. It was hit at the top level only, by
  ``directed-late_bc0`` and by lanes that kept sending through the core reset of
  ``rdo_resets``.
- No test overflows the FIFO of an aligned lane, and we found no stimulus that
  can. An aligned lane pops a word on every cycle, a lane delivers at most one,
  and a lane aligns only while its FIFO is not full.
- ``vote_rewind_seen``, ``cover_spacing_error`` and ``cover_end_beside_group``
  were hit by their unit tests only. ``vote_realigned_seen`` and
  ``vote_hold_seen`` are hit at the top level by the ``test-top-gapless-*``
  tests, and ``cover_below_threshold`` by ``test-top-out_threshold``.
- ``cover_short_overflow`` was hit only by ``test-top-rdo_ignore_throttle``.
  ``test-rdo-accept`` never gives a short record flagged overflow.
- ``cover_event_handover`` was hit once in ``test-hst``. At the top level the
  three occupancy cases reached it, and since then ``empty_after_full_p6`` and
  ``deadline_q_cap_p8`` do.
- ``LANE_MASK`` changes in ``test-top-lane_mask`` only. ``THROTTLE_DEPTH`` is 2
  in every top-level case except ``rdo_depth0`` and ``rdo_depth15``, and the
  depths between are covered by the ``throttle`` proofs of ``make formal``
  (depths 0, 1, 3 and 15 at reduced sizes) but by no simulation.
- The cycle on which a ``LANE_STAT`` count or status changes after a loss is
  checked exactly by the lnk unit tests only, because the core cycle that samples a
  register read is not visible at the ports. The ``test-top-gapless`` reads of
  lane 4 (the vote window cases, ``alone_second_bc0``,
  ``vote_header_before_judged`` and ``vote_between_two_bc0``) accept any value that the model shows from 8
  cycles before the first cycle of the access's setup phase to its PREADY
  cycle. The 8 cycles are the specification's bound on the fixed delay from a
  cause to the register. At the 100 MHz ``pclk`` of these cases
  a read spans 22 to 43 cycles, so a count or status change is pinned only to
  the reads before and after it. The read of the losses at crossing 1022 ends
  before word 49 of slot 170 is read when it takes at most 31 cycles, and the
  one at crossing 1027 starts 9 cycles after the latest loss of these cases, so
  the loss is pinned to lie between the two. Whether the loss of a lane that
  reads its FIFO empty inside the vote window is counted at that read or when
  the vote is known (at most four cycles apart) is not visible, and neither is
  a word count withdrawn after a vote. Words change on every cycle of an aligned lane and packets on
  every slot, so their reads check the count to within the window only.
- ``second_word0_pulse_seen`` is hit by ``test-lnk-word0-pulse`` only. No
  whole-chip case puts the vote on the bunch-0 word 0 read while two BC0
  headers are held. The ``test-top-gapless-vote_bc0_then_missing_*`` cases have
  the vote there with one header held, and the point stays at zero in them.
- The pulses of the lnk unit cases other than ``test-lnk-word0-pulse`` mostly
  judge words past the lane's own TC section (known issues, Deviations and
  weaknesses).
- Ring retention has no cover point. ``rdo_l1a_latency1000`` holds events for
  the longest ``L1A_LATENCY`` (1000 crossings), and ``rdo_node_events_p6`` for
  512.
- The expired outcome of an L1A cannot occur with the specified ranges, and no
  test reaches an overflow caused by the copy backlog alone.
- The tie between equidistant seeds and the eight-candidate limit have directed
  cases in ``test-clu`` but no cover point, because neither is visible on the
  signals the clu checker sees.
- The six split-mode occupancy cases have not been run whole by ``make soak``,
  so their 2,000-event lists are checked only over the three orbits of
  ``make test``.

Seed sweep
----------

CI runs every test on ``SEED = 1``, and keeps doing so. ``SEED`` sets the
Verilator seed of each simulation (``+verilator+seed``), which picks the random
initial state and the testbench's ``$urandom`` draws, and it is passed to every
stimulus script that draws at random. Seed 1 gives the stimulus that CI has
always run.

Unit tests
~~~~~~~~~~

We ran every unit target of ``make test`` (the targets other than
``test-top-*``) once on each of seeds 2, 3 and 4, on commit ``59c48b8``, with

.. code-block:: sh

   make -j3 -k test-acc test-bdt test-clu test-clu-macros test-common \
     test-common-macros test-hst test-lnk test-lnk-second-bc0 \
     test-lnk-two-bc0-pulse test-model test-out test-prp test-rdo \
     test-rdo-accept test-rdo-readout test-tfc test-twr test-unp \
     SEED=<seed> BUILD=build/final<seed>

.. list-table::
   :header-rows: 1

   * - target
     - what the seed changes
     - 2
     - 3
     - 4
   * - ``test-acc``, ``test-bdt``, ``test-clu``, ``test-clu-macros``,
       ``test-hst``, ``test-lnk``, ``test-rdo-accept``, ``test-rdo-readout``,
       ``test-twr``
     - stimulus script and simulation
     - pass
     - pass
     - pass
   * - ``test-out``, ``test-prp``, ``test-unp``
     - stimulus script and simulation, and for prp the accuracy check
     - pass
     - pass
     - pass
   * - ``test-common``, ``test-common-macros``, ``test-tfc``, ``test-rdo``
     - simulation only
     - pass
     - pass
     - pass
   * - ``test-model``
     - nothing, because it runs no simulation and its draws are fixed
     - pass
     - pass
     - pass
   * - ``test-lnk-second-bc0``, ``test-lnk-two-bc0-pulse``
     - stimulus script and simulation
     - fail
     - fail
     - fail

The two lnk cases failed on every seed as they did on seed 1, since commit
``59c48b8`` predates the lnk change that fixes them. In every run the first
mismatch was on cycle 3806, where the usable mask lacked the lanes of the added
cases (lane 5, and lanes 1 and 3), with 808 to 897 and 1,181 to 1,198
mismatches. With that change merged (commit ``3309ff6``), ``test-lnk``,
``test-lnk-second-bc0``, ``test-lnk-two-bc0-pulse`` and ``test-clu`` pass on
seeds 1, 3 and 4, and the three lnk targets passed on seeds 1 and 2 on the
lnk branch before the merge.

A first pass on commit ``4d537bc`` gave the same results, but the out, prp and
unp stimulus scripts then drew from fixed seeds of their own, so those three
tests ran the stimulus of seed 1 whatever ``SEED`` was. Once the seed reached
them, ``test-prp`` failed on seeds 2 and 4 with "a kind of transfer was never
checked". Its reset in mid-traffic started on the fixed cycle 1500, which fell
in a gap of that stimulus, so no transfer was cut. This was a testbench fault.
The reset now starts on the first cycle from 1500 that has a transfer in the
pipeline, which on seed 1 is still cycle 1500 with the same 12 transfers
dropped. We then passed the seed to the prp accuracy check as well, and ran
``test-prp`` again on seeds 1 to 4 on commit ``bd26b8c``. Each run passed, and
seed 1 printed the same accuracy figures as before.

``make test-clu SEED=2``, which failed at time 1 in the RAM wrapper checker
before that checker waited for the reset of the driving module, passes.

Whole-chip cases
~~~~~~~~~~~~~~~~

``SEED`` reaches a whole-chip case twice. ``tb_ctp`` takes it as the Verilator
seed, which sets the random initial state, the idle gaps of the APB master and
the bits on idle lanes. ``dv/tb/top_case.py --seed`` takes it too, and for a
``SEED`` other than 1 it draws every event, the lane skews (where the case does
not list them), the Poisson L1As and the readout backpressure from new seeds,
and draws an event again when it does not fit its packets (``fit_redraws``).
With ``SEED`` 1 the case files are exactly those of the cases as written. The
cases of another seed are written to ``build/tb/cases_seed<N>`` and their logs
end in ``_seed<N>.log``.

We ran the 85 whole-chip tests of ``make test`` (``test-top-<case>``,
``test-top-directed-*`` and ``test-top-gapless-*``) once on each seed, first
with the RTL of commit ``b9d2e45`` and the testbench and model of commit
``f96c024``, and again on commit ``5dd9b46``, whose lnk carries the next BC0
header's stream beside a lane lost alone::

    make -k -j3 SEED=<N> test-top-<name> ...

.. list-table::
   :header-rows: 1

   * - ``SEED``
     - ``b9d2e45``: passed
     - ``b9d2e45``: failed (listed as known)
     - ``5dd9b46``: passed
     - ``5dd9b46``: failed
   * - 2
     - 83
     - 2 (2)
     - 85
     - 0
   * - 3
     - 82
     - 3 (2)
     - 85
     - 0
   * - 4
     - 83
     - 2 (2)
     - 85
     - 0

The failures and what became of them:

- ``test-top-gapless-alone_second_bc0`` and
  ``test-top-gapless-vote_between_two_bc0`` failed on every seed with the RTL
  of ``b9d2e45``, where they were listed as the lnk realignment deviations and
  were not examined again. Both pass on every seed with the RTL of ``5dd9b46``.
- ``test-top-rdo_depth15`` failed on ``SEED`` 3 with ten packets not sent by
  the end of the run. The sink was ready on half the cycles and took a word on
  about every ready cycle from shortly after the first L1A (crossing 600) to
  the end, so the chip was sending as fast as it was allowed and the case was
  too short for that L1A draw. The case now holds ready high from crossing
  2800, its last L1A, and runs to crossing 4000 (commit ``437873b``). It
  passes on ``SEED`` 1, 2, 3 and 4.
- Before ``fit_redraws``, ten cases of ``SEED`` 2 failed in the case generator
  because a new draw of a ``towers`` or ``showers`` event did not fit its
  packets (``rdo_full_copy_p24``, ``towers_full_p24``, ``towers_p6``,
  ``rdo_resync``, ``rdo_resets``, ``rdo_ignore_throttle``,
  ``rdo_commit_inflight``, ``lane_mask``, ``showers_p6`` and
  ``occupancy_p6``). All ten pass with the events drawn again. On ``SEED`` 3
  and 4, six and three cases drew an event again, and the case log names each
  one.

No failure pointed to the RTL. On ``b9d2e45`` with these changes, ``SEED`` 1
gave the same two listed failures and 83 passes, and the case files of 84 of
the 85 tests were byte for byte those of main's generator. The other is
``rdo_depth15``, changed as above. ``SEED`` 1 ran on the merged main in the
``.ci/run`` of commit ``a60da65``, where every one of the 104 tests of ``make
test`` passed. The sweep is not part of CI, which runs ``SEED`` 1 only.

Time-mode cases
~~~~~~~~~~~~~~~

We ran the seven time-mode cases of ``make test``, the two time-mode latency
cases and the unit tests of the units that the time mode changed most (prp, unp
and clu) on ``SEED`` 5, 6, 7 and 8, on commit ``2dde819``. ``time_short_section`` and
``time_mode_change_full`` were added to ``make test`` after that commit and
were not part of this sweep. The whole-chip
testbench was built once and every run was made alone, one after another. The
latency cases have no ``test-top-`` target of their own, so each ran through the
same recipe at its written L = 126 with

.. code-block:: sh

   make SEED=<N> TOP_CASES=time_latency_p6 test-top-time_latency_p6

Every run passed. The times are wall seconds per run, case generation and
model included, and for the unit tests their incremental build.

.. list-table::
   :header-rows: 1

   * - target
     - 5
     - 6
     - 7
     - 8
   * - ``test-top-time_occupancy_p6``
     - pass, 32
     - pass, 37
     - pass, 40
     - pass, 45
   * - ``test-top-time_occupancy_p12``
     - pass, 31
     - pass, 35
     - pass, 35
     - pass, 37
   * - ``test-top-time_occupancy_p24``
     - pass, 34
     - pass, 34
     - pass, 36
     - pass, 32
   * - ``test-top-time_mode_change``
     - pass, 28
     - pass, 40
     - pass, 35
     - pass, 37
   * - ``test-top-time_lane_faults``
     - pass, 13
     - pass, 19
     - pass, 17
     - pass, 16
   * - ``test-top-time_lane_mask``
     - pass, 24
     - pass, 34
     - pass, 28
     - pass, 26
   * - ``test-top-time_resets``
     - pass, 21
     - pass, 28
     - pass, 22
     - pass, 21
   * - ``time_latency_p6`` at L = 126
     - pass, 3
     - pass, 4
     - pass, 3
     - pass, 4
   * - ``time_latency_p12`` at L = 126
     - pass, 3
     - pass, 4
     - pass, 3
     - pass, 3
   * - ``test-prp``
     - pass, 44
     - pass, 31
     - pass, 35
     - pass, 29
   * - ``test-unp``
     - pass, 17
     - pass, 3
     - pass, 3
     - pass, 3
   * - ``test-clu``
     - pass, 37
     - pass, 14
     - pass, 11
     - pass, 9

No case drew an event again (``fit_redraws``), and the case files and
expected words differ from seed to seed. In ``time_mode_change`` the commit
that sets time mode reached 86 events with a frame on ``SEED`` 5, and the one
that clears it 56. Every prp accuracy check stayed within 1 LSB, ``T``
included. ``make test-latency`` on the same four seeds gave L_MIN = 115 for
all four latency cases, time mode clear and set. Its runs at L = 114 are
refused by the model's range check of the latency register and are not
simulated, so the runs at 115, 116, 118 and 126 are the ones that reached the
chip. That was before the split stages raised ``ABD_LATENCY_MIN`` to 120 in
every mode. A ``LATENCY`` of 115 to 119 is now refused, so the bisection
simulates no run below 120. The two latency cases also passed through the recipe above on ``SEED``
1. The soak runs of the time-mode occupancy cases were not run on these seeds.

lnk realignment windows
~~~~~~~~~~~~~~~~~~~~~~~

We ran the five lnk unit targets and the 17 ``test-top-gapless-*`` cases on
``SEED`` 1, 2 and 3 on commit ``db3f7cc``, which added
``test-lnk-two-bc0-window``, ``test-lnk-word0-pulse`` and
``second_word0_pulse_seen``. The unit targets ran one at a time, and the
whole-chip cases on one build with two runs at a time::

    make test-lnk test-lnk-second-bc0 test-lnk-two-bc0-pulse \
      test-lnk-two-bc0-window test-lnk-word0-pulse SEED=<N>
    make -k -j2 test-top-gapless-<name> ... SEED=<N>

.. list-table::
   :header-rows: 1

   * - target
     - 1
     - 2
     - 3
   * - ``test-lnk``, ``test-lnk-second-bc0``, ``test-lnk-two-bc0-pulse``
     - pass
     - pass
     - pass
   * - ``test-lnk-two-bc0-window`` (nine runs)
     - pass
     - pass
     - pass
   * - ``test-lnk-word0-pulse`` (seven runs)
     - pass
     - pass
     - pass
   * - the 17 ``test-top-gapless-*`` cases
     - 17 pass
     - 17 pass
     - 17 pass

``second_word0_pulse_seen`` was hit three times in each run of
``test-lnk-word0-pulse`` on every seed, once by each of lanes 3, 5 and 7 on the
cycle of the bunch-0 word 0 strobe of orbit 10 (shown for ``SEED`` 1 by a
display of the cover's condition in a copy of the checker), and in no run of
the other lnk targets or of the whole-chip cases. The seed changes the packet
contents but not the lanes' arrivals, losses and pulses, and the generator's
checks of the case passed on every seed.
