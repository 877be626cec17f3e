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
   * - The quantum end in which every slot transfers is measured on a
       32-channel build, of which 8 channels carry calls
     - Interval ends are staggered by channel number modulo 8, so at 8
       channels no BOUNDARY carries more than one transfer. With four
       transfers and four grants charged, that quantum end takes 549.8
       foreground and 1,001.8 background cycles with IPNLMS
       (``test_adapt_quantum_end_ipnlms``), and 549.8 and 985.8 with NLMS
       (``test_adapt_quantum_end_nlms``), with error correction. The
       foreground figure is per channel with a call (Stint-LEC
       Microarchitecture, section 9.6).
   * - The full load at full size is measured with echo paths of 10 to 20 dB
       ERL and a tone purity of 255 on every channel
       (``test_adapt_full_load``, slow)
     - With a 6 dB path in the set, that channel was declared near end so
       often that it did not transfer within the run (section 1.2), and the
       run never reached every foreground valid. At the reset purity the
       open tone state offers of 512 channels outgrow the views that the
       block model keeps (section 1.3).
   * - With NEAR_GATE clear, the ERLE loss in double talk is 10.32 dB at 256
       taps on the model, against 3 dB
       (``test_double_talk_256_taps[False]``, slow, strict expected failure)
     - One false transfer (seed 63, channel 4, frame 2314) in 2,369
       double-talk intervals. The three conditions alone pass near-end speech
       that starts 20 dB below the echo. With NEAR_GATE set, its reset value,
       the drop rule of the transfer control stops it, and the same run gives
       2.58 dB and no false transfer.
   * - The drop rule of the transfer control also spoils intervals without
       near-end speech
     - A frame of far-end speech whose background ERLE lies 12 dB below the
       last interval can spoil its interval. A probe on the seed-63 run of
       ``test_double_talk_256_taps`` found such a frame in about 2 % of the
       speech intervals without near-end speech. Transfers are delayed, not
       lost.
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
   * - A call without an echo stays urgent (L(z) below ERLE x L(e_f) holds
       with e_f = z), so when such calls fill the slots, a call with an echo
       that has transferred once ranks as tracking and may not get a slot
       again, and its ERLE can stay near the transfer level, short of 30 dB.
     - As specified for the classes. Legs without echo should have CH_TIME
       ERLE 0, BYPASS, or a group of their own.
   * - The two-quanta urgent bound restarts after a change of GROUP_RESERVE or
       of any channel's group, and after a channel is disabled, and it then
       holds from the third quantum end after the change. The requirement
       asks for the bound under any request pattern.
     - No allocation can keep the bound across such a change under the sharing
       rule, even when every write keeps it. The Stint-LEC Microarchitecture,
       section 8.11, gives cases at 8 channels and 4 slots, one with three
       groups and only ENABLE writes
       (``test_sched_enable_change_push``).
   * - The urgent bound under the conditions of the Stint-LEC
       Microarchitecture, section 8.11, is reasoned, not proved
     - A random probe from table states with arbitrary AGE found the push of
       overdue channels that breaks the bound when the conditions look only
       at the span between the two quantum ends. The sequences found from
       reset are run as tests (``test_sched_reserve_change_push``,
       ``test_sched_enable_change_push``, ``overdue_push``). No proof or
       exhaustive search covers every sequence.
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
   * - Near-end speech at the receive-in level early in a call is declared
       only once it comes within 3 dB of the far-end reference
     - The ERL estimate holds its 6 dB start value until 128 training frames
       have passed. In ``test_near_path[test_talk_in_qualifying_interval]``
       speech added at frame 56 is declared from frame 64, and the transfer is
       stopped by the drop rule of the transfer control, not by the detector.
       Taking the smallest loss once 32 frames had trained was tried on the
       model, and it declared echo alone in 7 of 400 probe calls built like
       the ``echo_alone`` case of ``dv/tests/dtd``, so it was not adopted.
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
   * - A channel whose release update is dropped and that is disabled
       again before its next offer shows no release in ST_STATE bit 18 and
       raises no TONE event for the second disable
     - A dropped offer is made again at the channel's next beat and sends
       nothing when the state has returned (Stint-LEC Microarchitecture,
       section 13.8). With every channel released together and a release
       time of three frames, which ends one frame before a block end,
       ``test_tone_release_after_open_offer`` reaches this case. The
       interface specification states it (section 6.9).
   * - A change to an echo louder by about NEAR_MARGIN is declared near end
       until the background has learnt the new path, which delays the path
       change by up to one 32-frame near-end hold
     - The near-end test compares send-in with the echo that the ERL estimate
       explains. The specification accepts the delay.
   * - Near-end speech that the detector misses can meet the path-change
       rule, so a path change can be declared in double talk
     - The model runs give 2 path changes in 7,480 and 2 in 4,488 speech
       intervals (``test_near_model.py``, slow). The RTL runs of
       ``test_near_talk`` (slow, 3,000 double-talk frames at 256 taps)
       declared none on the present RTL, with an ERLE loss of at most 2.8 dB
       (NEAR_GATE clear) and 1.1 dB (NEAR_GATE set) and no false transfer in
       292 and 193 double-talk intervals. The rule is that of the Stint-LEC
       Interface Specification, section 6.7.
   * - Echo alone on a path of about 6 dB ERL is declared near end in up to
       5.8 % of the frames at 1,024 taps, and with NEAR_GATE set every
       declaration spoils the intervals of its hold
     - Single frames show apparent losses up to 5.7 dB below the ERL of the
       path, while the estimate is held at its 6.02 dB floor, so only
       NEAR_MARGIN separates them. ``test_no_near_end_at_lowest_erl`` misses
       the single-talk criterion of 5 % on three of its four paths (5.1 to
       5.8 %). The convergence target is still met, with at least 36.0 dB
       after 2 s in ``test_echo_alone_at_lowest_erl``. With the transfer
       settings of ``test_adapt_full_load`` (M of 64, D of 1), a declaration
       in the first frames of a call delayed the first transfer from frame 12
       to frames 44 to 76 on 9 of 100 such paths.
   * - slec_tone keeps four flags per channel in flops and its state in two RAM
       copies, and slec_dtd keeps a 267-bit state word in two RAM copies
     - Chosen for read-modify-write at one channel a cycle without bank rules.
       The area is not reviewed.

   * - A stored word of all zeros is a valid codeword, so a macro whose read
       data sticks at zero is not detected
     - The Hsiao code of the Stint-LEC Interface Specification, section 11.1,
       encodes zero data as zero check bits. Reads of invalid data are gated
       by the validity flags, and every write is encoded, so the case arises
       only from a macro fault. Inverting some check bits would detect it and
       changes the stored layout.
   * - Three or more flipped bits in one codeword can be taken for a single
       error and miscorrected
     - A limit of every SECDED code. The block model predicts such reads
       from the mask (``dv/tests/model/test_ecc.py``), and the random
       injections flip at most two bits per word.

