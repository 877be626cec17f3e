==========================================
Stint-LEC Design Review Findings
==========================================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan worked five further
cases (C1 to C5). Every finding that held is listed below with its severity,
the fix or the reason for none, and the test or run that covers it. A cover
marked "not yet run" is required by the test plan and does not exist yet.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Send-out stalled across a tick: with two banks the new period
       overwrites the bank the engines read, or early frames are dropped as
       duplicates.
     - High
     - Three banks per stream (fill, ready, process) rotated by the
       sequencer. A second pending tick loses one period, counted.
     - ``dv/tests/top``: ``test_backpressure``, ``test_one_overrun``,
       ``test_two_overruns``
   * - R2
     - Slot state survives a new call, a tail change or a new owner, so the
       old input power or pending step is applied to the new model.
     - High
     - Slot reset on every grant, new call and tail change. The background
       engine zeroes the pending step and L1 norm, recomputes the power and
       uses NLMS gains in the first sweep.
     - ``dv/tests/top_adapt``: ``test_slot_handover`` (loud call, then a
       quiet new call on the same slot); ``dv/tests/bg`` slot resets;
       ``test_handover_from_floor`` in ``dv/tests/top_cover`` (a slot handed
       from a channel at the power floor to a converged channel, against the
       model)
   * - R3
     - Granting before releasing hangs the quantum end when every slot is
       held by losers that come later in the channel stream.
     - High
     - A release pass fills the free-slot FIFO before the grant pass.
     - ``dv/tests/sched``: ``release_before_grant``; bounded proof
       ``dv/formal/sched`` (task bound)
   * - R4
     - A warm load into a slot unused since reset is discarded because
       BG-valid stays clear.
     - Medium
     - A warm load writes every tail word and sets BG-valid.
     - ``dv/tests/mem`` copy sequences; ``test_regrant_unused_slot`` in
       ``dv/tests/top_cover`` (a converged channel re-granted into a slot
       unused since reset, send-out and transfer counts against the model)
   * - R5
     - Per-channel RAM state is read before it is written after reset, so one
       slot can hold two channels.
     - High
     - An initialization stream writes every control RAM with TREADY and
       PREADY low and the frame timer stopped.
     - Every top-level test starts from random state;
       ``test_first_cycle_after_reset``, ``test_reset_mid_traffic``
   * - R6
     - The transfer logic has no source of slot ownership and could copy
       another channel's model.
     - Medium
     - Grant and release events from the scheduler; an interval qualifies
       only with the slot held throughout.
     - ``dv/tests/xfer`` (partial first interval, eviction mid-interval,
       transfer in the eviction frame); ``test_transfer_in_eviction_frame``
       in ``dv/tests/adapt``; region properties in
       ``slec_top_invariants``
   * - R7
     - Background progress is lost at every eviction, so shared channels
       never converge.
     - High
     - Evicted models are parked and warm-loaded back (extended by C1).
     - ``test_park_warm_256_taps`` (and the 1,024-tap slow run) in
       ``dv/tests/adapt``; ``test_slot_handover`` in ``dv/tests/top_adapt``
   * - R8
     - Slots were granted only at quantum ends, so new calls wait up to a
       quantum.
     - High
     - Free slots are granted at every frame boundary without taking slots
       owed to other groups.
     - ``dv/tests/sched``: ``free_slot_latency``; ``test_frozen_erle`` in
       ``dv/tests/top_adapt`` with the call starting at frame 0
   * - R9
     - make pnr at 16 channels and 256 taps exceeds the machine.
     - High
     - Background window in RAM wrappers; layout unit by unit from one
       config and SDC.
     - ``make synth`` for every unit (slec_bg 223,769 cells, assembled
       from one synthesized lane) and for the block (769,262 cells), no
       negative setup slack. ``make layouts`` on the floorplans of section
       10.5 of the microarchitecture, which size each die for the detailed
       router's memory, one or two tops at a time, and one ``make
       pnr_report`` over all 16 tops: every top routed without violations
       or unrouted nets and with no negative setup or hold slack at WC and
       BC, reset paths included, and the flop-to-fakeram hold of slec_mem,
       slec_dtd and slec_ingress_rx closed (microarchitecture, section
       10.6). ``make gate`` passed the reset check from X and the frames
       test
   * - R10
     - A 64-tap RTL run cannot cancel a 100 ms bulk delay.
     - Medium
     - None in the design, because a canceller only cancels within its tail.
       The 64-tap run uses paths inside 8 ms and the long delay is covered by
       the full-size model and a 1,024-tap bit-exact RTL run.
     - ``test_frozen_erle`` in ``dv/tests/top_adapt`` (64 taps, path within
       8 ms); ``test_convergence_full_tail`` in ``dv/tests/adapt`` (two
       1,024-tap paths in CI, one with a 100 ms bulk delay, and the slow
       sweeps of eight and 32 paths);
       ``test_long_delay`` in ``dv/tests/top_adapt`` (1,024 taps, 100 ms
       bulk delay, send-out bit for bit)
   * - R11
     - Copy traffic was undercounted and left the foreground at exactly 560
       cycles per channel-frame.
     - Medium
     - Channel overlap in the foreground engine keeps overhead within
       4 cycles, and BOUNDARY is budgeted for 4,096 transfer cycles.
     - ``test_capacity`` in ``dv/tests/top_adapt`` (average and worst
       frame); the cycle count of ``dv/tests/fg``
   * - C1
     - After an echo-path change under full load every channel alternates
       one quantum in and one out. Its foreground is valid, so the evicted
       background is dropped and the next grant reloads the old foreground.
       No channel can reconverge.
     - High
     - A park region per channel, separate from the foreground. The
       background engine writes the model of every held slot to it in the
       last sweep of each frame, and the first sweep of a granted slot reads
       it, or zeros without park-valid. A new call or a tail change clears
       park-valid.
     - ``test_park_warm_after_path_change_256_taps`` in ``dv/tests/adapt``
       (and its 1,024-tap slow run); copy sequences in ``dv/tests/mem``
   * - C2
     - IPNLMS normalized by the unweighted power multiplies the error of a
       burst under a few large taps by 1 - mu g with g up to L/32, so the
       background diverges on speech.
     - High
     - The IPNLMS step is normalized by the weighted power, formed from P and
       the sum of abs(h) x^2 accumulated in each sweep.
     - ``test_bg_burst`` in ``dv/tests/bg`` (16 large taps at 1,024 taps, a
       burst under them; the error shrinks and the unweighted rule is shown
       to diverge on the model)
   * - C3
     - With reservations, ties between groups let urgent channels of an
       unreserved group wait three quanta, and a full reservation starves
       other groups.
     - High
     - Group caps while urgent channels wait, and refusal of reservation
       settings that break the bound.
     - ``dv/tests/sched``: ``review_groups``, ``caps_case``; the refusal
       rule in ``dv/tests/csr`` (``sharing_limits``, ``sharing_random``)
   * - C4
     - A lost period that does not advance history misaligns every echo
       replica for 128 ms.
     - High
     - The lost period's receive-in is committed to history in its place, a
       silent frame for each further lost period, and every slot is reset.
     - ``test_two_overruns`` in ``dv/tests/top`` (history readback after
       a lost period); bank rules in ``dv/tests/seq``
   * - C5
     - A law change has no defined first frame: a frame of the new law can
       arrive before COMMIT applies it, and the frame already received may be
       sent out with the new law.
     - Medium
     - Reception fields are sampled at every tick before any frame of the new
       period is accepted, and each frame keeps its law through send-out.
     - ``test_law_change_at_tick`` in ``dv/tests/top`` (the first frame of
       the new law arrives right after the tick)

