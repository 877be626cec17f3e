==========================================
Stint-LEC Verification Plan
==========================================

1. Method
=========

Every top-level test compares the block with the bit-exact transaction
model: send-out frame by frame, and registers and statistics over APB. Most
unit tests compare the unit with a model of its own or an independent
reference, for example the grant, release and copy sequences of the
scheduler. The exceptions are listed below. They check outcomes that the
specification states, or values worked by hand from it, and no model.

* The unit tests of slec_nlp check suppression, bypass and silence frame by
  frame, and levels and hold times against stated bounds.
* The unit tests of slec_tone check disabling times, steady tones that must
  never disable, and the order of the state and class reports.

The bound checkers in ``dv/checkers`` are compiled into every unit and
top-level RTL build except the RAM wrapper test (``test_ram_tile``) and the
gate-level runs, and carry the concurrent assertions of the block. They also
carry the cover points of this plan as named cover properties, so that each
point is counted in the same runs that check the results.

``make coverage`` merges the coverage data of every ``make test`` build except
the invariant test, which forces faults, and the mutant runs. It fails when any
of the following holds:

* RTL line or branch coverage is below 90 %,
* an exclusion in ``dv/coverage_exclusions.txt`` matches no coverage point,
* a cover property is never hit, is missing from the data or has no label,
* no cover property is declared,
* a line of the coverage data or of its lcov summary is not understood.

The hit count of a cover point is the sum over every instance of its checker
in every build. The report lists each point with its count in
``build/coverage/covers.txt``.

2. Cover points
===============

2.1 Corner cases of the requirements
------------------------------------

The corner cases named by the requirements are listed below with the
condition that each cover point counts and the tests that hit it.

=========================== ================== ========================================== ==============================================
Cover point                 Checker            Condition                                  Hit by
=========================== ================== ========================================== ==============================================
c_transfer_in_eviction      slec_sched_alloc   A release at a quantum end of a channel    ``test_sched_random`` (``dv/tests/sched``);
                                               whose transfer request was taken in the    ``test_adapt_evict`` (``dv/tests/top_adapt``)
                                               same BOUNDARY
c_law_change_holding        slec_sched_alloc   An apply beat that changes the law of a    ``test_changes_while_holding``
                                               channel holding a slot                     (``dv/tests/top_cover``); ``test_top_reduced``,
                                                                                          ``test_top_config`` (``dv/tests/top``)
c_tail_change_holding       slec_sched_alloc   An apply beat with ``apply_tail_change``   ``test_changes_while_holding``;
                                               for a channel holding a slot               ``test_sched_random``; ``test_top_config``
c_group_change_holding      slec_sched_alloc   An apply beat that changes the group of a  ``test_changes_while_holding``;
                                               channel holding a slot                     ``test_sched_random``; ``test_top_config``
c_all_urgent                slec_sched_alloc   Every channel urgent in the release pass   ``test_sched_full_size[all_urgent]`` at 512
                                               of a quantum end                           channels; ``test_sched_groups[review_groups]``
c_power_floor               slec_bg            The input power of a sample is below the   ``test_bg_modes`` (``dv/tests/bg``);
                                               channel's floor, so the floor normalizes   ``test_handover_from_floor``
                                               the step
c_clipped_send_in           slec_bg            A send-in sample at full scale (7FFF or    ``test_bg_modes``
                                               8000 hexadecimal) enters the step
c_path_change_in_hangover   slec_xfer          A frame with a declared path change while  ``test_xfer_directed`` (``dv/tests/xfer``)
                                               the channel's hangover runs
=========================== ================== ========================================== ==============================================

2.2 Scheduler classes
---------------------

A class transition is counted when a STATE update of slec_sched reports a
class that differs from the one it last reported for the channel. The six
transitions are listed below. Every one is hit by ``test_sched_random``
(``dv/tests/sched``), and the test named beside it hits it as well.

=========================== ======================= ==============================================
Cover point                 Transition              Also hit by
=========================== ======================= ==============================================
c_idle_to_tracking          idle to tracking        ``test_sched_directed[class_updates_at_boundary]``
c_idle_to_urgent            idle to urgent          ``test_sched_directed[free_slot_latency]``
c_tracking_to_urgent        tracking to urgent      ``test_sched_groups[caps_case]``
c_tracking_to_idle          tracking to idle        ``test_sched_directed[changes_while_holding]``
c_urgent_to_tracking        urgent to tracking      ``test_sched_groups[caps_case]``
c_urgent_to_idle            urgent to idle          ``test_handover_from_floor`` (``dv/tests/top_cover``)
=========================== ======================= ==============================================

2.3 Overrun and reset
---------------------

Overrun is counted at the tick that finds the previous period unfinished (one
pending tick) and at the tick that finds a tick already pending (a lost
period). A reset is counted in the first cycle in which the reset copy of the
sequencer is low, with the phase that it interrupts. The points are listed
below.

=========================== ================================================ ==============================================
Cover point                 Condition                                        Hit by
=========================== ================================================ ==============================================
c_overrun_one               ``seq_overrun``, one pending tick                ``test_seq`` (``dv/tests/seq``);
                                                                             ``test_top_reduced`` (``dv/tests/top``)
c_overrun_two               ``seq_lost``, a second tick while one is pending ``test_seq``; ``test_top_reduced``
c_reset_in_init             Reset during the initialization stream           ``test_seq``; ``test_top_reduced``
c_reset_in_idle             Reset in IDLE                                    ``test_top_reduced``;
                                                                             ``test_reset_timing[reduced-test_entry_random_points]``
c_reset_in_commit           Reset in COMMIT                                  ``test_seq``; ``test_top_reduced``
c_reset_in_process          Reset in PROCESS                                 ``test_seq``; ``test_top_reduced``
c_reset_in_boundary         Reset in BOUNDARY                                ``test_reset_timing[reduced-test_entry_random_points]``
                                                                             (``dv/tests/top_reset``)
=========================== ================================================ ==============================================

Two cases of overrun and reset are reached on purpose. In
``test_top_backlog`` (``dv/tests/top``) send-out of the 16-channel reduced
build is held at the shortest period of 2,048 cycles until 130 periods are
lost, and released 1,400 cycles after the last lost tick. The COMMIT that
then writes the kept frame and 129 silent frames for every channel lasts
about 5,170 cycles. The first tick after the release is held, the second loses a
period whose reception pass must wait for that COMMIT, and the third meets
the waiting pass and closes a period in which no frame was accepted
(Stint-LEC Interface Specification, section 5.4). The testbench takes a
tick as such when receive-in TREADY has not risen since the previous tick,
and the model then counts a lost period and writes a silent frame after the
periods that wait. Send-out, counters and events are compared in every
period after the release, and the whole history of four channels in the
four periods after that. At 8 channels the same COMMIT lasts about 4,090
cycles, so the third tick meets the pass only when the COMMIT starts within
about 20 cycles of the first tick, too close to the end of send-out for the
model to place.

The release and the frames left out of the last held period set where the
third tick falls against the waiting pass. Leaving out both frames of a
channel adds MISSING events to the FRAME pass that ends the long COMMIT and
delays the waiting pass by one or two cycles. The cases of
``test_top_backlog`` are listed below.

======================= ======= ================ =========================================
Case                    Release Left out         Third tick
======================= ======= ================ =========================================
``default``             1,400   None             550 cycles before the pass starts
``release829``          829     None             In the cycle in which the pass finishes
``release830``          830     None             In the cycle in which the pass finishes
``release829_missing1`` 829     Channel 0        On the last channel of the pass
``release828_missing2`` 828     Channels 0, 1    On the last channel of the pass
======================= ======= ================ =========================================

Three unit tests of slec_ingress (``test_ingress``, ``dv/tests/ingress``, at 8
and 16 channels) drive the sequencer inputs directly and place a tick against
one reception pass to the cycle. The testbench takes a tick as meeting the
pass when no rx_done has been seen since the previous tick, the cycle of the
tick included, and such a tick opens no period in the model of the unit.
Each placement is confirmed from rxcfg_last, rx_done and the finish and drain
signals of the unit. After each one the test checks that every pass started
ends with one rx_done, that both ports hold TREADY high from the cycle of
that rx_done, and, except in ``test_tick_while_pass_drains``, that the pass
ends within the bound of section 5.3 of the Stint-LEC Interface
Specification. ``test_tick_at_pass_end`` and ``test_tick_in_pass_mid_frame``
then offer frames on every channel, commit the open period at the next tick
and compare its history words, levels, events and read port responses with
the model. The placements are listed below.

