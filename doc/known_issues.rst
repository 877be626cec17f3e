==========================================
Stint-LEC Known Issues
==========================================

1. Open items
=============

Every target that is missed, every test kept as an expected failure and every
weakness found by a probe or by reasoning is listed here with its reason.

1.1 Targets
-----------

The missed targets and the limits of the measured figures are listed below.

.. list-table:: Targets
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Reason
   * - On its own transfer decisions the double-precision model's foreground
       differs from the bit-exact one by up to 2.0 dB at 1,024 taps (4 of 42
       paths beyond 1 dB)
     - The interval sums of the two models differ by about 1.4 % per interval,
       mostly through the integer rounding of the errors, so a transfer whose
       sums lie that close to the theta threshold moves by an interval. The
       backgrounds agree within 0.07 dB, and taken at the same transfer frames
       the foregrounds agree within 0.79 dB. Kept as an expected failure of the
       slow run.
   * - The foreground quantum-end frame takes 589.6 cycles per channel-frame
       when all its copies are charged to it, against 560
       (``test_adapt_capacity_fg_charged``, strict expected failure)
     - Eight valid foregrounds take 515.5 cycles each, and the 593 copy cycles
       of the quantum end add 74 per channel. With copy traffic spread over the
       quantum, as the architecture budgets it, the worst frame is 522.0.
   * - A quantum-end frame in which every slot runs IPNLMS is reckoned at about
       1,109 background cycles per slot-frame with its copies charged
     - An IPNLMS slot-frame is 16 cycles longer than an NLMS one. The capacity
       run uses NLMS only, so this figure is reasoned, not measured.
   * - The full load at full size was measured with every foreground still
       invalid
     - No channel reached a transfer in the three periods that the run can
       model, so slec_fg skipped its convolutions and slec_bg set the length
       of PROCESS. A quantum end with every foreground valid was not run at
       full size.
   * - ERLE loss in double talk with the detector is 10.32 dB at 256 taps on
       the model, against 3 dB (``test_double_talk_256_taps``, slow, strict
       expected failure)
     - One false transfer (seed 63, channel 4, frame 2314) in 2,369
       double-talk intervals. Near-end speech that starts 20 dB below the echo
       is not declared, and the transfer rule alone makes the same transfer.
       At 1,024 taps the loss is 0.94 dB.
   * - Near-end speech added 60 frames into a call, two frames into the
       interval that completes D, is not declared, so the interval qualifies
       (``test_near_path[test_talk_in_qualifying_interval]``, strict expected
       failure)
     - The ERL estimate still holds its 6 dB start value so early in the call.
       The RTL and the model agree.
   * - The 16-bit foreground limits ERLE to about 71 dB less the ERL at 1,024
       taps
     - Rounding a 48.2 dB background to 16 bits cost 1.03 dB on one path, so a
       path of 18 dB ERL or more that converges to about 47 dB within 2 s would
       miss the 1 dB double-precision target on the foreground memory alone.
       None of the 42 paths tested did.

1.2 Function
------------

The functional limits and the differences between the wording of the
requirements and the specification are listed below.