The near-end and path-change detector, the residual echo suppressor, the tone
disabler and their integration into the block were reviewed the same way,
from the requirements and their specification sections alone. The findings
that held (N1 to N8) are listed below.

.. list-table:: Review findings for the detector, NLP and tone disabler
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Send-out TREADY falls while the last frames of a period are still
       ahead of slec_nlp and stays low across the next tick. The last frame
       is taken into the NLP input register, so fg_done pulses and PROCESS
       and BOUNDARY end with the frame not yet issued. The next COMMIT
       writes that channel's configuration and snapshot, and on a new call
       its reset state, before the frame reads them. With one or two enabled
       channels the next frame of the same channel is issued two or four
       cycles later and reads the state before the write-back.
     - High
     - slec_nlp takes slec_fg's done pulse and gives its own only when
       every accepted frame has left on the cancelled-frame stream and its
       state is written back, so a stalled send-out holds PROCESS and is
       handled as an overrun.
     - ``dv/tests/nlp``: ``stall_at_stream_end`` (16, 2 and 1 channels),
       ``state_order_across_periods``, ``done_without_frames``;
       ``test_overrun_nlp_stall`` in ``dv/tests/top_cover`` (one held tick,
       then two, every frame against the model)
   * - N2
     - NEAR_GATE is 1 and one frame of an otherwise qualifying interval has
       ``near_end`` set. Interface section 6.7 says the interval does not
       qualify, but the pass of microarchitecture section 7.4 has no
       near-end, tone-disabled or path-change term and section 7.2 still
       takes ``ingress_fst``. A model written from section 7 transfers where
       the RTL must not. Neither section says whether a path change in a
       pass that ends an interval with (iii) failed leaves HG at HANG or
       at zero.
     - Medium
     - Section 7 takes ``dtd_fst`` and stores the near-end, tone-disabled
       and path-change bits of the period beside the levels. A near-end
       frame with NEAR_GATE set or a tone-disabled frame sets SP. A path
       change clears h before the interval-end update, so a failure of
       (iii) in the same pass still loads HANG.
     - ``dv/tests/xfer``: ``near_end_gate``, ``tone_disabled_blocks``,
       ``path_change_ends_hangover``, ``path_change_keeps_hangover``.
       These four cases compare every beat of the request, class and
       statistics ports with the transfer model, which takes the same
       flags, and also check the request frames, and in the two
       path-change cases the STATE beats, against values worked by hand
       from the specification. ``test_xfer_random`` raises the three flags
       at random and toggles NEAR_GATE and PATH_HANG, against the same
       model. A path change ends the hangover only with PATH_HANG set,
       which is clear after reset.
   * - N3
     - A steady tone 32 to 60 Hz from TONE_FREQ (2,140 Hz at -20 dBm0, no
       phase reversal) with the reset settings and REVERSAL set. It passes
       the in-band and purity tests, and its drift of more than 90 degrees
       over 8 ms passes the reversal test at each block end outside HOLD.
       Worked through microarchitecture sections 13.3 to 13.6, the channel
       qualifies at frame 299 and is tone-disabled from the next frame.
     - Medium
     - A reversal at a block end counts only when the tone was steady two
       block ends earlier (A and S1 within about 28 degrees, kept as two
       bits of history per stream). A tone more than 22 Hz off never counts
       as steady, and one less than 29 Hz off never passes the reversal
       test. The outcome table of interface section 6.9 gains the 21 to
       70 Hz case.
     - ``test_tone_off_frequency`` in ``dv/tests/tone`` (steady tones 25 to
       70 Hz off TONE_FREQ on either stream, answer tones 15 Hz off with
       reversals of 155 and 205 degrees); ``test_tone_lost_period`` for
       the reference phase across lost periods. On the model
       ``test_steady_tone_off_frequency``, ``test_reversal_after_steady_tone``,
       ``test_lost_period_in_steady_tone`` and
       ``test_lost_period_at_reversal`` in ``dv/tests/model``. At the top
       level ``test_tone_steady_off_frequency`` in ``dv/tests/top_tone``
       (35 to 60 Hz off on either stream, against the model)
   * - N4
     - Receive-in carries white or 300 to 3,400 Hz noise at -48 dBm0. The
       peak-held far level stays at or above 512 in 99% of frames, so NOISE
       is updated in about one frame in a hundred and reaches about a tenth
       of the send-in level after 1 s. At -46 dBm0 it stays at zero.
       Suppressed frames then carry almost no comfort noise. A call that
       opens in far-end talk gives the same result until the far end pauses
       for about 1 s.
     - Medium
     - The estimate tracks el, the level of the cancelled frame, in every
       frame without a declared near end, with the same slow rise and fast
       fall. While the far end is active, a frame above twice the estimate
       is taken for residual echo and left out, so line noise on receive-in
       no longer stops the estimate and far-end speech does not raise it.
     - ``test_nlp_line_noise`` in ``dv/tests/nlp`` (receive-in noise at
       -48 dBm0, send-in noise at -60 dBm0, comfort noise within 2 dB after
       1 s); ``test_nlp_residual_echo`` (residual echo of far-end speech
       20 dB above the send-in noise); ``test_comfort_noise_line_noise_short``
       and ``test_comfort_noise_level`` on the model and ``test_nlp_far_end``
       at the top level in ``dv/tests/top_nlp``, with the 1 s model run
       ``test_comfort_noise_line_noise`` (slow)
   * - N5
     - Far-end talk at -10 dBm0 on a 15 dB ERL path stops and near-end
       speech at -30 dBm0 starts at once. FL falls only 4.4 dB per 128
       frames, so far stays set and the level test holds. The ERL estimate
       climbs on the undeclared speech, and the near end is declared after
       about 140 to 190 frames, after which SUP holds RELEASE frames more.
       About 170 to 220 ms of near-end speech is replaced by comfort noise,
       while interface section 6.8 states a hold of RELEASE frames (32)
       after the far end stops.
     - Medium
     - slec_nlp takes the receive-in level X from ``dtd_fst`` and keeps
       the far end active for one tail (TAIL x 8 frames) after the last
       frame with X at or above 512. The detector's reference FL still sets
       the level test. The hold then ends within one tail plus RELEASE
       frames, and interface section 6.8 states that bound.
     - ``test_nlp_far_end_hold`` in ``dv/tests/nlp`` (far-end talk followed
       by undeclared near-end speech at tails of 64 to 1,024 taps,
       suppressed frames counted against the bound); ``test_break_in_hold``
       on the model at 64 and 256 taps and ``test_nlp_far_end`` at the top
       level in ``dv/tests/top_nlp``
   * - N6
     - Every channel has FG-valid set and NEW_CALL is written to all 512
       (a trunk re-seizure). The apply pass clears FG-valid and park-valid
       of one channel per cycle with no backpressure, so 512 changes of
       ST_STATE bits 3 and 4 appear in 512 cycles. Section 9 has no
       statistics port and no rule to hold or retry them, so the value of
       those bits after the new calls is not specified.
     - Medium
     - slec_mem keeps the reported value of both bits per channel and a
       scan sends a STATE update for every channel whose flags differ, so
       no change is lost and nothing stalls.
     - ``dv/tests/mem`` (reported flags against the model);
       ``test_adapt_state_after_transfer`` in ``dv/tests/top_adapt``
   * - N7
     - Sections 8.2 and 8.4 give slec_sched one class input with
       ``cls_source``, while slec_xfer, slec_dtd and slec_tone each drive a
       class port and only slec_xfer drives ``cls_source``. slec_top holds
       wiring only, so the block cannot be connected as written. Section 1
       lists none of the three units, and section 4.8 still connects
       slec_fg to slec_egress.
     - Low
     - Three class ports on slec_sched with the source set by the port and a
       fixed priority among them. Sections 1, 4.8 and 4.12 show slec_nlp
       on the cancelled-frame stream and the frame-state chain.
     - make lint and make elab of both builds; ``dv/tests/sched``
       (updates still valid at BOUNDARY start)
   * - N8
     - One enabled channel on a new call, so FG-valid is clear. Its ingress
       beat is the last of the FRAME pass and its ``dtd_fst`` beat reaches
       slec_nlp 11 cycles later, after PROCESS can have started. slec_fg can
       offer that channel's frame a few cycles after ``seq_process_start``,
       because it skips the convolution. No section orders the snapshot
       write before the frame's read.
     - Low
     - The end of a history pass reaches the sequencer 16 cycles late, so
       PROCESS starts after the tone disabler and the detector have
       delivered their last beat (11 cycles).
     - The top-level suites, which run with the NLP on from random state.
       No test isolates the ordering.