================================ =============================================================
Test                             Tick placed
================================ =============================================================
``test_tick_at_pass_end``        One cycle before the last channel, on the last channel and in
                                 the cycle in which the pass finishes, each meeting the pass.
                                 In the cycle of rx_done and in the cycle after it, each with
                                 a pass of its own.
``test_tick_in_pass_mid_frame``  Before the pass starts and while it lists channels, with a
                                 frame begun before the previous tick still open on both
                                 streams. The frame is late only in the period of the
                                 previous tick and ends in the open period.
``test_tick_while_pass_drains``  Two cycles and one cycle before the pass finishes and in the
                                 cycle in which it finishes, with every channel listed and a
                                 dropped frame held behind stalled events. A first round
                                 without a tick measures the finish after the events are
                                 released.
================================ =============================================================

``test_reset_pulse_foreground`` (``dv/tests/top_reset``) runs a linear call
on channel 0 of the 8-channel build at 4,096 cycles per period, with
band-limited noise of 2,500 rms on receive-in and a 10 dB echo path, until
the first transfer sets FG-valid. rst_n is then sampled low at exactly one
edge, 100 cycles after the next tick (section 8 of the specification). The
registers, the statistics and the foreground are compared with a new model,
and the call, started again, is compared frame by frame up to its next
transfer and for 12 periods after it.

2.4 Design review findings
--------------------------

The findings of the Stint-LEC Design Review Findings that have a condition at
the signals of a unit are covered by the points below.

======= =========================== ================== ========================================== ==============================================
Finding Cover point                 Checker            Condition                                  Hit by
======= =========================== ================== ========================================== ==============================================
R1      c_overrun_one,              slec_sched_seq     As in section 2.3                          ``test_top_reduced`` (``dv/tests/top``)
        c_overrun_two
R2      c_handover_from_floor       slec_bg            A slot taken with ``slot_reset`` by a new  ``test_handover_from_floor``
                                                       owner while the last frames of its         (``dv/tests/top_cover``); ``test_top_reduced``
                                                       previous owner ran at the power floor
R3      c_grant_from_released       slec_sched_alloc   A quantum-end grant while the free-slot    ``test_sched_directed[release_before_grant]``
                                                       FIFO was empty at the start of the         (``dv/tests/sched``)
                                                       release pass
R4      c_warm_unused_slot          slec_mem           A warm read of a channel with FG-valid     ``test_regrant_unused_slot``
                                                       set from a slot whose BG-valid bit has     (``dv/tests/top_cover``); ``test_mem``
                                                       not been set since reset                   (``dv/tests/mem``)
R5      c_reset_in_init             slec_sched_seq     As in section 2.3                          ``test_top_reduced``
R6      c_release_mid_interval      slec_xfer          A frame of a channel whose slot was        ``test_xfer_directed``, ``test_xfer_random``
                                                       released during the running interval       (``dv/tests/xfer``)
R7      c_warm_from_park            slec_mem           A warm read of a channel with park-valid   ``test_mem``; ``test_regrant_unused_slot``
                                                       set
R8      c_frame_grant               slec_sched_alloc   A grant at a BOUNDARY that is not a        ``test_sched_directed[free_slot_latency]``
                                                       quantum end
C1      c_park_valid_foreground     slec_mem           A park write of a channel with FG-valid    ``test_mem``; ``test_handover_from_floor``
                                                       set
P6      c_warm_after_path_change    slec_mem           A warm read of a channel with FG-valid     ``test_mem``;
                                                       set and park-valid cleared by a path       ``test_adapt_path_change_regrant_later``
                                                       change                                     (``dv/tests/top_adapt``)
C3      c_caps_on                   slec_sched_alloc   The release pass of a quantum end with     ``test_sched_groups[caps_case]``
                                                       the group caps on
C4      c_overrun_two               slec_sched_seq     As in section 2.3                          ``test_top_reduced``
N1      c_done_held_by_stall        slec_nlp           ``nlp_done`` held back with frames inside  ``test_nlp`` (``dv/tests/nlp``)
                                                       and send-out stalled
N1      c_overrun_nlp_stall         slec_top           An overrun tick while ``nlp_done`` is      ``test_overrun_nlp_stall``
                                                       held back                                  (``dv/tests/top_cover``)
N2      c_near_end_gated            slec_xfer          A frame with near end declared and         ``test_xfer_directed``; ``test_top_reduced``
                                                       NEAR_GATE set
T2      c_partial_holder_kept,      slec_sched_alloc   An urgent holder without HELD_FULL that    Both by the ``test_sched_directed`` cases
        c_partial_holder_lost                          wins, or loses, the release pass of a      ``path_change_after_quantum_grant``,
                                                       quantum end                                ``mid_quantum_grant_loses_then_wins`` and
                                                                                                  ``release_timing_attack``, the kept point
                                                                                                  also by ``partial_winner_keeps_one_slot``
                                                                                                  (``dv/tests/sched``)
======= =========================== ================== ========================================== ==============================================

2.5 Detector, tone disabler and transfers
-----------------------------------------

The points below show that the detector, the tone disabler and the transfer
control reach their main outputs in the runs that check them.

=========================== ================== ========================================== ==============================================
Cover point                 Checker            Condition                                  Hit by
=========================== ================== ========================================== ==============================================
c_near_end_declared         slec_dtd           A frame with near end declared             ``test_dtd_directed`` (``dv/tests/dtd``)
c_path_change_declared      slec_dtd           A frame with a path change declared        ``test_dtd_directed``, ``test_dtd_random``
c_tone_disabled             slec_tone          A frame sent as tone-disabled              ``test_tone_detection`` (``dv/tests/tone``)
c_transfer_request          slec_xfer          A transfer request taken by slec_sched     ``test_xfer_directed``; ``test_handover_from_floor``
c_uncorrectable_held        slec_xfer          A frame of a channel holding a slot whose  ``test_xfer_directed``, ``test_xfer_random``
                                               e_b strobe carried ``bg_fst_error``
=========================== ================== ========================================== ==============================================

A channel that loses its slot in the BOUNDARY of its path change declaration
is reached on purpose by ``test_adapt_path_change_regrant_later``
(``dv/tests/top_adapt``). The test rehearses the call on a copy of the model
to find the declaring BOUNDARY, stretches the quantum to end there and starts
four new calls in that period, so that the channel is evicted and is granted
again at the next quantum end. Between the two grants ST_STATE bit 4 and
the park region are compared with the model. Send-out is compared in every
period, and the transfer count and the foreground and park regions at the
end of the run.

The drop rule of the transfer control is checked at its limits on fixed frame
levels by two cases of ``test_xfer_directed``. In ``erle_drop_boundary`` a
frame exactly 8 quarter octaves below ERLE_LAST leaves its interval
qualifying, and a later frame one step lower spoils its interval although
the frames after it recover. In ``erle_reference_new_call`` a new call on a
channel whose ERLE_LAST lies above anything the new call reaches still
qualifies in its first full interval.

3. Findings without a cover point
=================================

Some findings concern timing, area or the flow, or a rule measured over a
whole run. They are covered by the runs listed below.