.. list-table:: Function
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Reason
   * - The two-quanta urgent bound restarts after a change of GROUP_RESERVE or
       of an enabled channel's group
     - No allocation can keep the bound across such a change under the sharing
       rule, even when every write keeps it. The Stint-LEC Microarchitecture,
       section 8.11, gives a case at 8 channels and 4 slots.
   * - A random scheduler probe from table states with free slots and arbitrary
       AGE, with the layout fixed, lost an urgent channel at two quantum ends
       in 1 of 10,000 scenarios at 8 channels
     - Three overdue channels of one group, exempt from the caps, pushed out
       channels of another group, which then lost again. Whether that table
       state can be reached from reset was not established.
   * - Whether APB writes that land during an apply pass can produce an applied
       configuration that mixes old and new group values, and so breaks the
       reservation rule, has not been examined
     - Found while the urgent bound was reworked
   * - QUANTUM must be at least M/8 frames
     - Activity reaches the scheduler only at interval ends, so a shorter
       quantum can let a channel fall idle
   * - The hangover counts processed frames, so lost periods do not shorten it
     - Chosen for simplicity, documented in the microarchitecture
   * - The register block takes statistics updates at one every two cycles,
       shared by six sources
     - A single-port statistics RAM cannot do one read-modify-write a cycle.
       The sources wait, and no update is lost.
   * - ST_NEAR_CLIPPED counts only suppressed frames in which near end was
       declared, and the first frame of near-end speech passes only when it is
       louder than the NLP margin
     - As specified in section 12 of the microarchitecture. The requirement's
       wording is wider.
   * - Near-end speech that starts as the far end stops, and lies below the
       far-end reference by the NLP margin, is replaced by comfort noise for
       up to one tail plus RELEASE frames (160 ms at 1,024 taps) unless the
       detector declares it
     - Echo of the last far-end frame can arrive one tail later. This bound is
       stated in section 6.8 of the interface specification.
   * - If send-in noise rises by more than 6 dB while the far end stays active
       with no pause of one tail, the noise estimate follows it only in such
       pauses (found by reasoning, not tested)
     - While the far end is active, frames above twice the estimate are taken
       for echo and left out
   * - In the first frames of a call with unconverged echo the noise estimate
       loads and tracks the echo level until it falls (found by reasoning)
     - The estimate has a time constant of 16 frames
   * - A tone released with a release time under 13 frames is disabled again
       for a few frames, and ST_STATE bit 17 flickers for tones 70 Hz or more
       off frequency
     - The in-band test spans two blocks
   * - A change to an echo louder by about NEAR_MARGIN is declared near end
       until the background has learnt the new path, which delays the path
       change by up to one 32-frame near-end hold
     - The near-end test compares send-in with the echo that the ERL estimate
       explains. The specification accepts the delay.
   * - slec_tone keeps four flags per channel in flops and its state in two RAM
       copies, and slec_dtd keeps a 267-bit state word in two RAM copies
     - Chosen for read-modify-write at one channel a cycle without bank rules.
       The area is not reviewed.

1.3 Verification
----------------

The gaps of the testbench and the proofs are listed below.

.. list-table:: Verification
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Reason
   * - After a reset at a random point on the reduced build, the model sets
       IRQ_STATUS bit 4 (malformed frame) for the spoiled send-in frame and the
       block does not (``test_reset_timing[reduced-test_entry_random_points]``,
       seed 5102, cycle 175,394, expected failure)
     - Found in the last CI run after the detector, scheduler, NLP and
       testbench changes were merged, and not yet analysed. Until it is, a
       lost malformed-frame report cannot be ruled out.
   * - In ``test_nlp_controls_case[test_reset_while_suppressing]`` no channel
       of the scenario suppresses within 160 frames, so the reset case cannot
       start (expected failure, both builds)
     - Found in the same run, not yet analysed. The suppression condition
       needs converged calls without declared near end, so the reworked
       detector or the reworked noise rule may have moved the scenario.
   * - The reservation proof covers only the first quantum end after reset
       with a fixed group layout, and the two-quanta urgent bound is not proved
     - A run from any invariant state at a BOUNDARY start was undecided at its
       check cycle (abc bmc3, 4 minutes), and abc pdr did not converge in 7
       minutes. The urgent bound's check lies about 230 cycles after reset,
       beyond what bmc3 reaches, and slec_sched_free needs at least four slots,
       so the proof cannot shrink to two. Both properties run as concurrent
       assertions in simulation.
   * - ``test_sched_random`` skips its urgent-bound check at the quantum ends
       right after a change of groups or reservations
     - The bound restarts after such a change (section 1.2)
   * - No top-level test loses a period with the tone disabler built
     - At 8 channels the egress FIFO holds a whole period of send-out, so
       held send-out cannot cause an overrun, and the 16-channel build that
       can is built without the tone disabler. The lost-period rule is tested
       on the block model and in the unit testbench of slec_tone.
   * - No scheduler test drives the path-change slot reset alone
     - It is exercised by the scheduler tests that compare against the model
       with detector class updates, and by the top-level path-change tests
   * - ``tb_xfer``'s path-change hangover case checks expected values worked by
       hand from the specification
     - That unit case does not compare against the model. The top-level
       path-change tests do.
   * - ``dv/tests/top/tb_top_errors.py`` reads EVENT and IRQ_STATUS at a fixed
       400 cycles after the tick
     - No BOUNDARY state is read there, so the check cannot race it. Every
       other check waits for the quiet part of the period.
   * - The model stops in the fifth period of a full-size run with "more than
       four tone updates in one pass are not modelled"
     - A model limit, so the full-load run covers three periods
   * - ``tb_near_talk.py`` reads the near-end statistics right after the
       final tick, before the block has processed the last period
     - The test passes only while the last talk frame is not declared near
       end. The check should wait for the quiet part of one more period, as
       the reset cases of the same folder do.
   * - ``tb_near_talk.py`` takes its double-talk loss against a run without
       near-end speech
     - That reference also counts ERLE gained through ordinary transfers. The
       model figure runs use the foreground's own highest ERLE after the
       onset instead.
   * - The invariant fault test reads the simulator's assertion lines from a
       log that Python also writes
     - It runs Python unbuffered. With buffered output a chunk could split an
       assertion line and a fault seemed not to fire.