1.3 Verification
----------------

The gaps of the testbench and the proofs are listed below.

.. list-table:: Verification
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Reason
   * - The test echo paths draw their ERL evenly from 6 to 20 dB, where the
       reference paper gives a mean of 15 dB, a deviation of 3 dB and a
       minimum of about 6 dB ("Echo Canceler with Two Echo Path Models",
       section IV)
     - The even draw puts about one path in five below 9 dB, where a normal
       draw around 15 dB puts about one in forty, so the hard low-ERL
       paths are weighted more than in the network. The measured ERLE and
       double-talk figures were all taken on this draw, and changing it would
       change every one of them.
   * - ``test_top_apply`` places its layout writes around ticks taken in IDLE
       only
     - After a held tick the reception pass can start later than edge 3, and
       the test cannot place its writes against that start. The unit test of
       slec_csr runs deferred reception passes against its own model.
   * - Only ``test_processing_writes_at_each_cycle``, ``test_top_config``
       (both in ``dv/tests/top``) and the QUANTUM tests run the block model
       with the apply timing. The other top-level tests apply the processing
       fields and read QUANTUM at the tick.
     - Those tests write configuration in the quiet part of a period, where
       both timings give the same result. The timed model does not take lost
       periods and stops when one is kept.
   * - ``test_top_config`` and ``test_top_reconfig`` make no CLR_STATS,
       NEW_CALL, QUANTUM, FRAME_CYCLES, TONE_FREQ or TONE_RELEASE write
       during traffic. ``test_top_config`` runs without send-out
       backpressure, and ``test_top_reconfig`` keeps its backpressure light
       enough that no tick is held. ``test_top_config`` completes few writes
       inside the apply pass (the model kept both outcomes twice in the
       803 writes of the CI run)
     - The timed model counts the statistics of a period at its apply pass,
       while the block counts them through PROCESS and BOUNDARY, so a
       CLR_STATS made in between cannot be predicted. The global registers
       are not channel configuration, and QUANTUM has tests of its own. A
       held tick could lose a period, which the timed model does not take.
       Writes inside the apply pass are placed by
       ``test_processing_writes_at_each_cycle``.
   * - ``test_top_config`` makes few transfers (17 in 240 periods)
     - Its tail, NEW_CALL and ENABLE writes reset the models of a channel
       about every 16 periods, and a transfer needs a whole interval in a
       slot without a reset. The slow run (``test_top_config_long``, 1,000
       periods) makes 113.
   * - The timed model takes the apply pass from ``seq_apply_start`` and
       ``apply_valid`` inside the block, and accepts either period for a
       write that completes from the edge that samples ``seq_apply_start``
       up to the edge that samples its channel's apply beat
     - The specification places the apply pass only by the cycle in which it
       reads a channel, which the ports do not show. In
       ``test_processing_writes_at_each_cycle`` 3 of 164 writes fell in that
       window, each at the edge that samples ``seq_apply_start``. All three
       wrote CH_ADAPT, no send-out frame or register read told the two
       outcomes apart, and the two model states were equal again after the
       next apply pass. The MUTE writes started at the same offsets, which
       send-out would have decided, all completed after the pass.
   * - The reservation proof covers only the first quantum end after reset
       with a fixed group layout, and the two-quanta urgent bound is not proved
     - A run from any invariant state at a BOUNDARY start was undecided at its
       check cycle (abc bmc3, 4 minutes and 6 minutes in two runs), and abc
       pdr did not converge in 7 minutes. With a free group per channel the
       reservation check did not pass cycle 96 in 3.5 minutes. The urgent
       bound's check lies about 230 cycles after reset, beyond what bmc3
       reaches, and slec_sched_free needs at least four slots, so the proof
       cannot shrink to two. A model of the rule alone, one BOUNDARY per
       cycle at 8 channels, was not decided by abc pdr in 7 minutes. A
       k-induction of the reservation check with the invariants of the
       ownership proof (smtbmc with bitwuzla, k = 12) fails in 2 minutes. Its
       trace starts inside the quantum-end grant pass with requester counts
       and latched reservations that no invariant ties to the channel table,
       and closing it needs invariants of the threshold and grant passes. Both
       properties run as concurrent assertions in simulation.
   * - ``test_sched_random`` skips its urgent-bound check at the quantum ends
       where the bound restarts
     - The bound restarts after such a change (section 1.2)
   * - ``test_top_stream`` reads neither ST_FRAMES, IRQ_STATUS nor the event
       FIFO while send-out is held. In its three seeds the periods that a
       hold covers carry no missing, late or lone malformed frame, and only
       ``test_top_stream_lost_errors`` draws every kind of frame in them.
     - The LATE and MISSING events of a held tick are pushed during the
       COMMIT that takes its period, while the block model raises them all
       when the BOUNDARY before it ends, so a read during the hold can fall
       between the two. The three seeds keep the event FIFO below its depth
       until the read after the release. The run of seed 3109 fills it, and
       the model keeps every outcome of the free event order of a COMMIT
       (Stint-LEC Verification Plan, section 5).
   * - No top-level test reaches a path-change declaration that waits for a
       later period
     - Only a build with more than four slots can make a declaration wait
       (Stint-LEC Interface Specification, section 6.7), and every top-level
       test that changes an echo path runs a build with four slots. Five
       channels that converge and declare in the same frame would need a
       wider build and a long run. The two halves are tested at unit level
       against the model: ``class_retry_next_period`` in
       ``test_dtd_directed`` passes the fifth declaration of a COMMIT in the
       next one, and ``test_sched_directed[path_change_after_regrant]``
       resets a slot granted in the BOUNDARY before the update arrives.
   * - The block model takes each tone state offer that has four others
       ahead of it in its FRAME pass as taken or dropped, independently of
       the other offers, and places the TONE event of a taken offer in its
       pass, before the statistics reports of PROCESS
     - The specification leaves open how fast csr drains the four-entry
       queue, so the model keeps one view of the event FIFO, IRQ_STATUS and
       ST_STATE per outcome until a read tells them apart (Stint-LEC
       Verification Plan, section 5). A draining rate that couples the
       outcomes of one pass would allow fewer orders, and the model accepts
       every order of the independent outcomes. The place before PROCESS is
       the model's reading of section 13.8 of the Stint-LEC
       Microarchitecture and is not checked on its own.
   * - ``test_near_talk_short`` holds 19 and 18 double-talk intervals in its
       two runs, too few to show a false-transfer rate of 0.1 %
     - The near end starts 10 to 40 frames into the far-end speech, so every
       channel carries 61 to 86 frames of double talk. The rate check takes
       at least 1,000 intervals as its base and so admits one false transfer
       per run. ``test_near_talk_short[1]`` counts one, a transfer of channel
       3 at frame 299 of its call, the first frame of its near-end speech, and
       that channel ends at its highest ERLE (38.0 dB). The slow runs of
       1,500 and 3,000 talk frames measure the rate.
   * - The invariant fault test reads the simulator's assertion lines from a
       log that Python also writes
     - It runs Python unbuffered. With buffered output a chunk could split an
       assertion line and a fault seemed not to fire.

   * - The running input power P of a slot is not compared directly after an
       error in its history window (design review finding E3)
     - P is not visible at the ports. ``test_ecc_uncorrectable`` compares its
       effects (send-out, transfers, ST_ERL, ST_ERLE and the log) with the
       block model after a single and a double error in the window, and the
       background unit test checks the power sweep of the next frame.
   * - A reset in mid-injection is checked only from the ports
     - The data of every memory is invalid after reset, so whether the
       injection write landed cannot be seen. ``test_ecc_modes`` checks BUSY
       and the log from the first cycle after reset and the traffic after it.
   * - The top-level invariant checker finds an injection write by its order,
       as the first write of the IDLE in which ``inject_valid`` is high
     - slec_mem carries no tag on the write. The rule holds because the
       injection comes ahead of every scrub visit of its IDLE (Stint-LEC
       Interface Specification, section 11.6). A change of that order needs a
       tag.
   * - The block model predicts the scrub visits of an IDLE only when the
       IDLE lasts 8 x SCRUB_WORDS + 48 cycles or more
     - The model makes every visit of an IDLE at once. A run with a stored
       error fails at a shorter IDLE, and the ECC tests raise FRAME_CYCLES to
       keep IDLE long enough, so an IDLE that ends visits early is checked
       only in the unit test of slec_mem.
   * - Mutant M40 (the history lag clamp of the injection) is waived as
       equivalent without a proof
     - slec_csr refuses a START whose history lag is outside the history, so
       the clamp never acts in the block. eqy on slec_mem_scrub alone leaves
       the lag free and cannot show it. The bound checker asserts that every
       history injection names a lag within the history
       (``a_inject_lag_in_range``).

