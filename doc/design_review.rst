Design review
=============

The plan was reviewed three times by reviewers who had only the
requirements and the plan. Each row gives a failing case they showed, its
severity, what we changed, and the test or run that covers it. A test named
here that did not pass would also be listed among the known issues, and such
a test is marked in its row.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Record slots allocated at dwell start. With three dwells in flight and 16
       queued descriptors made late by a PPS load, the 17th and later accepted
       descriptors found no slot and vanished without a record.
     - high
     - A push reserves the record slot and sequence number. The record buffer
       has 32 slots. A push with no free slot is refused and counted.
     - ``top_pps_late_three`` (three dwells in flight), ``top_pps_late``;
       ``frontend_late_pps_small``; ``dma_large_ring_hold``
   * - R2
     - Ring-full checked at retire. Ring of four, several bursts outstanding:
       records 4 and 5 overwrote unread records 0 and 1.
     - high
     - A separate issue pointer. A record's address phase is issued only while
       its sequence number minus the tail is below the ring size.
     - ``dma_large_ring4``, ``dma_small_ring1`` (memory check of every slot);
       ``top_ring_slow``
   * - R3
     - One subspace bank, written by stage A while stage B still searched the
       previous dwell, which then used the newer subspace without a flag.
     - high
     - Two subspace banks with their configuration. They swap only on a
       successful handoff, and an overrun never touches the active bank.
     - ``top_overrun``; ``rank_small_overrun``, ``rank_large_overrun``
   * - R4
     - ``y(K+n) = +65,536`` for two inputs of -32,768 wrapped in 17 bits and
       flipped the sign of a covariance row.
     - medium
     - ``y`` is signed 18-bit.
     - ``frontend_rvt_min_small``, ``frontend_rvt_min_large``,
       ``cov_small_extreme``, ``cov_large_extreme``; ``top_pair_minimum``
   * - R5
     - Late descriptors rejected one per clock. Four late ones ahead of an
       on-time back-to-back descriptor made it late too.
     - medium
     - Every queued start is compared with the time counter in parallel, and
       all late entries ahead of the first on-time one leave together.
     - ``frontend_late_four_small``, ``frontend_late_four_large``;
       ``top_late_four``
   * - R6
     - An elliptical emitter spans two real dimensions. With one circular and
       one linear emitter and a fixed count of 2, the second was missed.
     - high
     - The subspace dimension ``r`` is separate from the source count, clamped
       to ``[M, 2M]`` with a fixed count, with the noise form above ``K``.
     - ``rank_small_counts``, ``rank_large_counts``; ``top_circular_linear``
   * - R7
     - ``G`` taken as a per-dwell constant while ``c`` and ``s`` were rounded:
       7 to 17 of 100 small-build estimates missed by more than a fine step.
     - high
     - ``G`` is formed at every grid point from the same rounded ``c`` and
       ``s``. ``1/det G0`` only scales ``P``.
     - ``spec_small``, ``spec_large``; ``long_paper_accuracy`` (100 trials,
       ``make test-long``)
   * - R8
     - Jacobi storage at 24 bits reached only 2^-11.8 of the largest
       eigenvalue.
     - high
     - Jacobi storage of 32 bits with four guard bits, a CORDIC gain constant
       of at least 26 bits, and the exponent from the largest diagonal.
     - ``jacobi_large_6``, ``jacobi_small_*`` (200 covariances, worst error
       printed)
   * - R9
     - At 60 dB the mean of the smallest eigenvalues rounded below zero and
       the automatic count returned ``M_MAX``.
     - medium
     - The noise mean is floored at ``NOISE_FLOOR``. The specification states
       the 24-bit dynamic range.
     - ``rank_small_counts``, ``rank_large_counts``; ``top_high_snr``
   * - R10
     - All-zero input with a fixed count of 2 reported two sources, and the
       exponent of a zero trace was undefined.
     - medium
     - A largest diagonal below the signal floor, or a dead channel, gives
       ``M = 0`` and a flag in fixed time. An all-zero matrix has exponent 0.
     - ``cov_small_extreme`` (exponent 0), ``rank_small_overrides``;
       ``top_all_zero``, ``top_dead_channel``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - The noise mean over the ``N - M_MAX`` smallest eigenvalues includes
       signal eigenvalues when ``M_MAX`` elliptical emitters are present, so
       all of them are lost.
     - high
     - ``q`` and ``r`` are counted against the mean of the ``N - 2 M_MAX``
       smallest (four in both builds). The ``N - M_MAX`` mean remains
       selectable for the limit of the source count.
     - ``top_six_circular_large``, ``top_three_circular``; ``rank_small_counts``,
       ``rank_large_counts``; at 25 to 30 dB with the floating spectrum code,
       ``top_six_circular_strong_large``, ``top_three_circular_strong`` and
       the SNR sweeps ``top_snr_sweep*``
   * - S2
     - In automatic mode one circularly polarized emitter gives ``q = 2`` and
       was reported as two sources.
     - high
     - ``min(q, M_MAX)`` is only a limit. After the search, ``M`` counts the
       merged valleys below ``DEPTH_THRESH``.
     - ``top_one_circular``, ``top_three_circular_auto_large``;
       ``valley_small_corners``; two emitters that each leave two close valleys,
       merged by the separation rule: ``top_five_circular_large``,
       ``top_merge_separation``, ``valley_small_merge``
   * - S3
     - A low-elevation linear emitter with its field at 45 degrees to the
       bearing has a skewed valley that neither fine window contains.
     - medium
     - An optional middle pass centres each fine window on the lowest point of
       a wider window at a middle step.
     - ``top_skewed_valley`` (with and without the middle pass),
       ``top_middle_pass``; ``valley_small_corners``
   * - S4
     - Calibration, pointing angles and grid profiles written while dwells run
       back to back were captured half updated.
     - medium
     - A working set, and ``CFG_COMMIT`` that arms a complete pending set,
       applied at the next dwell start.
     - ``top_config_back_to_back``, ``top_config_sets``; ``csr_small_all``,
       ``csr_large_all``; ``frontend_cal_switch_small``
   * - S5
     - Rounding an eigenvector to 17 fraction bits can raise its norm above one,
       so ``G - H`` goes negative near a deep valley and the clamp to zero
       biases a strong low-elevation emitter.
     - medium
     - Columns are scaled by ``1 - 2^-13`` before rounding, and at least 28
       fraction bits are kept from ``W`` through ``num``.
     - ``top_horizon_horizontal``; ``rank_small_random`` (scaling),
       ``spec_small``, ``spec_large``