A review of the landed block read its RTL, constraints and testbench, and the
model runs against double precision were worked through to their causes. The
findings that changed the architecture (L1 to L8) are listed below. They have
not had a second review by reviewers outside the work. L9 came later from a
top-level stress run against the block model.

.. list-table:: Findings on the landed block
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - ``rst_n`` is a synchronous input of every control flop, cut by a
       false path. At 450 MHz one net from the port cannot reach every flop
       of the block in a cycle, so release is not timed and units can leave
       reset in different cycles.
     - High
     - Every unit registers ``rst_n`` in its own reset stage, one copy per
       part of the unit, and resets its flops from the copies only. The
       block follows ``rst_n`` one cycle late (interface section 8). The
       false path stays in make synth only, and make pnr times the reset
       nets.
     - ``dv/tests/top_reset`` (every port cycle by cycle at entry and
       release, one-cycle pulses); ``test_reset_mid_traffic`` and
       ``test_first_cycle_after_reset`` in ``dv/tests/top``. make pnr
       times the reset paths of the routed tops (Stint-LEC
       Microarchitecture, section 10.6). Paths from the reset stages
       outside them are not timed, because make synth cuts them. That
       leaves the parts of slec_ingress, slec_fg, slec_bg, slec_tone and
       slec_csr outside the layout tops.
   * - L2
     - The background step uses the error of the coefficients rounded to
       Q1.15, so its Q1.23 coefficients settle only within one rounding
       step of the path. Near 48 dB the background falls 1.1 dB short of
       double precision (delay 200, seed 22).
     - Medium
     - Each lane adds a 10 by 16 product of the coefficient's rounding
       residual and a fourth lane sum, and the step takes the error of the
       full-precision model. The frame level and ``e_b`` still use the
       rounded product. Lane count, latency and cycle budgets are unchanged.
     - ``test_convergence_full_tail_background_double`` and the slow
       sweeps in ``dv/tests/adapt``; ``dv/tests/bg`` against the model
   * - L3
     - On a converged channel in far-end speech the detector's error sums
       are a few LSB, so the frame ERLE that the path-change rule compares
       swings by 30 dB from frame to frame and declares path changes that
       did not happen (18 on one channel of seed 61).
     - Medium
     - The path-change rule floors EF and EB at 32 (microarchitecture
       section 11.4).
     - ``dv/tests/model/test_detector.py``; ``test_double_talk_256_taps_short``
       in ``dv/tests/top_near/test_near_model.py``, which fails on any path
       change declared in its 3,000 frames of speech (0.1 % of 748
       intervals is less than one)
   * - L4
     - A converged channel in far-end speech has a foreground ERLE of 22 to
       43 dB and a background 20 dB better, and the path-change rule
       declares a change (179 declarations on 32 of 40 channels at 256 taps,
       in double talk and during the first convergence of new calls too). A
       change to louder echo is taken for near-end speech and declared only
       after 153 ms. The background keeps the old path after a declaration,
       so recovery inside a hangover reaches 25.4 dB at 0.5 s.
     - High
     - The rule compares ERLE smoothed over about four frames, needs the
       foreground to fall twice PATH_MARGIN below its own recent best and
       the background to lead it by twice PATH_MARGIN, evaluates only frames
       with receive-in, blocks itself for 64 frames after a declaration and
       does not take a louder echo that the background has learnt for near
       end. A declaration resets the held slot at the channel's next apply
       beat (microarchitecture sections 8.3 and 11.4 to 11.5).
     - ``dv/tests/model/test_detector.py`` (path-change and slot-reset
       cases); ``test_path_change_detection_and_recovery``,
       ``test_path_change_between_losses``, ``test_path_change_in_hangover``
       and ``test_double_talk_256_taps_short`` in
       ``dv/tests/top_near/test_near_model.py``, with the slow 256 and
       1,024-tap double-talk runs; ``test_near_path``,
       ``test_near_path_louder``, ``test_near_path_reduced``,
       ``test_near_talk_short`` and the slow
       ``test_near_path_recovery_in_hangover`` in ``dv/tests/top_near``
   * - L5
     - Near-end frames that the detector misses train its ERL estimate, so
       a syllable that rises by less than the margin per frame pulls it to
       0 dB on 11 and 17 dB paths. Near-end speech is then taken for echo,
       and after a reset in near-end speech on a 6 dB path near end is never
       declared again.
     - High
     - A frame trains the estimate one beat late, only when the foreground
       or the background cancelled it by 12 dB, and its loss is clipped at
       6.02 dB, the smallest ERL the block supports (microarchitecture
       section 11.4).
     - ``dv/tests/model/test_detector.py`` (ERL cases);
       ``test_no_near_end_in_single_talk`` in
       ``dv/tests/top_near/test_near_model.py``;
       ``test_near_reset[test_reset_while_declared]`` in
       ``dv/tests/top_near``, which needs near end declared again after a
       reset in near-end speech on a path drawn from 6 to 20 dB ERL. No
       test runs the reset on a 6 dB path itself. The ERL cases of the
       model cover the clip at 6.02 dB and the training rule.
   * - L6
     - Eight channels, four slots, channels 0 and 1 in group 0, 2 to 6 in
       group 1 and 7 in group 2, reservations 0, 2 and 1, all but channel 1
       enabled as new calls. Channels 4 to 6 lose the first quantum end. In
       the next period 0 is released, 2 is disabled and 1 enabled. At the
       second quantum end the overdue channels 4 to 6 are exempt from the
       caps and push out 0 and 1. At the third, with nothing changed, groups
       1 and 2 keep their reservations and channel 1 loses again (found from
       a scheduler probe of table states with arbitrary AGE).
     - High
     - No allocation keeps both the bound and the reservations here, so the
       conditions of the bound change instead. They reach back to the
       quantum end before the first of the two, a change of any channel's
       group counts, and a disable restarts the bound (microarchitecture
       section 8.11). The checker and the scheduler testbench follow them.
     - ``enable_change_push``, ``reserve_change_push`` and ``overdue_push``
       (RTL) and ``test_sched_spare_channel`` (model) in ``dv/tests/sched``
   * - L7
     - Four slots, group 0 reserves 2 with channels 0 to 2 enabled, and
       channels 3 to 6 are enabled in group 1 (sum 4 + 4 = 8). After the
       reception pass channel 0 is disabled and moved to group 1, and both
       writes pass the check. COMMIT applies ENABLE from the reception tag and
       GROUP from the shadow, so the scheduler sees five channels in group 1
       and a sum of 9. A GROUP_RESERVE write also reached the scheduler at
       once while ENABLE waited for the next tick.
     - Medium
     - ENABLE, GROUP and the eight reservations are taken by the reception
       pass as one sample and reach slec_sched with the apply pass of the same
       bank. GROUP_RESERVE writes wait for a pass like CH_CTRL writes
       (interface section 6.1, microarchitecture sections 4.3 and 4.4).
     - ``test_top_apply`` in ``dv/tests/top`` (writes at offsets -6 to 99
       cycles from the tick and both layouts above, scheduler state against
       the model); ``a_layout_shared`` in the slot-allocation checker;
       ``dv/tests/csr`` (apply group and ``group_reserve`` against the unit
       model)
   * - L8
     - Near-end speech that starts about 20 dB below the echo is not declared,
       because the echo still explains the send-in level, and the background
       tracks part of it, so (i) and (ii) hold. At 256 taps one such
       transfer cost 10.32 dB of ERLE (seed 63, channel 4, frame 2314), and
       speech added 60 frames into a call, two frames into the interval that
       completes D, was transferred while the foreground was still empty.
     - High
     - With NEAR_GATE set, a frame whose background ERLE falls more than
       12 dB below that of the last unspoiled interval with far-end activity
       spoils its interval (microarchitecture section 7.4). With NEAR_GATE
       clear the transfer control keeps the three conditions alone.
     - ``erle_drop_gate`` and ``random_traffic`` in ``dv/tests/xfer``;
       the slow ``test_double_talk_256_taps[True]`` and
       ``test_double_talk_1024_taps[True]`` in
       ``dv/tests/top_near/test_near_model.py``;
       ``test_near_path[test_talk_in_qualifying_interval]`` in
       ``dv/tests/top_near``
   * - L9
     - Send-out is held across two ticks, and the period that waits has a
       missing receive-in frame. The tick that loses it keeps its receive-in
       for a LOST history pass, which writes the history but raises no LATE
       or MISSING event, so ST_FRAMES reads one missing frame too few. The
       specification did not say what the periods written as silence after
       it raise.
     - Medium
     - The LOST pass raises the receive-in events of the kept period, in
       channel order ahead of the FRAME pass. The send-in stream of that
       period is discarded with its late and missing flags, because the
       sequencer refills its bank at the lost tick. Sections 5.4 and 7.5 of
       the Stint-LEC Interface Specification state both, and that a period
       written as silence raises no event.
     - ``test_lost_pass_events`` and ``test_pass_kinds_and_backpressure`` in
       ``dv/tests/ingress``; ``test_lost_period_events`` in
       ``dv/tests/model``; ``test_top_stream_lost_errors`` in
       ``dv/tests/top``