1.4 Sign-off
------------

The sign-off runs that are missing or failed are listed below.

.. list-table:: Sign-off
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Reason
   * - slec_ingress, slec_fg, slec_bg, slec_tone and slec_csr are laid out
       only in parts, and the rest of each is timed by synthesis alone (about
       4,000 of the 54,619 cells of slec_csr at the layout size)
     - The units are past the split size of about 40,000 cells, and the rest
       can only be placed around the parts as block abstracts of the flow
       (Stint-LEC Microarchitecture, section 10.5).
   * - The reset paths of the full-size runs, of the block and of the unit
       parts timed by synthesis alone are not timed
     - make synth cuts the paths from the reset stage flops, because each
       stage copy is unbuffered before placement (Stint-LEC
       Microarchitecture, section 10.2). Only the tops that make pnr lays
       out have a buffered reset that is timed.
   * - make synth reports -2.3 ps of hold at BC on paths from a flop
       straight to a fakeram pin in slec_mem, slec_dtd and the block
       (Stint-LEC Microarchitecture, section 10.3)
     - The netlists of make synth have an ideal clock and no hold repair.
       The routed layouts of the release 1.0 slec_mem, slec_dtd and
       slec_ingress_rx close that hold with their clock trees and hold repair
       (section 10.6 of the microarchitecture). The full-size netlists are
       not laid out.
   * - slec_mem with error correction has no layout timed by make
       pnr_report
     - The first layout failed global routing. The second, resumed from its
       clock tree with the routing layers derated by 12 %, routed globally
       but left -8.1 ps of hold at BC after repair, on paths whose capture
       clock arrives up to 306 ps after the launch clock, and was stopped at
       17.0 GB, past 20 % of the first iteration of the detailed router with
       no violation so far. These are the best figures of the two attempts.
       At 56,819 cells the unit is past the split size and does not fit the
       machine whole (Stint-LEC Microarchitecture, section 10.6). The layout
       needs slec_mem split along its memories, as the other units past
       that size are split, and a clock tree that balances the read data
       registers against the decode registers.