Third review
------------

The spectrum code, the merge, the profile check, the place of calibration and
the record buffer were changed after the second review, and the changed plan
was reviewed once more in the same way. The first column of each row names the
change that the case breaks.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - Calibration switched by a timestamp match in ingest. A PPS load gives a
       beat of the running dwell the start stamp of the next descriptor, and
       the rest of the running dwell is calibrated with the next set. A late
       head and a commit that lands between the beat's arrival and the start
       decision break the switch in the same way.
     - high
     - The sequencer announces the head only while no dwell runs, from the
       queue state of the decision clock, and ingest applies the set to a beat
       after the sequencer has decided on it. The switch is asserted to
       coincide with the application of the set.
     - ``frontend_profile_commit_small``, ``frontend_cal_switch_small``;
       ``top_cal_pps_running``, ``top_cal_late_head``, ``top_cal_commit_race``
   * - C2
     - The record buffer in one memory, written a beat a clock. Late records
       no longer take a clock each, so ``LEVELS`` and a push after a run of
       late records do not behave as specified.
     - medium
     - The specification states that a late, profile or overrun record takes
       ``B`` clocks and longer while another record is written, and that
       queue entries are freed only then.
     - ``dma_large_held_wait``, ``dma_small_held_wait``;
       ``top_late_records_large``, ``top_pps_late``
   * - C3
     - Merge with separation. Two fine windows near the zenith each report a
       zenith valley at their own centre azimuth, both are accepted, and a
       zenith emitter is reported twice.
     - medium
     - Two valleys at elevation 9000 are always within the separation,
       whatever ``MERGE_SEP``.
     - ``valley_small_merge``, ``valley_large_merge``;
       ``top_zenith_two_windows``
   * - C4
     - Pointing angles at their reset value give ``det G0 = 0``, the spectrum
       is 0/0 everywhere, and automatic mode reports a source at a grid
       corner.
     - medium
     - A dwell with flag 9 completes as a no-source record with ``r = 0``,
       like a zero or dead dwell.
     - ``rank_small_det_low``, ``rank_large_det_low``; ``top_alpha_reset``
   * - C5
     - Profile check. An elevation grid that reaches past 90 degrees, an
       azimuth grid that overlaps itself, or a zero fine step passes the
       check and gives wrong or duplicate valleys.
     - medium
     - The profile check includes the angle ranges and non-zero steps, at
       push and at start.
     - ``csr_small_all``, ``csr_large_all``, ``frontend_profile_window_small``;
       ``top_profile_ranges``
   * - C6
     - Merge with separation. Two emitters inside one coarse cell closer than
       the reset separation in both angles are reported as one.
     - low
     - No change of the rule. The specification states the separation as the
       resolution of the merge and that software programs a smaller value to
       resolve closer emitters. The reset value is now 24 fine steps, chosen
       from the model's study of split valleys so that one emitter is reported
       once.
     - ``valley_small_merge`` (pairs just inside and just beyond the
       separation); ``top_one_cell``
   * - C7
     - The reset ``NOISE_FLOOR`` limits the automatic count, which the
       specification did not say.
     - low
     - The specification states the limit, about 39 dB below full scale.
     - ``top_reset_thresholds``, ``top_reset_thresholds_large``