The copy path was later changed so that parks and warm loads are made by the
background engine in PROCESS and leave BOUNDARY (microarchitecture sections
6.11, 8.8 and 9.6). The change was reviewed the same way, from the
requirements and the changed plan. The findings that held (P1 and P2) are
listed below. A later review of the landed units found P3 and P4 with
top-level tests against the block model and P5 with a unit test of the
scheduler. P6 was found by reasoning about the landed RTL. P7 to P9 come from
a review of the P6 change made from the documents alone, with each finding
then checked against the RTL and the block model.

.. list-table:: Review findings for the engine park path
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A tail change clears park-valid in COMMIT, but the specification does
       not say so. A park readback made in the next PROCESS before sweep 7
       returns zero, while a model written from the specification expects
       the old tap, and so does its ST_STATE bit 4.
     - Low
     - Section 7.6 of the Stint-LEC Interface Specification states that a
       new call and a tail change clear park-valid in the COMMIT that applies
       them, and that it is set again at the end of the next PROCESS in which
       the channel holds a slot.
     - The apply resets and park readback of ``test_mem`` in
       ``dv/tests/mem``
   * - P2
     - A path change is pending on a channel that loses its slot at a
       quantum end and is granted another in the same BOUNDARY. If the
       apply beat that pulses ``bgv_clr`` for the new slot left its
       ``slot_warm`` set, sweep 0 would load the pre-change model from park.
       No scheduler test compares ``slot_warm``.
     - Low
     - The scheduler transaction model carries ``slot_warm``, set by a grant
       and cleared by the stream entry and by ``bgv_clr``, and every
       scheduler test compares it on each stream entry.
     - Every test of ``dv/tests/sched`` compares ``slot_warm`` on each
       stream entry, and ``test_sched_directed[path_change_regrant]`` runs
       the failing case
   * - P3
     - Channel 1 holds slot 1 (8 channels, 64 taps) and ENABLE is cleared.
       The slot still runs the channel in the PROCESS of the first period
       without it. Ingress writes a zero word into the history of every
       channel that is not enabled and the head advances, so that PROCESS
       adapts on a zero frame, while the block model commits no frame for
       the channel. Park tap 16 of channel 1 then reads 0xca where the model
       gives 0x65. The specification does not say which history this
       PROCESS uses.
     - Low
     - Section 6.1 of the Stint-LEC Interface Specification states that this
       PROCESS runs on a history whose newest frame is zero, and that the
       zero frame is not counted as a frame of the call. The block model
       commits that frame for every channel that is not enabled.
     - ``test_adapt_disable_while_holding`` and
       ``test_adapt_disable_early_in_call`` (history not yet full) in
       ``dv/tests/top_adapt/test_top_disable.py``
   * - P4
     - At 256 taps channel 1 has had a transfer, is disabled and has lost
       its slot. A CH_CTRL write then changes TAIL from 4 to 2 with ENABLE
       still clear. slec_csr raises ``apply_tail_change`` only for an enabled
       channel, so the COMMIT applies the new TAIL without the reset of a
       tail change, and FG-valid and park-valid stay set. ST_STATE of channel
       1 reads 0x00010018 where the model gives 0x00010000.
     - Low
     - slec_csr raises ``apply_tail_change`` whatever ENABLE is, and section
       6.1 of the Stint-LEC Interface Specification states that a tail change
       resets a disabled channel too. A disabled channel requests no slot, so
       the flag still has no effect on the scheduler unless the channel holds
       a slot, and then it resets the slot as for an enabled holder.
     - ``test_adapt_tail_change_while_disabled`` in
       ``dv/tests/top_adapt/test_top_disable.py``
   * - P5
     - slec_sched ends BOUNDARY with ``alloc_done`` once its passes have run
       and its copy commands are done, but does not wait for its statistics
       queue. With 8 urgent channels, 4 free slots and a statistics port
       that is ready in one cycle of ten, only the first of the four grant
       STATE updates has left when ``alloc_done`` pulses. Interface section
       5.2 needs every statistic of the period in place while STATUS shows
       IDLE. Releases issue no command and a CLEAR takes one cycle, so only
       the CLEAR of the last grant still covers the queue. In top-level
       probes at 8 and 16 channels the last scheduler update left 2 to 3
       cycles before IDLE, and no stale read was seen.
     - Low
     - The drain state of the allocation also waits for an empty statistics
       queue before ``alloc_done``.
     - ``test_sched_stats_before_alloc_done`` in
       ``dv/tests/sched/test_sched.py``
   * - P6
     - A path change is declared on a holder that loses its slot in the
       BOUNDARY of the same period and gets none. The next apply beat
       clears PATH_RESET but resets no slot, and park-valid stays set, so
       when the channel is granted a slot at a later quantum end, sweep 0
       warm-loads the model of the old path.
     - Medium
     - The apply beat that finds PATH_RESET set pulses ``parkv_clr`` for the
       channel whether or not it holds a slot, and slec_mem clears
       park-valid. Section 7.6 of the Stint-LEC Interface Specification
       states that a declared path change clears park-valid in the COMMIT
       after its declaration.
     - ``test_adapt_path_change_regrant_later`` in ``dv/tests/top_adapt``;
       ``test_sched_directed[path_change_regrant_later]`` in
       ``dv/tests/sched``; ``test_park_clear_after_path_change`` of
       ``test_mem`` in ``dv/tests/mem``; ``a_parkv_clear_taken`` and
       ``a_fgv_needs_parkv`` in the memory checker, also proved in the copy
       formal run
   * - P7
     - A converged channel (FG-valid set) declares a path change. The apply
       beat of the next COMMIT clears park-valid while FG-valid stays set,
       until sweep 7 of the next PROCESS, or for good if the channel lost its
       slot. The memory checker asserted that FG-valid is never set without
       park-valid, so it would fire in every path-change test, and the warm
       read relied on that rule to need no foreground fallback. No port
       carried the clear to slec_mem.
     - Medium
     - ``parkv_clr`` runs from slec_sched to slec_mem. The rule is replaced
       by two: a transfer sets FG-valid only while park-valid is set, and
       FG-valid outlives park-valid only after ``parkv_clr``, until the
       channel's next sweep 7, new call or tail change. The warm read after
       a path change then returns zero, the intended start for the new path
       (Stint-LEC Microarchitecture, sections 9.3 and 9.6).
     - ``a_fgv_set_needs_parkv`` and ``a_fgv_needs_parkv`` in the memory
       checker, bound in ``test_mem`` and in every top-level test, among
       them ``test_adapt_path_change_regrant_later``; the same rules proved
       by the copy prove task of ``make formal``
   * - P8
     - Five slot holders declare path changes in one COMMIT. The class FIFO
       of slec_dtd holds four, and slec_sched takes no update before
       PROCESS, so the fifth waits in CLASS_PENDING and is pushed at the
       channel's beat in the next COMMIT. PATH_RESET is then set and
       consumed one period later. A kept slot adapts and parks the old model
       for one more PROCESS, and a slot granted in the BOUNDARY of the
       declaring period warm-loads the old park in the next PROCESS. The
       specification placed both effects in the COMMIT after the
       declaration.
     - Low
     - No RTL change, because the kept slot and the granted slot are both
       reset at the same later apply beat. The block model already defers
       the update in the same way. Section 6.7 of the Stint-LEC Interface
       Specification places the path change in the COMMIT after the period
       in which the scheduler takes the declaration, and states which
       declarations wait and that none waits with four slots or fewer.
     - ``class_retry_next_period`` of ``test_dtd_directed`` in
       ``dv/tests/dtd``, against the model in every period;
       ``test_sched_directed[path_change_after_regrant]`` in
       ``dv/tests/sched``; ``test_class_fifo_holds_four_and_retries`` in
       ``dv/tests/model``. No top-level test reaches the case (Stint-LEC
       Known Issues, section 1.3).
   * - P9
     - The readback window around a park clear is not given exactly. Park
       reads are not held in COMMIT, so a read in the COMMIT of the clear
       returns the old element before the channel's apply beat and zero
       after it. In the next PROCESS park-valid rises once the slot has
       written the last word of sweep 7, not at the end of PROCESS. ST_STATE
       bit 4 follows the flag through the status scan of slec_mem.
     - Low
     - No RTL change. Sections 7.6 and 5.2 of the Stint-LEC Interface
       Specification state that each element read in that COMMIT returns its
       old value or zero, that park-valid is set once the slot has written
       the last element, and how far ST_STATE bits 3 and 4 can lag their
       flags. This also corrects the end-of-PROCESS wording of P1.
     - The random traffic of ``test_mem`` in ``dv/tests/mem``, which mixes
       park clears in COMMIT with park readback, and
       ``test_park_clear_after_path_change`` there; ``a_parkv_after_last_word``
       and ``a_parkv_clear_taken`` in the memory checker

