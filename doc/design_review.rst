==========================================
Stint-LEC Design Review Findings
==========================================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan worked five further
cases (C1 to C5). Every finding that held is listed below with its severity,
the fix or the reason for none, and the test or run that covers it. A cover
marked "not yet run" names the test that the test plan requires and that does
not exist yet.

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
     - ``test_top_backpressure`` (one and two held ticks)
   * - R2
     - Slot state survives a new call, a tail change or a new owner, so the
       old input power or pending step is applied to the new model.
     - High
     - Slot reset on every grant, new call and tail change. The background
       engine zeroes the pending step and L1 norm, recomputes the power and
       uses NLMS gains in the first sweep.
     - Not yet run (top-level slot-reset test with the background engine)
   * - R3
     - Granting before releasing hangs the quantum end when every slot is
       held by losers that come later in the channel stream.
     - High
     - A release pass fills the free-slot FIFO before the grant pass.
     - Not yet run (scheduler test and progress proof)
   * - R4
     - A warm load into a slot unused since reset is discarded because
       BG-valid stays clear.
     - Medium
     - A warm load writes every tail word and sets BG-valid.
     - Not yet run (copy engine test)
   * - R5
     - Per-channel RAM state is read before it is written after reset, so one
       slot can hold two channels.
     - High
     - An initialization stream writes every control RAM with TREADY and
       PREADY low and the frame timer stopped.
     - Every top-level test starts from random state; ``test_top_reset``
       (access in the first cycle after reset and after the stream)
   * - R6
     - The transfer logic has no source of slot ownership and could copy
       another channel's model.
     - Medium
     - Grant and release events from the scheduler; an interval qualifies
       only with the slot held throughout.
     - Not yet run (transfer in the eviction frame)
   * - R7
     - Background progress is lost at every eviction, so shared channels
       never converge.
     - High
     - Evicted models are parked and warm-loaded back (extended by C1).
     - Not yet run (park and warm-load model run and top-level test)
   * - R8
     - Slots were granted only at quantum ends, so new calls wait up to a
       quantum.
     - High
     - Free slots are granted at every frame boundary without taking slots
       owed to other groups.
     - Not yet run (grant latency test, 0.5 s convergence run)
   * - R9
     - make pnr at 16 channels and 256 taps exceeds the machine.
     - High
     - Background window in RAM wrappers; layout unit by unit from one
       config and SDC.
     - Not yet run (make synth cell counts, make pnr)
   * - R10
     - A 64-tap RTL run cannot cancel a 100 ms bulk delay.
     - Medium
     - None in the design, because a canceller only cancels within its tail.
       The 64-tap run uses paths inside 8 ms and the long delay is covered by
       the full-size model and a 1,024-tap bit-exact RTL run.
     - Not yet run
   * - R11
     - Copy traffic was undercounted and left the foreground at exactly 560
       cycles per channel-frame.
     - Medium
     - Channel overlap in the foreground engine keeps overhead within
       4 cycles, and BOUNDARY is budgeted for 4,096 transfer cycles.
     - ``test_fg`` cycle count (foreground part); capacity run not yet run
   * - C1
     - After an echo-path change under full load every channel alternates
       one quantum in and one out. Its foreground is valid, so the evicted
       background is dropped and the next grant reloads the old foreground.
       No channel can reconverge.
     - High
     - A park region per channel, separate from the foreground. Every
       evicted model is parked. A warm load reads park, else the foreground,
       else zeros. A new call or a tail change clears park-valid.
     - Not yet run (park then warm load of an FG-valid channel)
   * - C2
     - IPNLMS normalized by the unweighted power multiplies the error of a
       burst under a few large taps by 1 - mu g with g up to L/32, so the
       background diverges on speech.
     - High
     - The IPNLMS step is normalized by the weighted power, formed from P and
       the sum of abs(h) x^2 accumulated in each sweep.
     - Not yet run (background engine burst test)
   * - C3
     - With reservations, ties between groups let urgent channels of an
       unreserved group wait three quanta, and a full reservation starves
       other groups.
     - High
     - Group caps while urgent channels wait, and refusal of reservation
       settings that break the bound.
     - Not yet run (scheduler adversarial group test)
   * - C4
     - A lost period that does not advance history misaligns every echo
       replica for 128 ms.
     - High
     - The lost period's receive-in is committed to history in its place, a
       silent frame for each further lost period, and every slot is reset.
     - ``test_top_backpressure`` (history readback after two held ticks)
   * - C5
     - A law change has no defined first frame: a frame of the new law can
       arrive before COMMIT applies it, and the frame already received may be
       sent out with the new law.
     - Medium
     - Reception fields are sampled at every tick before any frame of the new
       period is accepted, and each frame keeps its law through send-out.
     - ``test_top_config`` (law change with the first frame right after the
       tick)