The reviewers also listed places where a designer and a verifier could read
the specification differently. We made these exact: the span of a decimated
dwell, the placement of a window at the edge of the elevation range, and the
hold time of a refused descriptor's queue entry.

Four more of them were first left open and are now stated as well, each with
its tests: the clock at which each stage takes the next dwell
(``top_handoff_stage_a``, ``top_handoff_stage_b`` and their large versions,
with each dwell on the bound and one clock before it), a ``RING_TAIL`` written
beyond ``RING_ISSUE`` (``top_ring_tail_ahead``, ``top_ring_tail_dump``), the
dump-beats count under a bus error (``top_dump_bus_error``), and the dump
fields of late, overrun and profile records (``top_error_dump``). The clock at
which late descriptors leave the queue after a PPS load between two beats, and
the commit clock of late and profile records, were stated after a test found
the block up to two clocks later than the first wording (``top_late_load_phase``,
``top_error_clocks``). The strobe clocks of late, profile and overrun records,
including an overrun one clock before either stage bound, are now stated too.
Those two tests, ``top_overrun_clocks`` and the handoff tests now hold every
such strobe to its exact clock, and the block meets each one. The first
wording of that rule left open an error record that a result's write meets,
and did not say which of several waiting records goes first. It now states
that such a record pauses in the clock before the result's strobe and while
the result is written, and that the order among records waiting when a free
clock comes is free (``top_overrun_pause``, ``top_overrun_pause_large``).

Review of the polarization state
--------------------------------

The plan for the polarization state of each source was reviewed in the same
way before its specification was written, by one reviewer with the
requirements, the plan and the specification as it stood.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A floor on ``mu2`` alone as the not-determined rule. The reference
       paper's scenario (45, 15) at 20 dB in the small build with 100
       snapshots gave ``mu2`` from 8.9e-3 to 8.6e-2, a circular emitter at
       10 dB gave 4.4e-3 to 4.5e-2, and ``mu2`` scales as about
       ``1/(L SNR)``. Any floor that marked the circular emitter discarded the
       tilt of a strong near-linear one. In the signal form both eigenvalues
       also read 2.44e-4 high from the column scale.
     - high
     - The signal-form offset ``2 eps - eps^2`` is subtracted from both
       eigenvalues, both are reported, and the ratio mark compares
       ``mu1`` with ``POL_RATIO mu2`` by multiplication.
     - ``top_polar_ellipses`` and ``_large`` (the paper's scenario reads its
       major axis, and a near-linear emitter at 30 dB and 8,192 snapshots keeps
       its tilt); ``top_polar_marks`` and ``_large`` (a circular emitter at
       40 dB and 8,192 snapshots is marked); ``top_polar_mixed`` and
       ``top_polar_noise`` with their large versions (both forms)
   * - P2
     - With one real dimension of an elliptical emitter in the subspace, the
       null vector is the dominant component as the array sees it, not the
       major axis: (45, 45) at elevation 10 degrees reads 35.7 degrees. A
       model that forms the same pencil agrees with the block and hides it.
     - medium
     - The specification defines the tilt as that of the dominant component
       and states its bias, with the noise-free formula.
     - ``top_polar_bias`` and ``_large``: (45, 45) at elevation 10 degrees
       against the stated dominant-component tilt, besides the model
   * - P3
     - A strong elliptical emitter with both dimensions in the subspace at
       40 dB and 8,192 snapshots has a spread ``mu2 - mu1`` of 1e-6 to 6e-6,
       below the rounding of the folded columns, so its tilt moved by a
       median of 38 degrees against float64 columns and no fixed tilt bound
       could hold.
     - medium
     - The spread mark at the floor ``F_pol``, derived from the half-LSB
       rounding of the folded columns. The tilt bound is a function of the
       spread, and the model accepts either value of a mark within its bound
       of the threshold.
     - ``top_polar_marks`` and ``_large`` (a strong elliptical emitter at
       40 dB and 8,192 snapshots is marked); every record of every top-level
       test is checked against the bound