======= ================================================================ =====================================================
Finding Covered by                                                       Reason for no cover point
======= ================================================================ =====================================================
R9      ``make synth`` cell counts, ``make pnr``                         Layout size
R10     ``test_long_delay`` (``dv/tests/top_adapt``), slow model runs    A limit of the tail, not an event
R11     ``test_capacity`` (``dv/tests/top_adapt``)                       A cycle budget, measured by the test
C2      ``test_bg_burst`` (``dv/tests/bg``)                              An arithmetic rule, checked against the model
C5      ``test_law_change_at_tick`` (``dv/tests/top``)                   Frame arrival against the tick, placed by the test
N3      ``test_tone_steady_off_frequency`` (``dv/tests/top_tone``)       A band of tone frequencies, swept by the test
N4      ``test_nlp_line_noise`` (``dv/tests/nlp``)                       A level after 1 s, measured by the test
N5      ``test_nlp_far_end_hold`` (``dv/tests/nlp``)                     A hold time, measured by the test
N6      ``dv/tests/mem``, ``test_adapt_state_after_transfer``            A rate of updates, checked against the model
N7      ``make lint``, ``make elab``                                     A wiring fault
N8      Every top-level test                                             An order in time inside PROCESS
L1      ``dv/tests/top_reset``, ``make pnr``                             Reset timing
L2      ``dv/tests/adapt``, ``dv/tests/bg``                              An arithmetic rule, checked against the model
L3      ``dv/tests/model/test_detector.py``                              A rule of the detector model
L6      ``dv/tests/sched`` (push and restart cases)                      A rule of the scheduler, checked against the model
L7      ``test_top_apply`` (``dv/tests/top``), ``a_layout_shared``       Write timing against the tick, placed by the test
L8      ``dv/tests/xfer``, ``dv/tests/top_near``                         A rule of the transfer control, checked against the model
P7      ``a_fgv_needs_parkv``, copy prove task                           An invariant, asserted and proved
P8      ``test_dtd_directed``, ``test_sched_directed``                   A deferred class update, checked against the model
P9      ``test_mem`` (``dv/tests/mem``)                                  A readback outcome, checked against the unit model
======= ================================================================ =====================================================

4. Configuration writes during traffic
======================================

``test_top_config`` (``dv/tests/top``) makes per-channel configuration writes
at random cycles while the eight channels of the 256-tap build carry calls.
Each call is band-limited noise at -26 to -14 dBFS through a sparse echo path
of its own. Every path fits in one block of 64 taps, so the echo lies within
every tail that the test writes. The frames of a period are coded with the
law that the reception pass gives the channel for that period.

At the start the channels use linear, A-law and mu-law in turn and are placed
in groups 0, 1 and 2 (three, three and two channels), with one slot reserved
for each of groups 0 and 1. Channel 5 is bypassed and channel 6 is muted.
Every channel starts with M = 64, D = 1, THETA, GAMMA and MU at 255, so that a
transfer can follow the first interval in which a channel holds a slot. The
transfer span of these settings is 16 frames, which is the QUANTUM of the
build, so later CH_XFER writes keep M and D.

4.1 Placement
-------------

Four writes are started in every period, as listed below. The phase spans
are measured on the sequencer's phase signal.

=========== ==================================================================
Write       Start cycle
=========== ==================================================================
Any         A cycle drawn over the whole period
PROCESS     A cycle inside PROCESS, drawn from the span of PROCESS in the
            period before
BOUNDARY    A cycle inside BOUNDARY, drawn in the same way
Tick        12 cycles before to 24 cycles after the tick that ends the period
=========== ==================================================================

Six writes in ten go to a channel that holds a slot in the model. The kinds of
writes and their weights are listed below.

========= ======================================================= ======
Kind      Write                                                   Weight
========= ======================================================= ======
law       CH_CTRL with another LAW                                6
tail      CH_CTRL with another TAIL                               4
group     CH_CTRL with another GROUP, 0 to 2                      5
hpf       CH_CTRL with HPF inverted                               2
enable    CH_CTRL with ENABLE inverted                            2
new call  CH_CMD with NEW_CALL                                    1
reserve   GROUP_RESERVE of group 0 to 2, 0 to 2 slots             2
control   CH_CTRL with BYPASS, MUTE, NLP, CNG, TONE, IPNLMS or    10
          INHIBIT inverted
adapt     CH_ADAPT: MU, A from -4 to 3, FLOOR                     3
xfer      CH_XFER: THETA and GAMMA, MSEL 0 and D 1                3
time      CH_TIME: HANG, ERLE                                     2
detect    CH_DETECT with NEAR_GATE and PATH_HANG drawn            4
nlp       CH_NLP                                                  3
tone      CH_TONE                                                 2
========= ======================================================= ======

An enable write picks a disabled channel seven times in ten where there is
one, and half of the control writes clear a BYPASS, MUTE or INHIBIT bit that
is set on any channel. Few channels therefore stay out of adaptation or out
of the send-out comparison for long.

4.2 Checks
----------

The model takes the reception fields at the sample of the reception pass,
edge 3 after the tick (Stint-LEC Interface Specification, section 6.1), and
the processing fields at the apply pass. A write that completes inside the
apply pass is kept both ways until a send-out frame or a register read
decides between the two, as in ``test_processing_writes_at_each_cycle``.
PSLVERR of every write and every send-out frame are compared. In the quiet
part of every fourth period the test also compares the following with the
model:

* IRQ_STATUS, the ``irq`` pin, STATUS, OVERRUN_COUNT, LOST_COUNT and
  RANGE_COUNT,
* the event FIFO, which is read until it is empty,
* the ten statistics registers of every channel in both blocks, with
  ST_STATE bits 3 and 4 compared as described in section 5,
* the configuration registers of every channel and GROUP_RESERVE.

Per 64 periods the run must make at least one transfer and at least four
changes each of law, tail and group to a channel that holds a slot in the
model. It must complete at least one write per four periods in each phase,
and start at least one write per two periods within the tick window. A run
that misses any of these fails.

4.3 Results
-----------

The results of the CI run and of the slow run are listed below. The CI run
was made with ``python3 -m pytest -n 1`` under ``nice -n 10`` and the coverage
counters of ``make test``, and the slow run with ``python3 -m pytest -m slow``
without them. The changes
while holding are counted by the test from the model when each write starts,
and the cover counts are read from the coverage data of the CI run.

================================= ================= ======================
Figure                            test_top_config   test_top_config_long
================================= ================= ======================
Seed                              1117              1123
Periods                           240               1,000
Writes                            803               3,307
Writes refused                    26                100
Law changes while holding         75                298
Tail changes while holding        58                224
Group changes while holding       46                219
c_law_change_holding              65                not counted
c_tail_change_holding             46                not counted
c_group_change_holding            38                not counted
c_transfer_in_eviction            0                 not counted
Transfers                         17                113
Send-out frames compared          1,708             6,821
Mismatches                        0                 0
CPU time                          89 s              194 s
================================= ================= ======================

4.4 Double talk and backpressure
--------------------------------

``test_top_reconfig`` (``dv/tests/top``) makes the same kind of writes while
every channel also carries near-end speech and send-out is drained with
backpressure. It runs on the 256-tap build, because the 64-tap build has a
single legal tail. Near-end speech is the speech-like talker at 9 dB below to
3 dB above the receive-in level, and it starts within the first 60 ms of the
run. At every tick the test draws the probability of TREADY on send-out from
1, 0.8, 0.5, 0.3 and 0.2. The channels start in groups 0 to 3 with a hangover
of 16 frames, because double talk fails condition (iii) in most intervals.

Each period starts none, one, two or three writes, with weights of 2, 2, 1
and 1. A write starts at any cycle of the period, 12 cycles before to 100
cycles after the tick that ends it, or inside PROCESS or BOUNDARY, with
weights of 5, 3, 1 and 1. The kinds are enable, law, tail, group and reserve
as in section 4.1, CH_CTRL with BYPASS, MUTE, IPNLMS, NLP, CNG or TONE
inverted, CH_DETECT with NEAR_GATE inverted, and illegal writes. An illegal
write sets LAW 3, TAIL 0 or above NT, D 0 or a reservation above NUM_SLOTS,
and it must be refused.

The checks are those of section 4.2, made in the quiet part of every second
period. There the test also writes a random IRQ_ENABLE, clears random
IRQ_STATUS bits and compares the ``irq`` pin. Per 64 periods every kind other
than the illegal one must be taken at least once and the run must make a
transfer. Per 48 periods a slot holder must see at least one change each of
law, tail and group. At least half of the periods must have backpressure, and
near-end speech must be declared in at least one frame per two periods.

The results of the three seeds, 480 periods each, are listed below. They were
run with ``python3 -m pytest`` under ``nice -n 15`` without the coverage
counters.

================================= ============= ============= =============
Figure                            Seed 3119     Seed 3121     Seed 3137
================================= ============= ============= =============
Writes                            499           514           518
Writes refused                    54            59            51
Law changes while holding         68            53            62
Tail changes while holding        51            38            38
Group changes while holding       27            30            41
Periods with backpressure         388           388           390
Near-end frames declared          1,766         1,508         1,280
Transfers                         58            38            52
Send-out frames compared          3,202         2,579         3,332
Mismatches                        0             0             0
Wall time                         102 s         91 s          110 s
================================= ============= ============= =============