The error correction of the foreground, park, history and background memories
(Stint-LEC Interface Specification, section 11) was reviewed the same way, by
a reviewer who had the requirements and the plan, with the memory sections of
the Stint-LEC Microarchitecture for the facts as built. The findings that
held (E1 to E5) are listed below.

.. list-table:: Review findings for error correction
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A registered encoder after the acceptance register delays a write to
       its macro by two cycles and a read by one. At a port distance of 15
       the background write of word k meets the read of word k+16 in the same
       bank at the macro, and at a macro distance of 15 the arbiter sees a
       read and a write of one bank in every cycle. A readback in the cycle
       after a transfer's last write reads the foreground word before it is
       written and logs a false error.
     - High
     - Every write port encodes its data before its request register, so an
       accepted write drives its macro in the next cycle as an accepted read
       does. The odd distance of the background engine holds at the port and
       at the macro.
     - The bank-rule and read-after-write assertions of the memory checker;
       ``test_ecc_review[test_readback_after_transfer_write]`` in
       ``dv/tests/top_ecc``, whose readbacks of the last foreground word
       wait behind the last write of three transfers
   * - E2
     - After reset channel 1 with a tail of 4 (16 words) is granted slot 0.
       Sweep 0 writes words 0 to 15 and sets BG-valid. A readback of slot 0
       word 20, never written since reset, decodes arbitrary bits and logs a
       false error (X at gate level).
     - Medium
     - slec_mem keeps, per slot, the word count of the tail with which
       BG-valid was set, and a read at or above it is invalid.
     - ``test_ecc_invalid`` in ``dv/tests/top_ecc``
       (``test_readback_beyond_tail`` on the 256-tap build, no count and no
       PSLVERR); the gate-level reset check
   * - E3
     - A sample of channel 3 enters the running power of slot 2 as -100.
       Bit 15 of its stored word flips 40 periods later, and 88 periods after
       that P subtracts about 1.07e9. P stays at the floor for as long as the
       slot is held, and the changed sample feeds up to 128 frames of updates
       that can be transferred.
     - Medium
     - History carries the same code, in the spare bits of its macro
       columns. An uncorrectable history word reads as zero, spoils the
       interval of the slot that reads it and forces a power sweep in its
       next frame.
     - ``test_ecc_uncorrectable[test_history_window]`` in
       ``dv/tests/top_ecc``: a flipped sign bit and then a double error in
       the window of a slot holder, with send-out, transfers and the log
       compared with the model
   * - E4
     - A two-bit injection into word 5 of foreground channel 2 changes its
       decoded word to zero. The rule that a scrub write keeps the decoded
       word fails in that IDLE, and the foreground-change invariant fails in
       every later period.
     - Medium
     - The invariant checker takes the first model or history write after
       an IDLE begins with an injection pending as the injection write,
       because slec_mem makes it ahead of every scrub visit. It asserts that
       the write hits the named word and exempts it from the rule for scrub
       writes. The invariants compare decoded words and leave out a word
       with a detected double error until it is rewritten.
     - Every uncorrectable test of ``dv/tests/top_ecc`` runs with the bound
       checkers compiled in, among them
       ``test_ecc_uncorrectable[test_foreground_converged]``
   * - E5
     - Single errors injected into foreground channel 0 word 30 and
       background slot 0 word 0 are both read 150 to 250 cycles into
       PROCESS. Which comes first depends on send-out backpressure and the
       background prefetch, which the model does not time, so one shared
       first-error capture cannot be predicted.
     - Low
     - One capture per memory, because each engine reads its memory in a
       fixed order. The specification leaves the order between a readback
       and an engine read free.
     - ``test_ecc_review[test_two_memories_backpressure]`` in
       ``dv/tests/top_ecc``, both captures compared with the model

