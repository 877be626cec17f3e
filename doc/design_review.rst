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
       quiet new call on the same slot); ``dv/tests/bg`` slot resets. A
       slot handed from a channel at the power floor is not yet run.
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
     - ``dv/tests/mem`` copy sequences. The top-level re-grant into a
       never-used slot is not yet run.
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
     - make synth cell counts per unit at 16 channels and 256 taps (slec_bg
       249,908 and slec_ingress 78,055 cells, both to be split); make pnr is
       not yet run
   * - R10
     - A 64-tap RTL run cannot cancel a 100 ms bulk delay.
     - Medium
     - None in the design, because a canceller only cancels within its tail.
       The 64-tap run uses paths inside 8 ms and the long delay is covered by
       the full-size model and a 1,024-tap bit-exact RTL run.
     - ``test_frozen_erle`` in ``dv/tests/top_adapt`` (64 taps, path within
       8 ms); ``test_convergence_full_tail`` in ``dv/tests/adapt`` (slow);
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
     - A park region per channel, separate from the foreground. Every
       evicted model is parked. A warm load reads park, else the foreground,
       else zeros. A new call or a tail change clears park-valid.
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