5. Outcomes left open
=====================

Where the specification allows more than one outcome, the model keeps each
of them until the ports tell them apart, and a result that matches none of
them fails. The cases are listed below.

================================ ================================ ==============================================
Case                             Outcomes kept                    Tests
================================ ================================ ==============================================
A write completed between the    Read by this pass or by the      ``test_processing_writes_at_each_cycle``
start of the apply pass and its  next, as two model candidates    (``dv/tests/top``)
channel's apply beat
Events of the statistics, of the Any interleaving of the three    Every top-level test that reads EVENT
tick's LATE and MISSING and of   queues, each in its own order
the other frame events
A tone state offer with four     Taken in its pass or dropped     ``test_tone_many_disabled``,
others ahead of it in the FRAME  and made again at the next beat, ``test_tone_release_after_open_offer``,
pass                             as two views of the event FIFO,  ``test_tone_open_offer_full_fifo``
                                 IRQ_STATUS and ST_STATE          (``dv/tests/top_tone``),
                                                                  ``dv/tests/model/test_tone.py``
A tick or a register read while  The running period finished or   ``test_top_stream`` (``dv/tests/top``)
send-out is held                 not, and up to two periods
                                 finished ahead of their
                                 send-out, as model candidates
A MALFORMED or OVERFLOW event    Dropped, or entered ahead of the ``test_frame_event_meets_full_fifo_in_commit``
that meets a full event FIFO     last event of the COMMIT that    (``dv/tests/model``),
while a COMMIT pushes LATE and   was kept, as two views of the    ``test_top_stream_lost_errors``
MISSING events                   event FIFO                       (``dv/tests/top``)
Errors in two or more history    Any of them in ECC_CAPTURE of    ``test_history_capture_takes_either_engine``
words read in one PROCESS        history, until a read of the     (``dv/tests/model/test_ecc.py``)
                                 register shows one
================================ ================================ ==============================================

A taken offer raises its TONE event in its own pass, after the events of the
offers ahead of it and before the reports of PROCESS. A read of IRQ_STATUS,
EVENT_STATUS, EVENT or ST_STATE drops the views that it contradicts, and
views that have come together again are merged. Two cases are reached on
purpose. With a release time of three frames, every channel is released one
frame before the block end that disables it again, so a dropped release
leaves no offer and no TONE event for the new disable. With events left in
the FIFO until period 72, the TONE events of open offers fill it or are
dropped with EVENT_OVERFLOW in the views that took them. A run that leaves
more than 256 views undecided fails. The full-load run at 512 channels
therefore sets the tone purity of every channel to 255, because band-limited
noise at the reset purity sets TONE_PRESENT on so many channels at block ends
that the views pass that limit within five periods.

The model raises every event of a COMMIT with LATE or MISSING events at once,
at the tick or at the end of the BOUNDARY before it. From then until the
top-level testbench sees the sequencer leave COMMIT, a frame event can enter
ahead of them. A netlist without the phase signal leaves this window open
until the next tick or EVENT read. Each frame event that meets a full FIFO in
the window is also kept in a second view, in place of the last event of the
COMMIT still in the FIFO. A view that has dropped one frame event drops the
later ones too, because the FIFO is not read during the window.

ST_STATE bits 3 and 4 are reported by slec_mem from a scan of its own, which
can lag the foreground-valid and park-valid flags past the end of the period
that changed them (Stint-LEC Interface Specification, section 5.2). A read of
ST_STATE therefore compares each of the two bits with the model unless the
model changed that flag in the period being read, and leaves the bit out
otherwise. A flag changed in an earlier period has had at least the COMMIT,
PROCESS and BOUNDARY of the period read to be reported.
``test_adapt_state_after_transfer``, ``test_adapt_tail_change_while_disabled``
and the quantum-end and full-load runs of ``dv/tests/top_adapt`` set
``STATE_FG_VALID=1`` and compare bit 3 in the period of its change as well.

6. Formal proofs
================

``make formal`` runs every SymbiYosys task under ``dv/formal``, two at a time.
A task passes only when sby decides it. A task that ends undecided or runs
past 30 minutes fails, and a witness task passes only when it fails. The
tasks of the slot allocation and the copy engine, their depths, engines and
run times are listed in the Stint-LEC Microarchitecture, section 8.14
(Verification). The tasks of the error correction codec are listed in
section 8.

The copy proof is inductive because of invariants that tie the copy engine
to the accepted commands. The bound checker of slec_mem asserts them in
every simulation build against its own record of the commands, together with
the source and progress properties of the proof and the park-valid rules
that the proof states on the channel flags of slec_mem. These assertions are
listed below.

=========================== ==================================================
Assertion                   Rule
=========================== ==================================================
a_copy_work_in_boundary     The command queue, the engine and the done
                            register hold work only in BOUNDARY
a_copy_commands_in_engine   Every owed command is in the queue, the issuing
                            TRANSFER, a pipeline stage or the done register,
                            and at most seven are owed
a_copy_queue_matches        Every queue entry holds the kind, channel, slot
                            and tail of its command
a_copy_made_matches         A started CLEAR is made, and a started TRANSFER
                            only once it reaches the done register
a_copy_stages_match         The stages hold consecutive words of a TRANSFER
                            for its channel, or the last beat of a CLEAR
a_copy_written_matches      A foreground write carries the next word of the
                            oldest TRANSFER not yet written
a_copy_source_order         A TRANSFER reads the background exactly when
                            BG-valid of its slot was set at acceptance and no
                            CLEAR of that slot was owed
a_copy_progress             A write, a clear or a done follows within 8 cycles
                            while commands are owed
a_parkv_clear_taken         Park-valid of a channel is clear in the cycle
                            after its park clear
a_fgv_set_needs_parkv       A transfer sets FG-valid only for a channel with
                            park-valid set
a_fgv_needs_parkv           FG-valid without park-valid only after a park
                            clear of the channel, until its next park-valid
                            set or FG-valid clear
=========================== ==================================================

7. Input stream stress
======================

``test_top_stream`` (``dv/tests/top``) mixes the input errors of the
Stint-LEC Interface Specification, section 9, with TVALID gaps, send-out
backpressure and send-out holds on the default build at 8 channels. It runs
240 periods of 2,048 cycles for each of three seeds. Every channel carries a
call whose law and HPF setting are drawn once. INHIBIT is set on every
channel, because the block model of this test does not adapt.

7.1 Stimulus
------------

In every period each channel draws one kind of frame for each stream. The
kinds and their weights are listed below.

============ ==================================================== ======
Kind         Frames offered                                       Weight
============ ==================================================== ======
good         One well-formed frame                                40
missing      None                                                 8
late         A well-formed frame that starts 16 to 40 cycles      6
             before the tick and pauses for 60 cycles after its
             first beat, one per stream and period at most
duplicate    Two well-formed frames                               8
short        TLAST 1 to 3 beats early                             6
long         TLAST 1 to 3 beats late                              6
user change  TUSER changes before TLAST to another channel,       6
             out of range in one case in five
wrong law    The beat count of another law                        5
short, good  A short frame followed by a well-formed one          6
============ ==================================================== ======

Each stream also carries zero to two frames of 1 to 6 beats for channels 8
to 511 in every period. TVALID gaps are drawn per period and stream, with a
probability of 0, 0.1, 0.3 or 0.6 in each cycle. Send-out TREADY is high
with a probability of 1, 0.8, 0.5 or 0.25, drawn per period.

While no hold runs, one begins with a probability of 0.15 at each tick, 90 to
400 cycles into send-out, and of 0.15 in each quiet part, in IDLE. It keeps
send-out TREADY low across one to three ticks and ends 150 to 400 cycles after
the last of them, so that held ticks and lost periods follow. The depth of the
buffers between the foreground engine and the send-out port is not specified,
so the model keeps every outcome of such a tick (section 5). In the three
seeds the periods that a hold covers draw only the kinds good, duplicate and
short-then-good (weights 50, 8 and 8), so that the event FIFO, which is not
read during a hold, stays below its depth. ``test_top_stream_lost_errors``
(seed 3109) draws every kind in those periods. Its lost periods carry missing
and late frames, and after a release the event FIFO fills while a COMMIT
pushes its LATE and MISSING events.