Review of the covariance export
-------------------------------

The plan for the covariance export was reviewed in the same way before its
specification was written, by one reviewer with the requirements, the plan and
the specification as it stood.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - An export burst answered with SLVERR left a slot that mixed two dwells
       (the burst at 0x200 kept dwell 21's words under dwell 37's header),
       and the record said nothing. With ``ERROR.BUS`` already set,
       ``BUS_ERR_*`` still named an older dwell.
     - high
     - An error response on any burst of an export sets a per-slot
       export-error bit, which the record carries as its own flag (bit 13).
     - ``top_export_bus_error`` and ``_large`` (SLVERR on a middle burst and
       DECERR on the last burst of another dwell: the flag is set, every
       other word matches the model, and the capture registers are checked);
       ``dma_small_export_error`` and ``dma_large_export_error``
   * - X2
     - One export filled all four outstanding bursts while a coarse dump
       streamed under a slave with 220-clock write responses. No place freed
       for about 230 clocks, the dump FIFO overflowed and the dump was cut,
       which the same bus never does without the export.
     - medium
     - At most two export bursts are outstanding. The specification states
       the arbitration among dump, export and record bursts and how long a
       ready record can wait.
     - ``top_export_dump_backlog_large`` (responses 220 clocks after each
       burst, and the address channel held until the dump has a backlog
       as the export claims its places: the dump is written whole, and on a
       copy of the RTL that allows four export bursts it is cut);
       ``top_export_dump_slow`` and ``_large`` (an export during the dump
       ahead of it); the testbench's memory model and the export checker
       hold every test to two export bursts outstanding
   * - X3
     - The longest path of ``fg_dma`` already ran from the ring-tail port
       through the slot check, about 1 ps short in netlist timing. A third
       copy of the check and a third 40-bit address source on that cone
       could only make it worse.
     - medium
     - The export check works on registered copies of ``RING_TAIL``,
       ``RING_ISSUE`` and ``CTRL.RING_EN`` and is registered in the clock
       before the take. The address select is registered. The specification
       states which register values the check sees.
     - ``top_export_tail_clock`` and ``_large`` (tail writes one and two
       clocks either side of the last one seen); ``dma_small_export_tail_edge``
       and ``dma_large_export_tail_edge``; ``make pnr UNIT=dma``
   * - X4
     - Ring of four, records 10 and 11 held after a tail written to 12,
       beyond ``RING_ISSUE``: dwell 14's export passed ``14 - 12 < 4`` and
       overwrote record 10's export in slot 2. The dump check had the same
       hole.
     - low
     - Export and dump also require ``RING_ISSUE - RING_TAIL <= 2^RING_LOG2_SIZE``
       modulo 2^32.
     - ``top_export_tail_ahead`` and ``_large`` (no export or dump reaches
       the slot of a held record, and the held exports still match when
       read); ``top_ring_tail_dump`` and ``_large`` (a tail equal to the
       running dwell's sequence number no longer lets its dump through)

Review of track mode
--------------------

The plan for track mode was reviewed in the same way before its specification
was written, by one reviewer with the requirements, the plan and the
specification as it stood after the covariance export. The rows of the third
review above are labelled C1 to C7, so that T1 to T4 name these.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - A search dwell, then track dwells of 4,096 snapshots back to back:
       their stage B starts are 16,384 clocks apart, but stage B takes a
       dwell only ``T_B + 2`` of the search, 18,791 clocks, after the
       search dwell's stage B start. The first track dwell is an overrun, the second
       is seeded from the search two periods old, and an emitter that moves a
       third of a window per dwell has left its window.
     - high
     - The specification states the search-to-track spacing (21,518 clocks
       between stage B starts in the target configuration with the re-centre
       pass at its reset sizes: a first track dwell of 4,096 snapshots needs
       its first beat 5,138 clocks after the search's last, or one with no gap
       at least 5,380 snapshots). The rate of track dwells applies to those
       that follow track dwells.
     - ``top_track_spacing`` and ``_large`` (one clock inside the spacing: an
       overrun, and the next track dwell seeded from the search; exactly at
       the spacing: taken); ``top_track_back_to_back`` and ``_large``
       (track dwells of 4,096 snapshots back to back behind a search, each
       seeded from the one before)
   * - T2
     - A seed at the zenith and an emitter that moves 2 degrees: every point
       of the clamped window is about 2 degrees from the emitter, and the
       track reports the seed until the next search. Across the line of
       sight a window reaches ``(FINE_SIZE - 1)/2 FINE_STEP cos(el)``, 0.14
       degree at elevation 88. A model run around the same seeds shares the
       wrong window.
     - high
     - The specification states the reach in elevation and across the line
       of sight, and the known issues list the limit near the zenith, where
       software renews tracks with search dwells.
     - ``top_track_follow`` and ``_large`` (every track result held to the
       true positions as well as to the model); ``top_track_edges`` and
       ``_large`` (a track at 85 degrees that moves half its reach is held
       to the truth, one that moves twice its reach is lost and coasts)
   * - T3
     - A plan that forms the polarization whitening factor of ``G0`` in the
       clocks before the first polarization point, about 250 on the smallest
       profile, would be late in a track dwell, which leaves about 180
       (large) and 169 (small) clocks.
     - medium
     - Not needed in this design. The factor is formed in stage B but is
       ready 46 clocks after the stage B start, and the first polarization
       point of a track dwell with windows of three points reaches the
       polarization unit at clock 226 (large) and 217 (small), a margin of
       180 and 171 clocks. The polarization unit's checker asserts that the
       factor is ready before the first point of every dwell.
     - ``top_track_smallest`` and ``_large`` (track dwells with windows of
       three points, polarization state checked); ``valley_small_track`` and
       ``valley_large_track``
   * - T4
     - Emitters fall silent and an automatic search completes with ``M = 0``:
       the table keeps the older seeds, and a new emitter near them is
       reported as the old track's continuation.
     - low
     - A search that completes with ``M = 0`` and none of the dead, zero and
       det G low flags empties the table. Track dwells and flagged dwells with
       ``M = 0`` leave it, so a track coasts.
     - ``top_track_empty`` and ``_large`` (the table emptied by a reset and
       by a search without sources, kept by a track dwell without sources, a
       dead-channel dwell and overruns at stage A and stage B)

Review of the re-centred fine windows
-------------------------------------

The revision of the fine search was reviewed in the same way before its
specification was written, by one reviewer with the requirements, the plan
and the specification as it stood after track mode.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - Large build, fine window of 41 points at 0.1 degree. An emitter at
       elevation 1 degree whose coarse valley lies at 6 degrees: the fine
       window spans 4 to 8 degrees with its lowest point on the bottom edge,
       and a square window centred on that point (21 or 31 points) still
       misses the emitter. Reaching it that way needs 63 points a side,
       far past the latency target, and half of such a window scans its own
       fine window again.
     - high
     - The re-centre window lies beyond the edge that holds the lowest
       point, with that point one row inside, ``RECENTRE_ALONG`` points long
       away from the fine window and ``RECENTRE_ACROSS`` wide. The reset
       sizes come from the model's measurement of the largest offset (33 x 5
       small, 63 x 7 large), and the target configuration takes 32,597
       clocks.
     - ``top_recentre_elevations`` and ``_large`` (elevations 1, 3 and 5
       degrees at eight azimuths); ``top_recentre_edges`` and ``_large``;
       ``long_paper_accuracy``; ``long_large_latency``;
       ``valley_small_recentre`` and ``valley_large_recentre``
   * - F2
     - An earlier draft reported the lowest point of a re-centre window that
       gave no valley as an edge estimate. One emitter found by a window on
       its own coarse valley and chased by a second window whose re-centre
       window gives none: the edge estimate lies beyond ``MERGE_SEP`` from
       the emitter, and the record reports two sources for one emitter.
     - high
     - No edge estimate. A re-centre window that gives no valley adds
       nothing, and the valleys of triggered windows join the candidate pool
       with duplicate coordinates removed.
     - ``top_recentre_two_windows`` and ``_large``;
       ``valley_large_recentre`` (a rippled search with one valley found by
       two windows); the random tests of both levels
   * - F3
     - A track seed at the zenith with a 41-point window: the zenith row is a
       plateau, its lowest key lies on the window's left inner edge and
       triggers a re-centre window, whose centre-column zenith point becomes
       the valley, so the source moves 2 degrees of azimuth a track dwell.
     - medium
     - A lowest point at elevation 9000 never triggers, and a trigger needs
       the edge point strictly lower in code than every point not on an
       inner edge.
     - ``top_recentre_zenith`` and ``_large`` (zenith seed, nothing
       triggered, source at the centre column; an all-zero dwell);
       ``valley_small_recentre`` and ``valley_large_recentre`` (zenith
       plateau, all-zero spectrum, an edge minimum equal to the interior
       minimum)
   * - F4
     - ``RECENTRE_SIZE = 1`` is odd and was valid, and its single point lies
       on every edge, so it could never give a valley. A profile of
       elevation 88 to 90 degrees with a 31-point re-centre window at 0.1
       degree runs its rows past 9000.
     - low
     - A profile is valid when the pass is off, or when both sizes are odd
       from 3 to 63 and the window fits the elevation range in either
       orientation, checked at the push and at the start.
     - ``top_recentre_sizes`` and ``_large`` (every bound at the push, and
       commits that make a queued profile invalid before its start);
       ``csr_small_all``, ``csr_large_all``