1.4 Sign-off and CI
-------------------

The sign-off runs that are missing or failed and the CI time are listed
below.

.. list-table:: Sign-off and CI
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Reason
   * - The slec_mem layout has no routed result, so the BC hold on paths from
       a flop straight to a fakeram pin (-2.3 ps before layout in slec_mem,
       slec_dtd and the block) is shown repaired only up to global routing
     - With the macros clustered on the register clock tree (``CTS_ARGS`` in
       ``syn/config.mk``) the worst hold before repair was -92.9 ps at 1,367
       endpoints, against -231.6 ps with the flow's separate macro tree, and
       the flow's hold repair closed it with 3,864 buffers (+1.5 % area).
       After global routing, without overflow, the repair closed -46.8 ps at
       529 endpoints with 1,049 more buffers, with no setup violation. Detailed
       routing was stopped at the end of the runs.
   * - make pnr has no top routed with the present constraints
     - The machine was shared with other builds, so detailed routing of
       slec_egress took about 20 minutes per iteration and was paused in its
       second iteration (876 violations at 30 %) to give the machine to
       slec_mem. slec_xfer, slec_sched, slec_csr, slec_dtd, slec_nlp and the
       split tops were not started. The routed slec_egress figures predate
       the port-delay change.
   * - The gate-level frames test fails (``test_gate_top`` in
       ``dv/tests/gate``, slow, strict expected failure)
     - Every data bit of the four beats of the first send-out frame of
       channel 0 after the tick at cycle 8,210 is unknown (cycles 8,306 to
       8,309, seed 4401). That frame is the first one with traffic and with
       linear coding applied, so no frame was compared with the model. The
       cause is not yet analysed, and the RTL tests start from random state
       in Verilator, where an unknown cannot show. The reset check from X
       passed on the same netlist, and an idle run of three periods on it
       gave no unknown send-out bit.
   * - make synth with its default run list fails its report, and the full-size
       runs of the present RTL are incomplete
     - Most of the 16-channel, 256-tap synthesis runs were not made. On the
       present RTL every unit was synthesized and timed at full size, without
       a violation other than the known -2.3 ps macro-pin hold of slec_mem and
       slec_dtd at BC. The block assembly was stopped unfinished at the end of
       the runs.
   * - CI CPU time exceeds the aim of about 30 minutes on 8 cores and 60
       minutes on 2 cores
     - On 8 cores ``.ci/run`` took 36 min 30 s and 171.6 CPU-minutes, so 2 cores need at least 86 minutes. A top-level cycle with traffic costs about 370 us of CPU, of
       which about 100 us is the Verilator model and most of the rest the
       testbench's port monitor, which wakes at every clock edge. The cuts
       made (shorter tone and NLP runs, shared builds, the longest runs first,
       formal and mutants beside the tests) do not reach the aim. A monitor
       that sleeps through idle cycles is the next step.