7.2 Checks
----------

Every send-out frame is compared with the model. In the quiet part of every
period the test compares the following:

* IRQ_STATUS, the ``irq`` pin, STATUS, OVERRUN_COUNT, LOST_COUNT and
  RANGE_COUNT,
* ST_FRAMES and ST_ERRORS of every channel,
* the event FIFO, which is read until it is empty.

During a hold only STATUS, the three global counts and ST_ERRORS are read. The
LATE and MISSING events of a held tick are pushed by the COMMIT that takes its
period (Stint-LEC Interface Specification, section 7.5), and the model raises
them when the BOUNDARY before that COMMIT ends. Outside holds the test also
clears random IRQ_STATUS bits and writes IRQ_ENABLE and CLR_STATS. At the end
ST_STATE and ST_XFER_COUNT of every channel are compared. A run without a held
tick and a lost period fails.

7.3 Results
-----------

The results of the three seeds and of ``test_top_stream_lost_errors`` (seed
3109) are listed below. Each was run alone with ``python3 -m pytest`` under
``nice -n 15`` while layouts shared the machine. The kinds count draws of one
channel and stream, and the counts are those that the block and the model
agreed on at the end, with the counts cleared by CLR_STATS added back. A
channel that a short, long, user-change or wrong-law draw leaves without a
well-formed frame is also counted missing.

================================= ========= ========= ========= =========
Figure                            3101      3103      3107      3109
================================= ========= ========= ========= =========
good                              2,396     2,482     2,341     1,779
missing                           179       145       162       335
late                              107       90        104       201
duplicate                         376       395       395       335
short                             119       105       120       252
long                              110       93        129       232
user change                       137       103       117       241
wrong law                         91        80        119       214
short, good                       325       347       353       251
Out-of-range frames               354       334       367       363
Holds across 1, 2 and 3 ticks     11, 15,   12, 18,   11, 17,   8, 14,
                                  18        19        16        14
Late frames counted               100       80        89        180
Missing frames counted            618       515       636       1,126
Malformed frames counted          782       728       838       1,190
Overflow frames counted           520       501       520       564
RANGE_COUNT                       379       360       393       408
OVERRUN_COUNT                     33        37        33        28
LOST_COUNT                        19        19        17        15
Send-out frames compared          1,784     1,784     1,800     1,816
APB accesses checked              6,877     6,667     7,021     7,757
Mismatches                        0         0         0         0
Wall time                         46 s      47 s      45 s      40 s
================================= ========= ========= ========= =========

8. Error correction codec
=========================

The encoder and decoder are checked against a reference code written from
the Stint-LEC Interface Specification, section 11.1 (``ecc_ref.py`` in
``dv/tests/ecc``), and proved at one codeword. The test wrapper
``slec_ecc_tb`` places the encoder, an error mask and the decoder in series.
Every run compares the stored word, the syndrome and both flags of every
codeword with the reference, and the data of every codeword that is not
uncorrectable. The wrapper also carries the three properties of the proof as
concurrent assertions for each codeword (``a_no_error``,
``a_single_corrected`` and ``a_double_detected``). The checks are listed
below.

================================= ======= ================================== ===========
Check                             CODES   Stimulus                           Result
================================= ======= ================================== ===========
``test_reference_columns``        none    The reference against the columns  Passed
                                          that the specification writes out
``test_single_and_double_errors`` 1       82 data words (zero, all ones, 32  Passed,
                                          walking ones, 32 walking zeros     5 s
                                          and 16 random), each with no
                                          error, every one of the 39 single
                                          errors and every one of the 741
                                          pairs (64,042 codewords)
``test_every_syndrome``           1, 4,   Each of the 128 syndromes, made    Passed
                                  8, 12   by flipping check bits only, on
                                          three data words in every codeword
``test_random_errors``            1, 4,   3,000 random words with an         Passed,
                                  8, 12   independent error in each          2 s at 12
                                          codeword (none, one bit, two bits
                                          or three to six bits)
ecc prove                         1       For every data word and every pair Proved
                                          of distinct positions, no error    (k = 1,
                                          reads clean, one error at the      smtbmc
                                          first position is corrected with   bitwuzla),
                                          the data returned, and errors at   2 s
                                          both positions are uncorrectable
ecc witness                       1       A detected double error is         Reached at
                                          reachable. The task must fail.     0, under
                                                                             1 s
================================= ======= ================================== ===========

The properties are combinational, so the proof of one step covers every
input. Three or more errors can be taken for one error, and the random test
compares those outcomes with the reference too.

9. Error correction in the model
================================

The block model carries every stored error as an XOR mask of the stored bits
of its word, relative to the encoding of the data that the model holds.
Foreground and park masks are kept by channel and word, background masks by
slot and word, and history masks by channel and the COMMIT that wrote the
word. A history mask therefore ages with the lag and is dropped by the COMMIT
that reuses its place. Every write of a word with fresh check bits drops its
mask: the sweeps of a slot, sweep 7 for the park region, a transfer for the
foreground and a scrub write-back. A read of a valid word applies the outcome
of its mask, computed by the codec of ``slecmodel.ecc`` from the mask alone,
so three flipped bits of one codeword are miscorrected exactly as the decoder
does. Invalid reads are neither decoded nor counted, and the rules of the
Stint-LEC Interface Specification, sections 11.2 and 11.3, are applied per
reader.

The model runs IDLE as a step of its own. The top-level testbench calls it
when the sequencer's phase signal moves from BOUNDARY to IDLE. The step lands
a pending injection and then makes the scrub visits of SCRUB_WORDS addresses.
Because the model does not time the visits, a testbench that holds a stored
error fails any IDLE that is shorter than the bound of section 11.5 of the
interface specification plus 16 cycles, and its quiet part waits for that
bound before reading a register. A START written during IDLE lands in the
IDLE of the next period. An upset that a test writes into a RAM model between
PROCESS and the transfer copy is given to the model before the period is
processed and is applied at the start of its BOUNDARY.

The codec is checked exhaustively at one codeword (every single error
corrected, every double error detected, for five data patterns) and the
model's rules on small cases by ``dv/tests/model/test_ecc.py``.

10. Error correction at the top level
=====================================

The tests of ``dv/tests/top_ecc`` place stored errors with the injection
registers (Stint-LEC Interface Specification, section 11.6) and compare the
block with the block model, which carries every stored error as a mask of
stored bits and applies the read rules of section 11.2. Send-out is compared
frame by frame. In the quiet part of every period the tests also compare
ECC_COUNT and ECC_CAPTURE of the four memories, INJECT_CTRL, IRQ_STATUS with
bits 12 and 13, the ``irq`` pin and the frame registers of section 7.2, and
in most tests ST_STATE, ST_ERL, ST_ERLE and ST_XFER_COUNT of the channels
that carry calls. The log is read only after the scrub visits of the IDLE
can have ended (8 x SCRUB_WORDS + 32 cycles and a margin), because the model
makes every visit of an IDLE at once. For the same reason a run with a stored
error fails at any IDLE shorter than that bound, and the tests raise
FRAME_CYCLES from 2,048 to 3,072 on the 8-channel builds, where send-out
backpressure of 0.3 leaves IDLE phases of about 220 cycles.

Every test runs with the bound checkers compiled in. The calls are
band-limited noise through sparse echo paths, as in ``dv/tests/top_adapt``.
Most of them use intervals of 64 samples, D = 1, THETA 240 and GAMMA 128, so
that a foreground is valid after one interval and a test reaches its case in
few periods. Where a test needs the period in which a transfer will happen,
it plays the frames still to come on a copy of the model and places the
injection so that the period that reads the error lies in the interval of
that transfer.

One case cannot be reached through the registers, an upset of a background
word between sweep 7 and the transfer copy of the same period. The testbench
finds the stored word in the behavioural array of the RAM wrapper by its
encoding, inverts two of its bits at the falling edge of the first cycle of
BOUNDARY and gives the model the same upset for that period. The array is
made visible in ``dv/common/top_public.vlt``.

10.1 Tests
----------

The tests are listed below. All run on the default build at 8 channels and
64 taps (SMALL) unless the build column says otherwise, and all draw send-out
backpressure except where the case needs exact timing.