Review of the coupling correction
---------------------------------

The plan of the coupling correction was reviewed in the same way, by one
reviewer with the requirements, the plan and the specification as it stood
after the re-centred fine windows. The label K1 keeps the review's case apart
from the C rows above.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - Software loads a new calibration with ``CFG_COMMIT`` at clock t and a
       separate coupling commit at t + 40. With back-to-back dwells of 64
       snapshots a start falls every 256 clocks, so about one update in six
       is split, and one dwell runs with the new calibration and the old
       coupling matrix with nothing in its record to say so.
     - medium
     - One ``CFG_COMMIT`` arms both. The coupling set is not copied: writes
       to it are refused with SLVERR from the commit until the claimed set
       is loaded at the dwell's first beat in ``fg_couple``. A cancel bit
       disarms an unclaimed commit, and ``COUPLE_STATUS`` and ``COUPLE_SEQ``
       show the state and the dwell that last claimed a set.
     - ``top_couple_commit_boundary``, ``top_couple_commit_running``,
       ``top_couple_frozen_writes``, ``top_couple_cancel``,
       ``top_couple_profile_start`` and ``top_couple_alternate``, each with
       its ``_large`` version

The reviewer also recomputed, and found sound, the target configuration's
latency with the longer front end, the back-to-back spacings of search and
track dwells, the multiplier count and storage of ``fg_couple``, the register
window in the 12-bit map, the claim and load rules across back-to-back
dwells, a profile record start, a cancel and a reset, the exact identity set,
and the overrange flag of a saturating correction.

Found in simulation
-------------------

This case was not raised by a review. It came from a top-level test that
failed against the float64 model, and is kept here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - Large build, reset thresholds, four emitters, 25 dB and 1,024
       snapshots. The signal form's guard of ``2^-13`` put a floor of about
       ``2^-24`` under ``P``, above the float64 valley of the emitter at
       azimuth 230 and elevation 10 degrees (``2.8 10^-8``). Along that
       valley, which is long in elevation, the floor decided the minimum, and
       the source was reported two fine steps from the float64 model.
     - high
     - The guard is derived from the rounding it must cover and is now
       ``2^-19``. The eigenvector read keeps 24 fraction bits, the fold 24
       with the guard applied to the exact product, and the ``g`` terms 21,
       which lowers the floor to about ``2^-36``. In the model's study
       (``dv/model/floor_study.py``) all 792 emitters at 25 to 45 dB are
       then within one fine step of the float64 model. A first attempt with
       the read at 22 fraction bits, a 23-bit fold and ``2^-17`` left five of
       them off (see the specification, "Guard").
     - ``top_reset_thresholds_large``, ``top_floor_sweep`` and
       ``top_floor_sweep_large``