The transfer rule (Stint-LEC Interface Specification, section 7.2, and
Stint-LEC Microarchitecture, section 8.15) was reviewed the same way before
its RTL, from the requirements and the changed plan. Its findings are listed
below.

.. list-table:: Review findings for the transfer rule
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The rule refuses the settings of the project's own runs. Every
       simulation build reset QUANTUM to 2 to 16 frames, below the smallest
       span of 16, so no channel could be enabled, and the full-load run
       enabled channels of span 16 with QUANTUM 8.
     - High
     - The builds and tests keep to the rule (QUANTUM raised or CH_XFER
       lowered before ENABLE). The refusals have unit, model and top-level
       tests.
     - ``transfer_limits``, ``transfer_random`` and ``transfer_reset`` in
       ``dv/tests/csr``; ``test_transfer_rule_quantum``,
       ``test_transfer_rule_channel_writes`` and
       ``test_transfer_rule_with_sharing_rule`` in ``dv/tests/model``; the
       three tests of ``dv/tests/top_quantum_rule``; every top-level test
       with the checker of the rule compiled in
   * - T2
     - A channel granted a free slot in mid-quantum ranks as a holder at the
       next quantum end and loses to urgent waiters with AGE 0. With 8
       channels, 4 slots and QUANTUM 64, release timing of other channels
       (BYPASS set and cleared within each quantum) keeps an echo call from
       ever holding a whole quantum, and it never transfers.
     - Medium
     - At a quantum end a holder without HELD_FULL ranks and ages as a
       waiting channel, and a grant between quantum ends keeps AGE
       (Stint-LEC Microarchitecture, sections 8.4, 8.6, 8.7 and 8.11). The
       call holds a whole quantum from one of the next two quantum ends.
     - ``test_quantum_rule[test_mid_quantum_grant]`` in
       ``dv/tests/top_quantum_rule``, which failed before the fix; the
       scheduler unit tests of section 8.14; ``a_urgent_two_quanta`` with
       partial holders counted as waiting
   * - T3
     - QUANTUM and CH_XFER written within one quantum: QUANTUM 16 to 128 and
       a channel's span 16 to 128. The running quantum keeps 16 frames, the
       new interval of 64 frames has no end in it, ACT_CUR stays clear and
       the active holder is released at the quantum end.
     - Low
     - The outcome is specified: the rule holds from the first quantum that
       starts after both writes, and in the running one a channel can lose
       its slot or miss one transfer (interface specification, section 10).
     - No test
   * - T4
     - 300 of 512 channels carry calls without echo and stay urgent, because
       L(z) < ERLE x L(e_f) holds with e_f = z. An echo call that has
       transferred once is tracking and gets no slot again, so its ERLE can
       stay near the transfer level.
     - Medium
     - None, the classes are as specified. Legs without echo need ERLE 0,
       BYPASS or a group of their own. Listed in the Stint-LEC Known Issues.
     - No test
   * - T5
     - The plan called (D + 1) x M/8 the longest holding a transfer needs.
       The worst alignment needs one frame less, every other spoiled interval
       (hangover, near-end speech, a lost period, a slot reset) needs more,
       and every holding ends at the first quantum end only when urgent
       waiters fill every general pick.
     - Low
     - The specification and the microarchitecture state the margin of one
       frame, the spoiled intervals and the condition.
     - Documents only