================================ ============= ============================================
Test                             Build         Case
================================ ============= ============================================
``test_ecc_correctable``         SMALL         One corrected error in each memory. The
                                               foreground error sits on a frozen channel
                                               and is placed so that the scrubber, at
                                               SCRUB_WORDS = 4, reaches it in the fourth
                                               IDLE, so that it is counted in every period
                                               until then and never after. The background
                                               error is counted once by its sweep, the
                                               history error until its word is rewritten
                                               and the park error by a readback.
``test_ecc_uncorrectable``       SMALL         Five cases. A foreground word with the
                                               largest tap of a converged channel, until
                                               the class rule makes the channel urgent
                                               (ST_STATE bits 1:0 compared in every period)
                                               and a transfer repairs it. A background word
                                               of an adapting slot in the interval of a
                                               transfer, which must not happen. A flipped
                                               sign bit and then a double error in history
                                               in a slot window. A park word read by the
                                               warm read of a later grant. A background
                                               word upset in the RAM model after PROCESS,
                                               whose foreground word the transfer writes
                                               as zero.
``test_ecc_invalid``             TAIL_256      Injections with FG-valid clear, beyond a
                                               tail of one block, with park-valid clear,
                                               into a free slot later granted and into
                                               history beyond the fill count, none of
                                               them ever counted. Refused injections.
                                               Readback beyond the tail of an occupied
                                               slot after reset. A tail change and a new
                                               call on channels with errors while the
                                               scrubber walks their regions.
``test_ecc_review``              SMALL         Findings E1 and E5 (section 10.4).
``test_ecc_modes``               SMALL         Reset while the scrubber visits 1,023
                                               addresses in a period of 16,384 cycles,
                                               and reset in the first cycles of the IDLE
                                               of an injection, each followed by register
                                               reads from the first cycle after reset.
                                               SCRUB_WORDS at 0, and at 1,023 in periods
                                               of 16,384 cycles.
``test_ecc_held_tick``           WIDE_REDUCED  A tick held by a send-out stall, so that
                                               BOUNDARY runs into the next COMMIT. BUSY
                                               stays set and the scrubber does not move
                                               until the next IDLE. Every one of the 16
                                               channels carries a call, because a hold
                                               stalls PROCESS only once a period of
                                               send-out outgrows the egress FIFO.
``test_ecc_random``              SMALL,        96 periods with six calls, an injection in
                                 SMALL_REDUCED six periods of ten at random memories,
                                               words and bits (now and then outside the
                                               memory), random SCRUB_WORDS, log clears,
                                               IRQ_STATUS clears, readbacks and new calls.
``test_ecc_random_long`` (slow)  SMALL,        The same over 600 periods on other seeds.
                                 SMALL_REDUCED
``test_gate_ecc_invalid`` (slow) Netlist       After reset from X, one injection per IDLE
                                               into history of the call at its fill count,
                                               a foreground word of a disabled channel, a
                                               park word without park-valid and a word of
                                               a slot never granted, while a call runs on
                                               channel 0. Each injected element reads back
                                               as zero. Every log, IRQ_STATUS bits 12 and
                                               13 and ``irq`` read zero and known in every
                                               period.
================================ ============= ============================================

``test_gate_ecc_invalid`` runs in ``dv/tests/gate`` on the generic-gate
netlist at 8 channels and 64 taps (Stint-LEC Microarchitecture, section
10.7). The netlist has no phase signal, so the testbench runs the model's
IDLE step from the quiet part, once it has waited for the bound of the scrub
visits. The cancel-path model of that testbench gives up the log after an
injection, so the test compares the log and IRQ_STATUS bits 12 and 13 with
zero, as section 11.2 of the interface specification gives for invalid data.
The APB host reads unknown bits as zero, so the testbench samples the read
data, PSLVERR and ``irq`` for X and Z itself. A word beyond the tail cannot
be placed at 64 taps, where TAIL is at most 1 and every word of a region lies
inside it, so that case stays with ``test_ecc_invalid``.

10.2 Cover points
-----------------

The cover points of the error correction sit in ``slec_ecc_cover``
(``dv/checkers/slec_ecc_cover.sv``), bound to slec_mem, whose ports carry
them. They are listed below.

=========================== ============================================== ==============================================
Cover point                 Condition                                      Hit by
=========================== ============================================== ==============================================
c_ecc_injection             ``inject_done``, an injection write has        Every test that injects
                            landed
c_ecc_corrected             ``ecc_corrected``, a corrected read logged     ``test_ecc_correctable``, ``test_ecc_random``
c_ecc_uncorrectable         ``ecc_uncorrectable``, an uncorrectable read   ``test_ecc_uncorrectable``, ``test_ecc_random``
                            logged
c_ecc_clear_after_error     An ECC_CLEAR write after an error has been     ``test_ecc_correctable``,
                            logged since reset                             ``test_ecc_review[test_two_memories_backpressure]``,
                                                                           ``test_ecc_random``
c_ecc_bg_word_zero          A background or warm read of slec_bg answered  ``test_ecc_uncorrectable[test_background_adapting]``,
                            with ``bg_coef_rd_rsp_error``                  ``test_ecc_uncorrectable[test_park_warm_read]``
c_ecc_bg_history_zero       A history read of slec_bg answered with        ``test_ecc_uncorrectable[test_history_window]``
                            ``bg_hist_rsp_error``
c_ecc_readback_error        A readback answered with ``rb_rsp_error``      ``test_ecc_uncorrectable[test_foreground_converged]``,
                                                                           ``test_ecc_random``
=========================== ============================================== ==============================================

10.3 Outcomes left open
-----------------------

The history capture of a PROCESS in which both engines read errors can hold
the first error of either engine, so the model keeps both values until a
read of ECC_CAPTURE decides between them. A readback that meets a copy
returns the element from before or after the copy. The E1 test therefore
reads around the copy outside the model and accepts either value, with
PSLVERR clear.

10.4 Design review findings
---------------------------

The findings of the review of the error correction (Stint-LEC Design Review
Findings, E1 to E5) are covered by the runs below.

======= ================================================================= ========================================
Finding Covered by                                                        Check
======= ================================================================= ========================================
E1      ``test_ecc_review[test_readback_after_transfer_write]``           RB_DATA read back to back from the first
                                                                          cycle of BOUNDARY over three transfers.
                                                                          Every read returns the element from
                                                                          before or after the copy with PSLVERR
                                                                          clear, and the log stays empty. At
                                                                          least one read must be in flight across
                                                                          the last write, seen on the RAM array.
E2      ``test_ecc_invalid`` (``test_readback_beyond_tail``)              Every background element of the slot
                                                                          read after reset, with no count
E3      ``test_ecc_uncorrectable[test_history_window]``                   Send-out, transfers and log against the
                                                                          model after a single and a double error
                                                                          in the window
E4      Every uncorrectable test                                          Bound checkers compiled in
E5      ``test_ecc_review[test_two_memories_backpressure]``               Both captures against the model, with
                                                                          send-out TREADY at 0.5 or 0.3
======= ================================================================= ========================================

10.5 Results
------------

The results on the merged RTL are listed below. The tests were run with
``python3 -m pytest`` in three processes at once without the coverage
counters, so the builds were shared with the other top-level tests and are
not counted. The CPU time is that of the simulation alone. The cover points
were counted in a separate run of the top-level tests with the counters on,
where each was hit at least 16 times by ``test_ecc_uncorrectable`` and
``test_ecc_random``.

======================================================= ==== ================================ ==== ======
Test                                                    Seed Figures                          CPU  Result
======================================================= ==== ================================ ==== ======
``test_ecc_correctable``                                8101 Foreground count by period 0,    18 s Passed
                                                             1, 18, 20, then 20 after the
                                                             scrub, 208 frames compared
``test_ecc_uncorrectable[test_foreground_converged]``   8201 Urgent for 8 periods, repaired   32 s Passed
                                                             by a transfer, 22 uncorrectable
                                                             reads
``test_ecc_uncorrectable[test_background_adapting]``    8201 No transfer at the interval end  15 s Passed
``test_ecc_uncorrectable[test_history_window]``         8201 No transfer at the interval end, 23 s Passed
                                                             transfers again 16 and 24
                                                             periods later