1.5 Layout history
------------------

The layout runs that failed or were stopped before each top routed are listed
below, one row a top. The tops not listed routed in their first run.

.. list-table:: Layout history
   :header-rows: 1
   :widths: 25 75

   * - Top
     - Failed or stopped runs
   * - slec_mem
     - On the macro placer's die of 220 um, 90 % empty, the detailed router
       was ended by the out-of-memory killer at 9.0 GB, 10 % into its first
       iteration, and a repeat with three threads was stopped at 11.6 GB, 20 %
       into it. Routed on the hand-placed rows of 183 x 167 um, and laid out
       again after the park clear of a path change added its port. With
       error correction (56,819 cells on 201 x 251 um), global routing ended
       its 30 congestion iterations with five gcells over capacity. A second
       run, resumed from the clock tree with the layers derated by 12 %
       instead of 25 %, routed globally without overflow and was stopped at
       17.0 GB, past 20 % of the first iteration of the detailed router,
       when the machine ran short of memory.
   * - slec_sched
     - At 40 % utilization thousands of violations were left to the detailed
       router. At 30 %, beside three other layouts, it was stopped at 8.0 GB,
       60 % into its first iteration with 2,970 violations. Routed alone, and
       laid out again after the park clear of a path change added its port.
   * - slec_ingress_rx, slec_nlp
     - Stopped in global routing, and later taken through global routing
       only, while no two large layouts fitted in memory side by side. Each
       routed in one later run.
   * - slec_xfer, slec_fg_mac, slec_bg_step, slec_csr_stats
     - Not started while the machine held other layouts (slec_xfer was
       stopped at 40 % utilization, and slec_fg_mac reached global routing
       only). Each routed in one later run. With error correction, the first
       slec_xfer layout was stopped in detailed routing at 7,890 violations
       after the first iteration, and a second run routed.
   * - slec_csr_cfg, slec_csr_events
     - Repeated once each in their first run. The cause was not recorded.