The fix of T2, which ranks a holder without HELD_FULL as waiting at a quantum
end (Stint-LEC Microarchitecture, sections 8.4 to 8.7, 8.11 and 8.15), was
reviewed the same way, from the requirements and the changed plan. The reviewer also ran the rules of the plan in a script of its own over
380,000 random runs of 10 to 12 quantum ends at 8 to 12 channels and found no
loss of the urgent bound or of a reservation once a quantum-end grant is
counted as serving the bound. Its findings are listed below.

.. list-table:: Review findings for holders without HELD_FULL
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - 8 new calls on 4 free slots in a period that is not a quantum end. The
       frame-boundary allocation grants channels 0 to 3 without HELD_FULL,
       and at the next quantum end they win as waiting channels. The plan
       marked every waiting winner with WIN, so read literally the grant pass
       gave each a second slot from an empty FIFO.
     - Medium
     - Only a winner that holds no slot is marked with WIN, and the levels of
       holders name HELD_FULL (section 8.6 and the level table of section
       8.4). The RTL and the model already kept the slot.
     - ``test_sched_directed[partial_winner_keeps_one_slot]`` in
       ``dv/tests/sched``
   * - W2
     - 8 channels, 4 slots, reservation 2 in one group. Channel 6 loses a
       quantum end, is granted the free slot with HELD_FULL in the same
       BOUNDARY, then loses HELD_FULL to a path change and loses the next
       quantum end with AGE 0. The bound as worded (lost while waiting,
       waiting again at the next quantum end) was broken by a legal
       sequence.
     - Medium
     - The bound and the overdue candidates exclude a channel that is granted
       a slot in the rest of the BOUNDARY of its loss, because that slot is
       held for a whole quantum (section 8.11). The checker already cleared
       a loss at a quantum-end grant.
     - ``test_sched_directed[path_change_after_quantum_grant]``, with
       ``a_urgent_two_quanta``
   * - W3
     - The known issue and finding T2 still described the starvation as
       open, and no test covered a holder without HELD_FULL at a quantum end.
     - Low
     - The known issue is closed and T2 names its fix. Tests of such holders
       that win and that lose were added.
     - The tests of T2 and the cover points ``c_partial_holder_kept`` and
       ``c_partial_holder_lost``