``test_ecc_uncorrectable[test_park_warm_read]``         8201 Granted again 4 periods after    23 s Passed
                                                             the injection, one warm read
``test_ecc_uncorrectable[test_transfer_of_upset]``      8201 Foreground word written as zero  13 s Passed
``test_ecc_invalid``                                    8301 No count in any memory           47 s Passed
``test_ecc_review[test_readback_after_transfer_write]`` 8401 One read in flight across the    14 s Passed
                                                             last write of each of three
                                                             transfers
``test_ecc_review[test_two_memories_backpressure]``     8401 Both captures compared           16 s Passed
``test_ecc_modes[test_reset_in_scrub]``                 8501 Register reads from the first    14 s Passed
                                                             cycle after reset
``test_ecc_modes[test_reset_in_injection]``             8501 Register reads from the first    14 s Passed
                                                             cycle after reset
``test_ecc_modes[test_scrub_limits]``                   8501 66 uncorrectable reads in two    16 s Passed
                                                             IDLE phases at 1,023 visits
``test_ecc_held_tick``                                  8502 BUSY set across the held tick    22 s Passed
``test_ecc_random[default]``                            8601 61 injections, 588 frames        30 s Passed
``test_ecc_random[reduced]``                            8602 59 injections, 588 frames        27 s Passed
======================================================= ==== ================================ ==== ======

The CI tests take 324 s of CPU time in all. The slow runs are listed below.

======================================================= ==== ================================ ===== ======
Test                                                    Seed Figures                          CPU   Result
======================================================= ==== ================================ ===== ======
``test_ecc_random_long[default]``                       8603 371 injections, 600 periods      138 s Passed
``test_ecc_random_long[reduced]``                       8604 352 injections, 600 periods      122 s Passed
``test_gate_ecc_invalid``                               4402 Four injections landed, history  668 s Passed
                                                             lag 1 at fill count 1, slot 3
                                                             never granted, 678 reads free of
                                                             X and Z, 8 frames compared
======================================================= ==== ================================ ===== ======

The gate-level figure is the simulation time of the test alone, on the
netlist of the merged RTL with a reset QUANTUM of 4. The run took 11 min 25 s
with the image already built. It has not been repeated with the reset
QUANTUM of 64 that the netlist shell now sets.

11. Mutants
===========

``make mutants`` runs the committed table ``dv/mutants/mutants.tsv``. Every
row is a deliberate test bug: one line of ``rtl/`` with its old text, the new
text and the test that must catch it. ``run_mutants.py`` copies ``rtl/``,
changes that one line in the copy and runs the row's test on the copy, so the
product is never changed. A row is killed when its test fails after a
successful build, and a failure by the cycle watchdog of a testbench counts as
a kill. A build error, a line that no longer matches or a wall-clock time-out
of 30 minutes is reported and fails the target. With ``JOBS=N`` the rows run
N / 2 at a time, rounded down, and each build compiles with as many jobs as
the process may use cores.

``draw_mutants.py`` draws the lines with ``shuf`` from a source seeded by
``--seed``, half of them from control lines (conditions, states, handshakes
and counters) and half from the rest. Each line takes the first operator of
the fixed list in the script that applies to it. Drawn rows are appended and
committed before they are run. A row is removed only when its fault does not
build or its line is gone, and a row whose line has only moved is pointed at
the new line number.

11.1 Draws
----------

The draws of the table are listed below. Rows M01 to M32 are the units' share
of release 1.0. Rows M33 to M44 were drawn with seed 1101 from the error
correction RTL of release 1.1. The slec_bg and slec_xfer draws of that release
took only the lines changed after release 1.0 (revision 9a4b291, option
``--since``), because both files also hold older logic.

=========== ================ ============================================ ===============================================
Rows        Unit             Lines drawn from                             Test
=========== ================ ============================================ ===============================================
M01 to M32  every unit       ``rtl/<unit>/*.v``, one to four per unit     The unit test of each unit, M30 the top-level
                                                                          tone release case
M33, M34    slec_ecc         ``slec_ecc_enc.v``, ``slec_ecc_dec.v``       ``test_ecc[1]``
M35 to M40  slec_mem         ``slec_mem_decode.v``, ``slec_mem_log.v``,   ``test_mem[8-64-False]``
                             ``slec_mem_scrub.v``
M41, M42    slec_csr         ``slec_csr_ecc.v``                           ``test_csr[8-64-8-1]``
M43         slec_bg          ``slec_bg.v``, ``slec_bg_step.v``, changed   ``test_bg_modes[1]``
                             lines
M44         slec_xfer        ``slec_xfer.v``, changed lines               ``test_xfer_directed``
=========== ================ ============================================ ===============================================

For release 1.1 rows M21, M22 and M24 were pointed at the lines to which the
memory changes moved them, and M23 at its statement as reformatted there
(``assign bg_ce = ...``, old and new text otherwise unchanged).

11.2 Results
------------

The results of the table on the release 1.1 RTL are listed below.

=========== ======== ========================================================================
Rows        Result   Note
=========== ======== ========================================================================
M01 to M44  42 of 44 Two waived as equivalent (section 11.3). The rest are killed by their
            killed   tests.
M23         killed   Waived as equivalent in release 1.0. The extra reads of background bank
                     1 are now decoded and counted in the error log, and ``test_ecc_reads``
                     finds the count of background memory too high.
M35         killed   Survived the first run. Killed by ``test_ecc_history_injection_oldest``,
                     added to the memory unit test. An injection at the oldest lag (the word
                     that the next COMMIT overwrites) follows a foreground injection, so that
                     only the new request can hold the commit offered in the first cycle after
                     IDLE. The fault lets that commit pass, and the injection then lands on
                     the new word, which the model reads clean.
M43         killed   Survived the first run. Killed by ``sweep_timing``, added to the
                     background unit test and run in ``test_bg_modes``. It checks that sweeps
                     0 to 6 of every slot start W + 44 cycles apart (NLMS) or W + 46 (IPNLMS)
                     with every port ready, as the sweep engine timing table of the
                     microarchitecture specification states. The fault starts sweeps 1 to 7
                     one cycle late.
M26         killed   Survived ``test_sched_random[21]`` after the scheduler change. Now run
                     against ``test_sched_directed[boundary_cycles]``, which finds a frame
                     boundary of 75 cycles against its limit of 70, because the fault holds
                     ``alloc_done`` until the count of commands in flight wraps to zero.
=========== ======== ========================================================================

11.3 Waivers
------------

The two waived rows are listed below. Both are equivalent in the block, and
neither can be killed by a test.

======= ======================================================================================
Row     Reason
======= ======================================================================================
M06     The last flag of the MAC sum implies its valid flag. The widened capture only
        rewrites the metadata of the same job, which is read one cycle after a capture with
        both flags set.
M40     The scrubber clamps a history lag at or beyond the history length to lag 0, and the
        fault clamps it to the largest value of the field instead. slec_csr refuses such a
        START with PSLVERR (Stint-LEC Interface Specification, section 11.6), so the clamp
        never acts in the block. The memory checker asserts the lag of every history
        injection (``a_inject_lag_in_range``) in every unit and top-level run. eqy cannot
        prove the row, because it compares ``slec_mem_scrub`` with free inputs, and there
        the partition of ``lag_in`` differs.
======= ======================================================================================

11.4 Run time
-------------

The last run of the full table is listed below. It was made on three cores
(``make mutants JOBS=3`` under ``taskset``, one row at a time) of a machine
shared with other simulation and layout jobs.

================================= ==================
Item                              Value
================================= ==================
Rows                              44
Killed                            42
Survived, waived                  2 (M06, M40)
Not killed and not waived         0
Wall time                         8 min 31 s
================================= ==================

12. Transfer rule at the top level
==================================

The tests of ``dv/tests/top_quantum_rule`` configure the block as a user
would and check the transfer rule (Stint-LEC Interface Specification,
section 7.2) at the registers and in the transfers it exists for. The first
three tests write their settings in the order given below and compare the
PSLVERR of every write with the block model. After a refusal it reads the register back,
makes the setting legal, enables the calls again and then makes writes at and
beyond the rule with the calls enabled. A write that the block takes but the
model refuses is recorded as a failure, and the model then stores it as the
block did, so that a block without the rule also fails on the missing
transfers. A probe write that the block takes is written back.

Every call is band-limited noise (300 to 3,400 Hz, 2,500 rms) on receive-in
and its echo through a sparse path of its own (12 dB ERL, 4 samples of bulk
delay, 32 samples of dispersion) with 1 rms of white noise on send-in. One
linear frame per call on each stream is offered 4 cycles after every tick.
Send-out is compared frame by frame, and the frame and event registers and
ST_STATE, ST_ERL, ST_ERLE and ST_XFER_COUNT of the calls every 4 periods.
The run ends once every call has transferred in the model, or at the bound.
A test passes when every call has transferred within the bound, and
ST_XFER_COUNT is above zero and ST_STATE bit 3 is set for every call after
the run.

The bound is QUANTUM_INIT + 6 x max(QUANTUM, H) periods, where H is the
largest transfer span of the calls. The first quantum is QUANTUM_INIT long,
because it begins before the test writes QUANTUM. With at most two calls a
slot each call then holds one whole quantum of every two, which holds the
granting interval and D whole intervals. The bound allows two whole holdings
for the background to converge from zero, carried across by the park, and a
third to transfer. It rests on that convergence, which the rule does not
give.

12.1 Tests
----------

The tests are listed below. All run on the reduced build at 8 channels, 64
taps and 4 slots (SMALL_REDUCED), with GROUP_RESERVE at zero and CH_CTRL
0x000101A1 for every call.

================================================== ============= ============================================
Test                                               Build         Case
================================================== ============= ============================================
``test_quantum_rule[test_long_interval]``          SMALL_REDUCED FRAME_CYCLES 2,048, QUANTUM 256 and CH_XFER
                                                                 0x005320E0 (MSEL 3, D 5, span 384) for
                                                                 channels 0 to 7, then their CH_CTRL, which
                                                                 must be refused. D is lowered to 3 (span
                                                                 256), which keeps the 64-frame interval,
                                                                 where a QUANTUM of 384 would lengthen the
                                                                 wait of every urgent call. Probes: QUANTUM
                                                                 255 and CH_XFER 0x005320E0 on channel 0
                                                                 (refused), QUANTUM 256 (taken).
``test_quantum_rule[test_short_quantum]``          SMALL_REDUCED QUANTUM 16 and eight calls with the reset
                                                                 CH_XFER (span 64), whose CH_CTRL must be
                                                                 refused. QUANTUM is raised to 64, because
                                                                 only MSEL 0 with D 1 would fit 16. Probes:
                                                                 QUANTUM 16 and CH_XFER 0x003220E0 (span 128)
                                                                 on channel 7 (refused), QUANTUM 64 (taken).
``test_quantum_rule[test_quantum_below_interval]`` SMALL_REDUCED QUANTUM 8 and four calls on the four slots
                                                                 with the reset CH_XFER, whose CH_CTRL must
                                                                 be refused. QUANTUM is raised to 64, because
                                                                 no CH_XFER has a span of 8. Probes: QUANTUM
                                                                 8 and CH_XFER 0x004120E0 (span 80) on
                                                                 channel 3 (refused), QUANTUM 64 (taken).
``test_quantum_rule[test_mid_quantum_grant]``      SMALL_REDUCED QUANTUM 64, an echo call on channel 7 and
                                                                 seven calls without echo, with BYPASS
                                                                 timed so that channel 7 is granted its
                                                                 slot between quantum ends (section 12.2).
``test_release_stress``                            SMALL_REDUCED In ``dv/tests/top_release_stress``, seeds
                                                                 9201 to 9203, QUANTUM 16, 640 periods. Two
                                                                 or three echo calls (6 to 20 dB ERL, THETA
                                                                 and GAMMA 255, MSEL 0, D 1, HANG 0,
                                                                 NEAR_GATE clear), each restarted with
                                                                 NEW_CALL after its transfer, among calls
                                                                 without echo, which stay urgent. BYPASS or
                                                                 INHIBIT is set and cleared on the calls
                                                                 without echo at random, most often in the
                                                                 IDLE after a quantum end and in the last
                                                                 two before one. Every call must transfer
                                                                 within 16 BOUNDARY phases after its third
                                                                 quantum end, and an echo call must reach a
                                                                 quantum end on a slot granted in
                                                                 mid-quantum.
================================================== ============= ============================================

12.2 Grants between quantum ends
--------------------------------

``test_mid_quantum_grant`` makes the case of the Stint-LEC
Microarchitecture, section 8.15, in which an urgent call is granted its slot
between quantum ends, and repeats it in every quantum. Channel 7 carries an
echo call as above. Channels 0 to 6 carry the same kind of far end with 1 rms
of white noise alone on send-in, so they never transfer and stay urgent. The
positions below count the BOUNDARY phases of a quantum from 0, so that the
quantum ends at position 63 and the interval ends of channel 7 fall at
positions 9, 25, 41 and 57. A slot granted at position 10 therefore holds two
whole intervals before the quantum ends, one fewer than D. The eight calls are
enabled in the IDLE before position 9 of the first quantum, and the writes of
CH_CTRL that follow set or clear BYPASS as listed below.

========================== ======================================================
IDLE                       BYPASS writes
========================== ======================================================
Before position 10, first  Set on channels 0 to 6, so that channel 7 takes a slot
quantum                    alone
After a quantum end        Set on three of channels 0 to 6 that lost the quantum
                           end, those that held a slot before it first
Before position 10, later  Set on the lowest of channels 0 to 6 that holds a slot.
quanta                     Its slot goes to channel 7 when channel 7 waits.
Before position 44         Cleared on every bypassed channel, so that four urgent
                           calls wait for the quantum end
========================== ======================================================

The channels are chosen from the model, after ST_STATE of every channel has
been compared with the block in the same IDLE. With every slot busy the IDLE
lasts about 300 cycles, so the frame and event registers and ST_STATE,
ST_ERL, ST_ERLE and ST_XFER_COUNT of the eight channels are compared only
before positions 4, 12, 20, 28, 36 and 52, where no other step of the test
follows within four periods. A test step that misses its IDLE or meets the next tick is recorded
as a failure. The run ends once channel 7 has transferred in the model, or at
the bound of 448 periods. The test passes when channel 7 has transferred,
ST_XFER_COUNT is above zero and ST_STATE bit 3 is set, and the model shows at
least two grants to channel 7 between quantum ends and two quantum ends that
channel 7 met holding such a slot with four urgent calls waiting.

12.3 Results
------------

The results on the RTL with the rule are listed below. The tests were run
with ``python3 -m pytest -n 2`` without the coverage counters. The build is
shared by the four tests and is not counted. The CPU time is that of the
simulation alone. The periods of the first transfers count from the first
period with traffic.

================================================== ==== ================================== ==== ======
Test                                               Seed Figures                            CPU  Result
================================================== ==== ================================== ==== ======
``test_quantum_rule[test_long_interval]``          9101 10 writes refused. First transfers 56 s Passed
                                                        in periods 252 to 255 (channels 0
                                                        to 3) and 568 to 571 (4 to 7),
                                                        bound 1,600, 4,624 frames compared
``test_quantum_rule[test_short_quantum]``          9102 10 writes refused. First transfers 25 s Passed
                                                        in periods 76 to 79 (channels 0 to
                                                        3), 202, 203, 216 and 217 (4 to
                                                        7), bound 448, 1,816 frames
                                                        compared
``test_quantum_rule[test_quantum_below_interval]`` 9103 6 writes refused. First transfers  12 s Passed
                                                        in periods 61 to 79, bound 448,
                                                        336 frames compared
``test_quantum_rule[test_mid_quantum_grant]``      9104 Channel 7 granted its slot at      16 s Passed
                                                        position 10 of the first two
                                                        quanta, wins the second quantum
                                                        end and transfers in period 128,
                                                        1,040 frames compared
================================================== ==== ================================== ==== ======

Against the scheduler RTL and model of the earlier ranking, in which a holder
with HELD_FULL clear ranked as a holder at a quantum end,
``test_mid_quantum_grant`` fails on its transfer check. Channel 7 met seven
quantum ends holding a slot granted at position 10, lost every one of them and
did not transfer within the 448 periods, while every frame and register read
matched the model. Against that RTL with the current model the test fails at
the first quantum end, where ST_STATE of channel 0 differs.
