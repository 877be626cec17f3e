==========================================
Stint-LEC Interface Specification
==========================================

1. Function
===========

Stint-LEC is a network line echo canceller for ``NUM_CHANNELS`` voice channels
(512 in the default build). Each channel has an echo tail of up to
``NUM_TAPS`` taps (1,024 taps or 128 ms at 8 kHz). Receive-in (the far-end
signal, x) and send-in (the near-end signal with echo, z) arrive as 8-sample
frames, one frame per channel per stream per millisecond. The block subtracts a
replica of the echo from send-in and returns send-out (e) frames in channel
order.

Every channel has a foreground model that forms the replica and a background
model that adapts. Background models run in ``NUM_SLOTS`` adaptation slots
(256 in the default build) that are lent to channels by a scheduler. A
background model is copied into its channel's foreground only after the three
level conditions of Ochiai, Araseki and Ogihara ("Echo Canceler with Two Echo
Path Models", IEEE Trans. Commun., June 1977, section II.A) have held for D
consecutive intervals.

The block has one clock and one synchronous active-low reset. All timing is
given in cycles of that clock. The frame period is ``FRAME_CYCLES`` cycles
(450,000 at 450 MHz, programmable).

2. Build parameters
===================

The parameters of the top level are listed below.

============== ======== ====================================================
Parameter      Default  Meaning
============== ======== ====================================================
NUM_CHANNELS   512      Channels, a power of two from 8 to 512
NUM_TAPS       1024     Maximum tail in taps, a multiple of 64 up to 1,024
NUM_SLOTS      256      Adaptation slots, NUM_CHANNELS / 2
NUM_GROUPS     8        Channel groups
TONE_EN        1        Tone disabler built
CNG_EN         1        Comfort noise built
IPNLMS_EN      1        Proportionate update built
FRAME_INIT     450000   Reset value of FRAME_CYCLES
QUANTUM_INIT   256      Reset value of QUANTUM
============== ======== ====================================================

FRAME_INIT and QUANTUM_INIT exist so that simulation can run short periods
from the first tick. A product build keeps the defaults.

A build without an option keeps the option's register fields. They read back
as written and have no effect.

3. Ports
========

All ports are synchronous to ``clk``. The ports are listed below.

=================== ====== ==== =========================================
Port                Width  Dir  Description
=================== ====== ==== =========================================
clk                 1      in   Clock
rst_n               1      in   Synchronous reset, active low
s_axis_rin_tdata    32     in   Receive-in data
s_axis_rin_tuser    9      in   Receive-in channel number
s_axis_rin_tlast    1      in   Receive-in last beat of a frame
s_axis_rin_tvalid   1      in   Receive-in valid
s_axis_rin_tready   1      out  Receive-in ready
s_axis_sin_tdata    32     in   Send-in data
s_axis_sin_tuser    9      in   Send-in channel number
s_axis_sin_tlast    1      in   Send-in last beat of a frame
s_axis_sin_tvalid   1      in   Send-in valid
s_axis_sin_tready   1      out  Send-in ready
m_axis_sout_tdata   32     out  Send-out data
m_axis_sout_tuser   9      out  Send-out channel number
m_axis_sout_tlast   1      out  Send-out last beat of a frame
m_axis_sout_tvalid  1      out  Send-out valid
m_axis_sout_tready  1      in   Send-out ready
s_apb_paddr         18     in   APB address (byte address)
s_apb_psel          1      in   APB select
s_apb_penable       1      in   APB enable
s_apb_pwrite        1      in   APB write
s_apb_pwdata        32     in   APB write data
s_apb_pstrb         4      in   APB write strobes
s_apb_pprot         3      in   APB protection (ignored)
s_apb_pready        1      out  APB ready
s_apb_prdata        32     out  APB read data
s_apb_pslverr       1      out  APB error
irq                 1      out  Interrupt, level, active high
frame_tick          1      out  One-cycle pulse at the start of each period
=================== ====== ==== =========================================

4. Frame format
===============

4.1 Beats
---------

A frame is eight consecutive samples of one channel. It is carried as a burst
of beats with TUSER equal to the channel number on every beat and TLAST on the
last beat. Samples are packed with the oldest sample in the least significant
bits. The beat count depends on the channel's law as listed below.

========== ===== ================ =========================================
Law        Beats Sample width     Beat k holds
========== ===== ================ =========================================
Linear     4     16 bit, signed   samples 2k (bits 15:0), 2k+1 (bits 31:16)
A-law      2     8 bit code       samples 4k to 4k+3, sample 4k in bits 7:0
mu-law     2     8 bit code       samples 4k to 4k+3, sample 4k in bits 7:0
========== ===== ================ =========================================

Send-out uses the same format, with the law that the frame was received with
(section 6.5). TKEEP and TSTRB are not used. The three streams carry no
interleaving of frames: a TUSER change before TLAST is an error (section 9).

4.2 Codec
---------

G.711 codes are expanded to 16-bit linear samples and compressed from them
exactly as in the ITU-T G.191 software tools. A-law output spans -32,256 to
32,256 (the 13-bit values scaled by 8). mu-law output spans -32,124 to 32,124
(the 14-bit values scaled by 4). In the pseudo-code below ``>>`` is an
arithmetic shift, ``~`` the bitwise complement of a 16-bit value, and x a
16-bit signed sample.

A-law expansion of code c::

    ix   = c ^ 0x55
    exp  = (ix & 0x7F) >> 4
    mant = ix & 0x0F
    if exp > 0: mant = mant + 16
    mant = (mant << 4) + 8
    if exp > 1: mant = mant << (exp - 1)
    x    = mant if ix > 127 else -mant

A-law compression of x::

    ix = (~x) >> 4 if x < 0 else x >> 4
    if ix > 15:
        exp = 1
        while ix > 31: ix = ix >> 1; exp = exp + 1
        ix = ix - 16 + (exp << 4)
    if x >= 0: ix = ix | 0x80
    c  = ix ^ 0x55

mu-law expansion of code c::

    sign = -1 if c < 0x80 else 1
    m    = (~c) & 0xFF
    exp  = (m >> 4) & 7
    mant = m & 0x0F
    step = 4 << (exp + 1)
    x    = sign * ((0x80 << exp) + step * mant + step / 2 - 132)

mu-law compression of x::

    a = ((~x) >> 2) + 33 if x < 0 else (x >> 2) + 33
    if a > 0x1FFF: a = 0x1FFF
    seg = 1; i = a >> 6
    while i != 0: seg = seg + 1; i = i >> 1
    c = ((8 - seg) << 4) | (15 - ((a >> seg) & 0x0F))
    if x >= 0: c = c | 0x80

Silence is the code of a zero sample: 0xD5 for A-law and 0xFF for mu-law.

5. Frame timing
===============

5.1 Periods
-----------

An internal frame timer divides time into periods of ``FRAME_CYCLES`` cycles.
``frame_tick`` pulses in the first cycle of each period. The first tick after
reset is issued in the cycle after the initialization stream ends (section 8).
A write to FRAME_CYCLES takes effect when the running period ends.

A frame belongs to the period in which its last beat (TLAST) is accepted. Every
frame of period p is processed in period p+1, and its send-out frame leaves in
period p+1. Send-out frames leave in ascending channel order, one frame for
every channel that was enabled when its period began (section 6.1), whether or
not its input frames arrived.

5.2 Phases
----------

Each period runs four phases in order: COMMIT, PROCESS, BOUNDARY and IDLE. A
tick that arrives in IDLE is taken at once and starts COMMIT. COMMIT applies
configuration and writes the receive-in frames of the previous period into the
echo history. PROCESS forms the replica and send-out for every enabled channel
and adapts every occupied slot. BOUNDARY evaluates the transfer conditions,
copies models and reassigns slots. The phase can be read in STATUS.

Statistics, interrupt status, events and the model memories are changed by
the work of a period until BOUNDARY ends. In IDLE only the frame events of
section 9, the patrol scrubber and error injection (sections 11.5 and 11.6)
change them. Registers read while STATUS shows
IDLE therefore hold the results of the period, and a read made earlier in the
period can return the results of the previous one. The exception is the
foreground-valid and park-valid bits of ST_STATE (section 7.4), which the
memory reports from a scan of its own and can change later. The scan visits
one channel per cycle and waits while its report is held back, so a bit can
lag its flag by NUM_CHANNELS cycles or more, and a clear and a set of one
flag that fall between two visits of the channel are not reported.

5.3 Latency and acceptance
--------------------------

Both slave ports hold TREADY low from each tick until the reception pass of
that tick has visited every channel and the frames that ended before the tick
have been filtered (NUM_CHANNELS + 8 cycles or 40 cycles, whichever is more).
After a held or lost tick the pass can start later, while a COMMIT
configuration pass runs or while COMMIT still writes the receive-in bank that
the pass needs. At all other times each slave port accepts one beat per cycle,
except that TREADY can fall for up to 16 cycles after the beat that ends a
frame (its TLAST beat, or the first beat with another TUSER) while the frame
is filtered.

Both limits are longer while csr holds back frame events. It takes the LATE
and MISSING events of a history pass of COMMIT ahead of frame events, so a
frame that ends during such a pass, or whose event still waits when the pass
starts, can keep TREADY low until 16 cycles after the pass ends. A FRAME pass
lasts NUM_CHANNELS + 5 cycles, or up to 2 x NUM_CHANNELS + 5 with LATE or
MISSING events on every channel, and ends 17 cycles before PROCESS begins.
Each APB access to ST_FRAMES or ST_ERRORS and each CLR_STATS write holds frame
events for up to four more cycles.

Send-out of period p+1 starts after COMMIT. COMMIT runs the reception pass,
the apply pass and the FRAME history pass in turn, each of NUM_CHANNELS
cycles, so for a tick taken in IDLE with no lost period to write, PROCESS
begins 3 x NUM_CHANNELS + 36 cycles after the tick (1,572 at 512 channels).
The wait for csr described above makes it up to NUM_CHANNELS cycles later
(2,084 at 512 channels), and APB accesses to the frame counts later still.
After a held tick COMMIT starts when BOUNDARY ends and takes no longer than
this. A COMMIT that writes lost periods runs their passes first (section 5.4)
and takes longer. PROCESS ends once the NLP has passed on the last frame of
the period, and the send-out path holds up to four frames beyond it, so with
send-out ready the last beats of period p+1 can leave in the first 20 cycles
of BOUNDARY.

5.4 Overrun
-----------

When a tick arrives before the previous period has finished BOUNDARY, the tick
is held pending and the frames of the ending period wait. The overrun status
bit is set and OVERRUN_COUNT counts the held tick. The pending tick is taken
as soon as BOUNDARY ends. A single overrun loses no data. The frame timer
keeps running, so later ticks keep their spacing.

When a further tick arrives while one is pending, the waiting frames of one
period are lost. Their send-in frames are discarded and produce no send-out.
Their receive-in frames are still written into the echo history at the next
COMMIT, in their place, so the history stays aligned with time. The frame loss
status bit is set and LOST_COUNT counts the lost period. The tick is not a held
tick, so OVERRUN_COUNT and the overrun bit do not count it. If more periods are
lost before the pending tick is taken, the receive-in of the first lost period
is kept and a silent receive-in frame is written for each later one, up to 129
frames. After a lost period every adaptation slot clears its pending step and
recomputes its input power before its next update, and the transfer interval
running in each channel does not qualify.

LATE and MISSING events and counts are raised only for frames that are kept.
The first lost period raises them for its receive-in, as a processed period
does (section 6.4). Its send-in stream is discarded together with its late
and missing flags and is reported by LOST_COUNT and FRAME_LOST alone. A period
that is written as silence raises no LATE or MISSING event on either stream.

A tick that arrives before the reception pass of the previous tick has ended
(possible only when a COMMIT outlasts a period) closes a period in which no
frame was accepted. That period is lost and counted in the same way, the frames
that wait are kept, and a silent receive-in frame is written in its place. Such
a tick starts no reception pass of its own and flags no open frame late. The
pass that it meets still visits every channel and ends as section 5.3
describes, and both ports raise TREADY in the cycle in which it ends. A tick
that arrives in that cycle or later finds the pass ended. A later lost period
of the same overrun is then written as silence too, so that the history stays
in time order. Because this lost period follows the kept one, the slot and
interval rules of a lost period given above apply in the PROCESS of the kept
period and again in the PROCESS after it.

A stalled send-out port stalls the foreground engine and can cause an overrun
in the same way.

6. Signal processing
====================

6.1 Configuration per frame
---------------------------

Configuration written over APB goes to a shadow copy. Its fields are applied in
two groups, so that every frame is handled with one consistent setting.

The reception fields (ENABLE, LAW, HPF, GROUP and a pending NEW_CALL
command) are sampled at every tick, whether the tick is taken or held, by the
reception pass, together with the eight GROUP_RESERVE values. They govern the
frames received during the period that the tick opens: whether they are
accepted, how they are decoded and filtered, and the law of their send-out.
GROUP and GROUP_RESERVE sampled with them form the group layout that the slot
scheduler uses when those frames are processed. The processing fields (every
other field of CH_CTRL, CH_ADAPT, CH_XFER and CH_TIMING) are applied in the
COMMIT of the period in which the frame is processed.

No APB write lands while the reception pass runs, so its sample is the
configuration of one instant and obeys the sharing rule of section 7.2.
With no pass running at the tick, the pass takes its sample at edge 3 after
the tick edge. A write whose PREADY is high at that edge or earlier is in the
sample, and a write that arrives later waits with PREADY low until the pass
ends and is sampled at the next tick.

A channel is enabled for a period when ENABLE was set at the tick that opened
the period. Frames of a channel that is not enabled are dropped without a
count. A channel that becomes enabled, or that receives a NEW_CALL command,
starts a new call with the first period it is enabled for after the write. The
new call resets its echo history, models, filter state and transfer state
before its first frame is processed. A tail change resets its models and echo
history whether or not the channel is enabled. A law change resets nothing.

A channel that is disabled while it holds an adaptation slot is adapted once
more, in the PROCESS that handles the first period it is not enabled for, and
the BOUNDARY that follows releases the slot. The echo history of that PROCESS
has a frame of zeros as its newest frame. The zero frame does not count as a
frame of the call, so while fewer than NUM_TAPS / 8 + 1 frames of the call
have been committed, the oldest of them reads as zero in that PROCESS.
The update is seen only in the park region of the channel, which a new call
clears, and in the background of the released slot until it is granted again.

6.2 Input filtering
-------------------

Each received sample is expanded to 16 bits. With HPF set, both streams pass
through a first-order DC-blocking high-pass filter with a pole at 1 - 2^-8.
Its state per channel and stream is the previous input u and a 26-bit
accumulator s. For each input sample v, in time order::

    s = ((v - u) << 8) + s - (s >> 8)
    u = v
    y = sat16((s + 128) >> 8)

where ``>>`` is an arithmetic shift and sat16 saturates to -32,768 to 32,767.
The output is y with HPF set and v otherwise. The state is updated in both
cases, and it is zeroed at a new call. Only received frames pass through the
filter. A missing frame leaves the state unchanged.

6.3 Echo replica and cancellation
---------------------------------

Let x(n) be the filtered receive-in and z(n) the filtered send-in of a channel,
and let L be its tail in taps. For frame p the block forms, for o = 0 to 7 and
n = 8p + o::

    acc  = sum over i = 0 .. L-1 of h(i) * x(n - i)
    y(n) = sat16((acc + 2^14) >> 15)
    e(n) = sat16(z(n) - y(n))

h(i) are the foreground coefficients in Q1.15. acc is exact (it needs fewer
than 48 bits). x(n - i) is zero for samples received before the channel's
current call began. When the channel's foreground is not valid (no transfer
since the call began) y(n) is zero.

6.4 Missing and late frames
---------------------------

A channel that is enabled for a period but has no complete frame on a stream
is processed on silence for that stream (every sample zero after filtering).
The frame is flagged late when a frame of that channel and stream had started
(its first beat was accepted) but had not ended when the tick arrived, and
missing otherwise. That late frame, when it ends, belongs to the next period.
Each flagged frame raises a LATE or MISSING event and count, except the
send-in of a lost period (section 5.4).

6.5 Send-out
------------

Send-out carries, in order of precedence:

============== =============================================================
Setting        Send-out samples
============== =============================================================
MUTE           Silence (zero, or the silence code of the law)
BYPASS         The received send-in frame exactly as it arrived: linear
               samples or G.711 codes, unfiltered. A missing send-in frame
               gives silence.
Tone disabled  As BYPASS, for a frame in which the tone disabler holds the
               canceller off (section 6.9)
NLP            Comfort noise or silence, compressed with the frame's law,
               for a frame that the NLP suppresses (section 6.8)
otherwise      e(n), compressed with the frame's law
============== =============================================================

The law of a send-out frame is the law its channel had when the frame's period
began (section 6.1).

6.6 Adaptation and transfer
---------------------------

The background model, its update rule, the transfer conditions and the slot
scheduler are specified in the Stint-LEC Microarchitecture document, sections
6 to 8, to the bit. The rules that are seen at the registers are these:

* A foreground changes only by a whole transfer at a frame boundary, after D
  consecutive qualifying intervals of M samples, and never while INHIBIT is
  set.
* An interval qualifies only if the channel held one slot for the whole
  interval, its models were not reset, and (i) L(e_b) < theta L(e_f),
  (ii) L(e_b) < gamma L(z) and (iii) L(z) < L(x) held, where L is the sum of
  absolute values over the interval. A failure of (iii) starts a hangover of T
  frames during which (iii) counts as failed.
* A slot holds at most one channel and a channel holds at most one slot.

6.7 Near-end speech and echo path change
----------------------------------------

Every enabled channel has a detector that decides for each frame whether
send-in carries near-end speech and whether the echo path has changed. The
transfer control and the NLP use both decisions. Adaptation of the background
model never stops for near-end speech. With NEAR_GATE set, an interval in
which near-end speech was declared in any frame does not qualify for a
transfer, and neither does an interval in which the background ERLE of a
frame fell more than 12 dB below that of the last unspoiled interval with
far-end activity. The second rule stops near-end speech that starts well
below the echo, which the level test cannot declare. Its arithmetic is given
in the Stint-LEC Microarchitecture, section 7.4.

Near-end speech is declared for a frame when the send-in level is higher than
the far-end level and the channel's measured echo return loss can explain, by
more than NEAR_MARGIN. The far-end level is the largest receive-in frame level
of the frame and the 128 to 159 frames before it, so it covers every echo delay
within the tail. The echo return loss is the detector's own estimate, the
smallest apparent loss of the last 128 to 159 training frames. A training frame
has a far-end level and a send-in level above an average absolute sample of 64,
and the foreground or the background model cancelled it by at least 12 dB, so
near-end speech that the detector misses does not train the estimate. The
estimate never falls below 6 dB, the smallest echo return loss that the block
supports, and it is 6 dB for a new call until 128 training frames have passed.
Send-in frames below an average absolute sample of 64 are never declared.
Speech that rises above the threshold is declared in the same frame. While the
declaration is held, a frame above half the margin renews it, and it is
released NEAR_HOLD frames after the last frame that renewed it. A frame is not
taken for near-end speech when, in the frame before it, the background model
cancelled at least 12 dB and beat the foreground by more than twice
PATH_MARGIN, because that is the signature of a louder echo on a changed path.

An echo path change means that the foreground has stopped cancelling. It is
declared when, over frames with receive-in and send-in above an average
absolute sample of 64 and no near-end speech, the smoothed foreground ERLE is
below 12 dB, has fallen more than twice PATH_MARGIN below its own recent level
and the smoothed background ERLE is more than twice PATH_MARGIN above it, in
four such frames more than it fails. A near-end frame starts the count again.
The background ERLE is known only while the channel holds an adaptation slot.
In double talk both errors carry the near-end speech, so double talk is not
taken for a path change. During the first convergence of a call the foreground
ERLE only rises, so no path change is declared. After a declaration the recent
level restarts from the poor ERLE of the changed path, and no further path
change is declared for 64 frames, so one change gives one declaration.

A declaration is made in the COMMIT of the period in which its frame is
processed, and it is passed to the slot scheduler, which takes it in the
PROCESS of the period in which it is passed. From then on the channel is
urgent, and the path change is applied in the COMMIT of the next period.
At most four declarations are passed in one period. They are the first four
in channel order among the declarations of the period and those still
waiting. Every other declaration waits and is tried again in the next period
in which the channel is enabled, so it can wait more than one period. A new
call or a tail change drops a waiting declaration. A channel can declare only
when it held a slot in the PROCESS of the previous period, so with NUM_SLOTS
of four or fewer no declaration ever waits, and a path change is applied in
the COMMIT of the period after its declaration. The other effects of a
declaration (ST_STATE bit 7, the PATH_CHANGE event and the end of a hangover
described below) never wait.

The COMMIT that applies a path change clears the park-valid bit of the
channel whether or not the channel holds a slot (section 7.6). When the
channel holds a slot, the slot is also reset as for a new call: its
background model restarts from zero with a new input power in the PROCESS of
that period, and the transfer interval that contains the period does not
qualify. When the channel holds no slot, the next slot it is granted also
starts from zero and not from the model of the old path. Until that COMMIT
the channel is handled as if no path change had been declared. A slot that
it holds keeps adapting the model it has reached, and a slot granted to it
starts from its park region. That COMMIT resets the slot in both cases. The
foreground stays valid and keeps cancelling with the old path until a
transfer replaces it. With PATH_HANG set the
declaration also ends a running transfer hangover, so that the new path is
transferred without waiting out the hangover. PATH_HANG is clear after reset,
because a path change declared during undetected near-end speech would then let
a disturbed background model reach the foreground. A new call or a tail change
resets the detector.

The CH_DETECT fields are listed below.

====== ========= ================= ===== ====================================
Offset Register  Field             Reset Meaning
====== ========= ================= ===== ====================================
0x14   CH_DETECT [7:0] NEAR_MARGIN 12    Near-end margin in steps of
                                         0.25 dB (3 dB)
\                [15:8] NEAR_HOLD  32    Near-end release hold in frames
\                [23:16]           24    Path-change margin in steps of
                 PATH_MARGIN             0.25 dB (6 dB)
\                [24] NEAR_GATE    1     Near-end frames and a fall of the
                                         background ERLE spoil the transfer
                                         interval
\                [25] PATH_HANG    0     A path change ends the transfer
                                         hangover
====== ========= ================= ===== ====================================

The detector reports through the channel statistics as listed below.

=============== ============ =================================================
Register        Field        Meaning
=============== ============ =================================================
ST_STATE        [6]          Near-end speech declared for the last processed
                             frame
ST_STATE        [7]          An echo path change was declared in the last
                             64 frames
ST_NEAR_FRAMES  [31:0]       Frames with near-end speech declared, counted
                             saturating, cleared by CLR_STATS
=============== ============ =================================================

A rise of ST_STATE bit 6 raises the NEAR_END event (code 9, IRQ_STATUS bit 11)
and a rise of bit 7 raises the PATH_CHANGE event (code 7, IRQ_STATUS bit 9). A
second path change within 64 frames of the first raises no new event. The
state bits and the count are updated in the period in which the frame is
processed, in the order in which the channels are processed. No update is
deferred to a later period, provided FRAME_CYCLES leaves 24 x NUM_CHANNELS
cycles after PROCESS for the statistics to be taken. A disabled channel keeps
its last reported bits.

6.8 Residual echo suppression and comfort noise
-----------------------------------------------

After cancellation a non-linear processor (NLP) removes the residual echo
that the linear model leaves. While the far end talks, no near-end speech is
declared (section 6.7) and the frame's error level is below the far-end
reference level by at least the channel's margin, the send-out frame is
replaced by comfort noise at the measured send-in background noise level.
The decision is made per channel and frame, to the bit as in section 12 of
the Stint-LEC Microarchitecture document.

The far end is active in a frame whose receive-in level (the sum of eight
absolute samples) is 512 or more, and it stays active for one tail (TAIL x 8
frames) after such a frame, because the echo of that frame can arrive up to
one tail later. Suppression starts only after ATTACK frames that meet the
condition, and it is held for up to RELEASE frames after the far end stops
being active, so that the echo of the end of a far-end word is not let
through. Suppression therefore ends at most one tail plus RELEASE frames
after the last receive-in frame at or above the level (40 ms at 64 taps and
160 ms at 1,024 taps with the reset RELEASE). Near-end speech that starts as
the far end stops and is quieter than the far-end reference by the margin
can be replaced by comfort noise for that long unless the detector declares
it (section 6.7). A frame whose error level fails the margin test is never
suppressed and ends the hold at once, so the first frame of louder near-end
speech passes.

The background noise is measured on the cancelled send-in in every frame
without declared near-end speech. While the far end is active, a frame more
than twice the estimate is taken for residual echo and left out, so the
residual of far-end speech does not raise the estimate, while receive-in
line noise, whose residual lies below the send-in noise, does not stop the
measurement. The estimate rises slowly (a time constant of 64 frames) and
falls four times faster, so speech missed by the detector raises it little.
The first frame of a call that carries any signal sets the estimate.

The comfort noise is white. Its generator restarts from a seed derived from
the channel number at every new call, so the noise of a call can be
reproduced.

The CH_NLP register (offset 0x18 in the channel configuration block) holds
the fields listed below. They are processing fields, applied at the COMMIT of
the frame they govern.

======= ============== ======= ==============================================
Field   Name           Reset   Meaning
======= ============== ======= ==============================================
[7:0]   NLP_MARGIN     64      Margin = NLP_MARGIN / 16 as a ratio of levels
                               (64 is 12 dB)
[11:8]  ATTACK         2       Frames that must meet the condition before
                               suppression starts
[23:16] RELEASE        32      Hold after the last frame that met the
                               condition, in frames (ms)
======= ============== ======= ==============================================

CH_CTRL bits 6 (NLP) and 7 (CNG) switch the function per channel. The
settings and their results are listed below.

=============================== ============================================
Setting                         Suppressed frames carry
=============================== ============================================
NLP = 1, CNG = 1, CNG_EN = 1    Comfort noise
NLP = 1, CNG = 0 or CNG_EN = 0  Silence
NLP = 0                         No frame is suppressed
=============================== ============================================

The NLP does not act on a frame that leaves with BYPASS or MUTE, nor on a
tone-disabled frame (section 6.9). A tone-disabled frame leaves as a
bypassed frame. On a converged channel in far-end single talk, the comfort
noise power after 1 s of background noise is within 2 dB of the send-in
background noise power. The same holds when receive-in carries only line
noise loud enough to keep the far end active (-48 dBm0 against -60 dBm0 of
send-in noise, for example).

A frame held in the NLP by a stalled send-out port keeps PROCESS running,
because the period ends only when the NLP is empty. The send-out path takes up
to four frames beyond the NLP, so PROCESS can end with up to four frames of
the period waiting for send-out. A stall therefore holds a tick, which is an
overrun (section 5.4), only once more frames than that are waiting. A frame
held in the NLP is still processed and sent with the configuration and
detector state of its own period.

The statistics are listed below. They sit in the second per-channel
statistics block at 0x30000 + 32c.

====== ================ ====================================================
Offset Register         Fields
====== ================ ====================================================
0x00   ST_NOISE         [18:0] Background noise estimate as a frame level
                        (sum of eight absolute samples of the cancelled
                        send-in)
0x08   ST_NEAR_CLIPPED  Frames with near-end speech declared that were
                        suppressed (in the hold), saturating
====== ================ ====================================================

ST_NOISE is updated when its value changes and at the first frame of a call.
It is not a count, so CLR_STATS leaves it unchanged. ST_STATE bit 16 is set
while the channel is suppressing. It is updated when it changes and at the
first frame of a call.

ERLE (ST_ERLE) is measured from e before the NLP, so it is unaffected by
suppression. An ERLE measured as the ratio of send-in to send-out power must
be taken with NLP clear for the channel, because comfort noise replaces the
residual echo at send-out.

6.9 Tone disabler
-----------------

The tone disabler watches receive-in and send-in of every channel whose TONE
bit is set for a single tone at the frequency of TONE_FREQ. When either
stream carries the tone long enough, and with REVERSAL set only when the tone
has also reversed its phase, the channel becomes tone-disabled. A
tone-disabled channel sends its send-in frames to send-out as in bypass
(section 6.5), with the NLP off, no transfers and no adaptation slot. MUTE
still takes precedence. The state holds until both streams have stayed below
a release level for a release time, so data that follows an answer tone
keeps the canceller out of the path.

Detection is made at the end of blocks of four frames (4 ms) from the last
eight frames of each stream, and it affects send-out from the next frame.
ST_STATE bit 17 shows that a tone is present on either stream and bit 18 that
the channel is tone-disabled. The TONE event (IRQ_STATUS bit 10, code 8,
stream 0) is raised when bit 18 sets. The two bits report a change when the
register block can take it, which can be a frame later when several channels
change in one period. A state that returns before it is reported is never
shown, so a release followed by a new disable within that frame leaves bit 18
set and raises no second TONE event. The arithmetic is given to the bit in
section 13 of the Stint-LEC Microarchitecture document.

The fields are listed below.

============ ============= ======= =========================================
Register     Field         Reset   Meaning
============ ============= ======= =========================================
TONE_FREQ    [15:0] FREQ   17203   Tone frequency in units of
                                   8,000 / 65,536 Hz, programmed as
                                   round(f x 8.192), 2,099.98 Hz at reset
TONE_RELEASE [15:0] LEVEL  1800    Release level, compared with the sum of
                                   abs(x) and of abs(z) over each frame
TONE_RELEASE [25:16] TIME  250     Release time in frames
CH_TONE      [7:0] LEVEL   90      Lowest tone, about 4 x LEVEL peak
                                   (-36 dBm0 at reset)
CH_TONE      [15:8] PURITY 128     In-band share of the level, in units of
                                   about 1/200 of a pure tone
CH_TONE      [16] REVERSAL 1       1: disable only on a tone with phase
                                   reversals, 0: on the tone alone
CH_TONE      [31:24]       75      Tone duration before disabling, in
             MIN_TIME              blocks of 4 ms (300 ms at reset)
CH_CTRL      [8] TONE      1       Tone disabler enabled for the channel
============ ============= ======= =========================================

TONE_FREQ and TONE_RELEASE are global. CH_TONE is at offset 0x1C of the
channel configuration and is applied with the processing fields (section
6.1). TONE_FREQ and TONE_RELEASE take effect at the next period in which any
channel is enabled.

With the reset values the block behaves as listed below. Levels are for a
sine in the 16-bit linear scale, in which 0 dBm0 is a peak of 22,650.

=============================================== ===========================
Signal on either stream                         Outcome
=============================================== ===========================
2,100 Hz +/- 15 Hz, -31 dBm0 or above, phase    Disabled 2 to 10 ms after
reversals of 180 +/- 25 degrees every 450 ms    the first reversal, about
                                                455 ms after the tone starts
2,100 Hz +/- 21 Hz without reversals            Never disabled, or with
                                                REVERSAL = 0 disabled 296 to
                                                304 ms after the tone starts
A steady tone 21 to 70 Hz from TONE_FREQ        Never disabled while
                                                REVERSAL = 1
A tone 70 Hz or more from TONE_FREQ             Never disabled
A tone below -40 dBm0                           Never disabled
Speech, noise                                   Never disabled
Both streams below the release level after a    Released after 250 frames,
detection                                       from the next frame
=============================================== ===========================

A new call or a tail change releases the channel and restarts detection.
Clearing TONE releases it from the first frame processed with TONE clear.
A lost period (section 5.4) counts as one frame of time in the detector's
reference, so the detector keeps the phase of the signal across it and a
reversal near a lost period is neither missed nor added. With
TONE_EN = 0 no channel is ever tone-disabled, and the TONE fields read back
as written.

7. Register map
===============

7.1 Access rules
----------------

Registers are 32 bits wide at word-aligned byte addresses, and an address with
bits 1:0 not zero is unmapped. Writes must set all four PSTRB bits. Bits
outside the fields of a register read as zero and are ignored on write, and a
limit on a field applies to the field alone (0x00100000 written to
FRAME_CYCLES is refused as 0). TONE_FREQ and TONE_RELEASE are the exception
(section 7.2). The outcome of each access is listed below.

================================================ ===========================
Access                                           Outcome
================================================ ===========================
Write with PSTRB other than 0xF                  PSLVERR, nothing written
Access to an unmapped address                    PSLVERR, read data zero
Access to a channel at or above NUM_CHANNELS     PSLVERR, read data zero
Write to a read-only register                    PSLVERR, nothing written
Write of an illegal field value                  PSLVERR, register unchanged
Read of a write-only register                    Zero, no error
================================================ ===========================

An access can take several cycles (PREADY low). A per-channel access and a
GROUP_RESERVE write take at most 16 cycles, and NUM_CHANNELS + 4 cycles more
for each configuration pass that runs while they wait, which is at most
2 x NUM_CHANNELS + 32 cycles with the reception and apply passes of one
period. A CH_CTRL or CH_XFER write waits for the shadow configuration three
times, so it can also meet a third pass when passes follow closely, as in a
COMMIT that keeps a lost period (section 5.4). A QUANTUM write takes at most
16 cycles and waits for no pass. A read of RB_DATA waits for the memory, at
most 64 cycles after PROCESS ends.

7.2 Global registers
--------------------

The global registers are listed below. Offsets are from the block's base.

======= ============== ==== ============ ==================================
Offset  Name           Type Reset        Fields
======= ============== ==== ============ ==================================
0x00000 ID             RO   0x534C4543   Block identifier
0x00004 BUILD          RO   build        [15:0] NUM_CHANNELS,
                                         [23:16] NUM_TAPS / 64,
                                         [24] TONE_EN, [25] CNG_EN,
                                         [26] IPNLMS_EN
0x00008 SLOTS          RO   build        [15:0] NUM_SLOTS, [19:16] NUM_GROUPS
0x0000C FRAME_CYCLES   RW   FRAME_INIT   [19:0] cycles per period, 2,048 to
                                         1,048,575
0x00010 QUANTUM        RW   QUANTUM_INIT [15:0] frames per quantum, 1 or more
                                         and within the transfer rule
0x00014 STATUS         RO   0            [1:0] phase (0 IDLE, 1 COMMIT,
                                         2 PROCESS, 3 BOUNDARY),
                                         [2] tick pending
0x00018 IRQ_STATUS     W1C  0            Sticky event bits (section 7.5)
0x0001C IRQ_ENABLE     RW   0            Enable per IRQ_STATUS bit
0x00020 EVENT          RO   0            Pops the event FIFO: [31] valid,
                                         [28] stream (0 receive-in,
                                         1 send-in), [27:24] code,
                                         [8:0] channel
0x00024 EVENT_STATUS   RO   0            [5:0] FIFO level, [16] overflow
                                         (cleared by the read)
0x00028 OVERRUN_COUNT  RO   0            Held ticks, saturating at 2^32 - 1
0x0002C LOST_COUNT     RO   0            Lost periods, saturating
0x00030 RANGE_COUNT    RO   0            Frames with a channel at or above
                                         NUM_CHANNELS, saturating
0x00034 TONE_FREQ      RW   0x00004333   Tone disabler frequency setting
                                         (section 6.9)
0x00038 TONE_RELEASE   RW   0x00FA0708   Tone disabler release setting
                                         (section 6.9)
0x00040 GROUP_RESERVE  RW   0            8 registers at 0x40 + 4g:
                                         [8:0] slots reserved for group g
                                         (sampled with the reception
                                         fields)
0x00080 RB_ADDR        RW   0            [31:30] kind (0 foreground,
                                         1 background, 2 history, 3 park),
                                         [24:16] channel or slot,
                                         [10:0] element
0x00084 RB_DATA        RO   0            Readback data (section 7.6)
0x00088 ECC_SCRUB      RW   0x20         [9:0] SCRUB_WORDS, addresses
                                         visited per IDLE (section 11.5)
0x0008C ECC_CLEAR      WO   -            [3:0] clear the log of memory m
                                         (section 11.4)
0x00090 INJECT_ADDR    RW   0            [31:30] memory (0 foreground,
                                         1 background, 2 history, 3 park),
                                         [24:16] channel or slot,
                                         [7:0] word or history lag
0x00094 INJECT_BITS    RW   0            [8:0] FIRST, [15] FIRST_EN,
                                         [24:16] SECOND, [31] SECOND_EN,
                                         stored bit positions
0x00098 INJECT_CTRL    RW   0            Write [0] START; read [0] BUSY
                                         (section 11.6)
0x000A0 ECC_COUNT      RO   0            4 registers at 0xA0 + 4m:
                                         [15:0] corrected reads,
                                         [31:16] uncorrectable reads of
                                         memory m, saturating
0x000B0 ECC_CAPTURE    RO   0            4 registers at 0xB0 + 4m: first
                                         error of memory m (section 11.4)
======= ============== ==== ============ ==================================

TONE_FREQ and TONE_RELEASE take any 32-bit value, read back as written and are
shared by every channel. Only their fields of section 6.9 have an effect.

A channel that still requests its slot can lose it only at a quantum end. A
quantum is QUANTUM BOUNDARY phases long, and the first quantum begins with the
first BOUNDARY after reset. Only the first BOUNDARY of a quantum reads
QUANTUM, in its first cycle, and the value read is the length of that
quantum. A write therefore takes effect at the next quantum end. The running
quantum keeps the length it started with, also when the value written is
below the number of BOUNDARY phases it has already counted, and a write made
during the BOUNDARY that ends a quantum sets the length of the next one. With
a QUANTUM of 1 every BOUNDARY ends a quantum, so a write applies from the next
BOUNDARY.

A FRAME_CYCLES value below 2,048, a QUANTUM of zero, or a GROUP_RESERVE write
that would make the sum of all eight reservations exceed NUM_SLOTS is refused
with PSLVERR. A GROUP_RESERVE write for a group at or above NUM_GROUPS is
refused the same way, and a read of such a group returns zero without error.

The reservations are also bound by a sharing rule. Let R(g) be the
GROUP_RESERVE value of group g and E(g) the number of channels of group g
whose shadow CH_CTRL has ENABLE set. The sum over all groups of
max(2 R(g), E(g)) must not exceed 2 x NUM_SLOTS. A GROUP_RESERVE write, and a
CH_CTRL write that changes ENABLE or GROUP, is refused with PSLVERR and leaves
the register unchanged when it would break this rule. The rule is what lets
an urgent channel win a slot within two quanta while every group keeps its
reservation (Stint-LEC Microarchitecture document, section 8.11). It is
checked against the shadow, and the scheduler works from the sample of
section 6.1, which the shadow held at one instant. A change of
GROUP_RESERVE or of a channel's group, and the disabling of a channel, restart
that bound, so a channel that is urgent and waiting when the change is made
may wait until the third quantum end after it. The rule always
holds while every reservation is zero, as after reset. For example, with 256
slots, 300 enabled channels in group 0 and none in other groups, a
reservation of up to 150 slots for group 0 does not change the sum, and
group 1 can reserve at most 106 slots.

QUANTUM is also bound by a transfer rule. The transfer span of channel c is
H(c) = (D + 1) x M / 8 frames, from its shadow CH_XFER. A slot granted at a
quantum end is held for QUANTUM BOUNDARY phases even when urgent channels
outnumber the slots, and a holding of H(c) phases contains D whole intervals
after the interval of the grant in every alignment, with one frame to spare. A
slot granted between quantum ends is ranked at the next quantum end as if its
channel were still waiting for a slot. An urgent channel then keeps it for the
whole next quantum, or loses it and wins the quantum end after under the
conditions of the two-quanta bound. H(c) must not exceed QUANTUM for any
channel whose shadow CH_CTRL has ENABLE set. A QUANTUM write below the largest
H(c) of those channels, a CH_XFER write to such a channel that raises its H(c)
above QUANTUM, and a CH_CTRL write that sets ENABLE on a channel whose H(c)
exceeds QUANTUM are refused with PSLVERR and leave the register unchanged. With
every channel disabled, as after reset, any QUANTUM of 1 or more is accepted.
The rule lets every call with an echo transfer when its intervals are not
spoiled for another reason (near-end speech, a hangover, a lost period or a
reset of its slot), and it makes every quantum contain an interval end of every
enabled channel, where its far-end activity is taken. The check uses the
QUANTUM register, while a running quantum keeps the length it started with and
a CH_XFER or CH_CTRL write is applied at the channel's next frame boundary, so
the rule holds from the first quantum that starts after both writes (section
10). For example, the reset CH_XFER (M = 128, D = 3) needs a QUANTUM of at
least 64. A QUANTUM of 256, the 256 ms quantum, admits MSEL 3 with D up to 3,
and MSEL 3 with D 5 needs at least 384, which lengthens the two-quanta bound to
768 ms.

7.3 Channel configuration
-------------------------

The configuration of channel c is at 0x10000 + 32c. It is written to the shadow
copy and reads return the shadow copy. The registers and their reset values
are listed below.

====== ========= ============== ======= ====================================
Offset Register  Field          Reset   Meaning
====== ========= ============== ======= ====================================
0x00   CH_CTRL   [0] ENABLE     0       Channel enabled (reception field)
\                [2:1] LAW      0       0 linear, 1 A-law, 2 mu-law
                                        (reception field); 3 is illegal
\                [3] BYPASS     0       Send-in passed to send-out
\                [4] MUTE       0       Send-out silent
\                [5] HPF        1       DC-blocking filter (reception field)
\                [6] NLP        1       Residual echo suppression
\                [7] CNG        1       Comfort noise
\                [8] TONE       1       Tone disabler
\                [9] IPNLMS     0       Proportionate update
\                [10] INHIBIT   0       Foreground frozen, no transfers
\                [14:12] GROUP  0       Channel group, below NUM_GROUPS
                                        (reception field)
\                [20:16] TAIL   NT      Tail in blocks of 64 taps, 1 to NT
                                        (NT = NUM_TAPS / 64)
0x04   CH_ADAPT  [7:0] MU       128     Step size mu = MU / 256
\                [11:8] A       0       IPNLMS a = A / 8, signed
\                [31:16] FLOOR  16      Power floor = FLOOR x 2^16
0x08   CH_XFER   [7:0] THETA    224     theta = THETA / 256 (0.875)
\                [15:8] GAMMA   32      gamma = GAMMA / 256 (2^-3)
\                [17:16] MSEL   1       M = 64 x 2^MSEL samples (128)
\                [23:20] D      3       Qualifying intervals, 1 to 15
0x0C   CH_TIME   [9:0] HANG     128     Hangover T in frames (128 ms)
\                [23:16] ERLE   8       Urgent while L(z) < ERLE x L(e_f)
0x10   CH_CMD    [0] NEW_CALL   -       Write 1: start a new call
\                [1] CLR_STATS  -       Write 1: clear the channel's counts
0x14   CH_DETECT [7:0]          12      Near-end speech margin (section 6.7)
                 NEAR_MARGIN
\                [15:8]         32      Near-end hold
                 NEAR_HOLD
\                [23:16]        24      Echo path change margin
                 PATH_MARGIN
\                [24] NEAR_GATE 1       Intervals with near-end speech do
                                        not qualify for a transfer
\                [25] PATH_HANG 0       A path change ends the transfer
                                        hangover
0x18   CH_NLP    [7:0]          64      Suppression margin (section 6.8)
                 NLP_MARGIN
\                [11:8] ATTACK  2       Suppression attack
\                [23:16]        32      Suppression release
                 RELEASE
0x1C   CH_TONE   [7:0] LEVEL    90      Tone level threshold (section 6.9)
\                [15:8] PURITY  128     Tone purity threshold
\                [16] REVERSAL  1       1: disable only on a tone with
                                        phase reversals
\                [31:24]        75      Minimum tone duration
                 MIN_TIME
====== ========= ============== ======= ====================================

A write with LAW 3, TAIL 0, TAIL above NT, GROUP at or above NUM_GROUPS or D 0
is refused with PSLVERR. Every value of the CH_DETECT, CH_NLP and CH_TONE
fields is legal.
A CH_CTRL write that changes ENABLE or GROUP is also refused when it would
break the sharing rule of section 7.2, and a CH_CTRL write that sets ENABLE
or a CH_XFER write is refused when it would break the transfer rule of
section 7.2.
CH_CMD is write-only. NEW_CALL is held until the next tick's reception pass.
CLR_STATS takes effect at once.

7.4 Channel statistics
----------------------

The statistics of channel c are in two read-only blocks, at 0x20000 + 32c and
at 0x30000 + 32c. Counts saturate at their maximum and are cleared by
CLR_STATS. An APB read that meets an update returns either the old or the new
value. The first block is listed below.

====== ============== ======================================================
Offset Register       Fields
====== ============== ======================================================
0x00   ST_STATE       Channel state (table below)
0x04   ST_ERL         [15:0] ERL of the last interval, dB in Q8.8, signed,
                      bits 31:16 read as zero
0x08   ST_ERLE        [15:0] ERLE of the last interval, dB in Q8.8, signed,
                      bits 31:16 read as zero
0x0C   ST_SLOT_TIME   Frames the channel held a slot
0x10   ST_XFER_COUNT  Transfers into the foreground
0x14   ST_FRAMES      [15:0] late frames, [31:16] missing frames
0x18   ST_ERRORS      [15:0] malformed frames, [31:16] overflow frames
====== ============== ======================================================

The second block is listed below. Its offsets 0x0C to 0x1C are unmapped.

====== =============== =====================================================
Offset Register        Fields
====== =============== =====================================================
0x00   ST_NOISE        Background noise level last reported by the NLP
                       (section 6.8)
0x04   ST_NEAR_FRAMES  Frames with near-end speech declared (section 6.7)
0x08   ST_NEAR_CLIPPED Frames in which the NLP suppressed near-end speech
                       (section 6.8)
====== =============== =====================================================

Late, missing, malformed and overflow counts add both streams and saturate at
65,535. ST_SLOT_TIME, ST_XFER_COUNT, ST_NEAR_FRAMES and ST_NEAR_CLIPPED
saturate at 2^32 - 1. ST_STATE, ST_ERL, ST_ERLE and ST_NOISE are not counts,
so CLR_STATS leaves them unchanged. Every event accepted before a CLR_STATS
write completes is cleared by it.

Each ST_STATE field is reported by one unit, and a report from a unit changes
only the fields of that unit. Reports of different units on one channel can
therefore arrive in any order with the same result. The fields are listed
below, and every other bit reads as zero.

======= ============================================ ========================
Bits    Meaning                                      Reported by
======= ============================================ ========================
[1:0]   Class (0 idle, 1 tracking, 2 urgent)         Slot scheduler
[2]     Holding a slot                               Slot scheduler
[3]     Foreground valid                             Memory unit
[4]     Park valid                                   Memory unit
[5]     Hangover running                             Transfer control
[6]     Near-end speech                              Detector
[7]     Echo path change declared                    Detector
[15:8]  Slot held, zero while bit 2 is clear         Slot scheduler
[16]    NLP suppressing                              NLP
[17]    Tone present                                 Tone disabler
[18]    Tone disabled                                Tone disabler
======= ============================================ ========================

7.5 Interrupts and events
-------------------------

IRQ_STATUS bits are set by the events listed below and stay set until written
with one. ``irq`` is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. An event in the same cycle as a clearing write leaves its bit set.

=== ================ =============================== ===========
Bit Name             Set by                          Event code
=== ================ =============================== ===========
0   OVERRUN          Held tick                       -
1   FRAME_LOST       Lost period                     -
2   LATE             Late frame                      1
3   MISSING          Missing frame                   2
4   MALFORMED        Malformed frame                 3
5   OVERFLOW         Second frame in a period        4
6   RANGE            Channel out of range            -
7   EVENT_OVERFLOW   Event FIFO full at a push       -
8   TRANSFER         Foreground transfer             6
9   PATH_CHANGE      ST_STATE[7] rises               7
10  TONE             ST_STATE[18] rises              8
11  NEAR_END         ST_STATE[6] rises               9
12  ECC_CORRECTED    Corrected read (section 11.4)   -
13  ECC_UNCORRECT    Uncorrectable read              -
=== ================ =============================== ===========

Events with a code push (channel, stream, code) into the 32-entry event FIFO.
When the FIFO is full the new event is dropped and EVENT_OVERFLOW is set.
Events of one stream enter the FIFO in the order they occurred. The LATE and
MISSING events of a tick are pushed in channel order during the COMMIT pass
that follows it, so their order against the MALFORMED and OVERFLOW events of
frames that end during that pass is free, and with a full FIFO so is which of
them is dropped. The receive-in LATE and MISSING events of a kept lost period
(section 5.4) are pushed during the COMMIT that writes its receive-in, ahead
of those of the period that the same COMMIT processes. A read of EVENT with
the FIFO empty returns zero.

TRANSFER, PATH_CHANGE, TONE and NEAR_END are raised from the channel
statistics, with stream 0. A transfer raises TRANSFER, and a report that
changes a stored ST_STATE bit 7, 18 or 6 from 0 to 1 raises the event of that
bit. A report that leaves the bit set, or clears it, raises nothing. These
events enter the FIFO in the order of their reports, and in code order when
one report raises two. Their order against frame events is free.

7.6 Readback window
-------------------

RB_ADDR selects one element. A read of RB_DATA returns it sign-extended to 32
bits and then increments the element field. The kinds are listed below.

==== ============ ======== ================================ ===================
Kind Memory       Index    Element                          Value
==== ============ ======== ================================ ===================
0    Foreground   channel  tap 0 to NUM_TAPS-1              Q1.15 coefficient
1    Background   slot     tap 0 to NUM_TAPS-1              Q1.23 coefficient
2    History      channel  lag 0 to NUM_TAPS+7 (0 newest)   16-bit sample
3    Park         channel  tap 0 to NUM_TAPS-1              Q1.15 coefficient
==== ============ ======== ================================ ===================

Invalid data reads as zero: the foreground of a channel that has not had a
transfer in its call, a park region without park-valid, a background slot
without valid contents, and history older than the channel's call. An element
or index outside the build reads as zero with PSLVERR, makes no memory access
and leaves the element field unchanged. History element e is
x(8p + 7 - e) of the most recently committed frame p. Foreground and park taps at
or above the channel's tail read as zero.

Every element is read from its stored word through the decoder of section
11. An element of a corrected word reads corrected. An element of an
uncorrectable word reads as zero with PSLVERR, and the element field is
incremented as after any read of a valid element. Each read of a valid
element is counted in the error log of its memory.

While a channel holds a slot, its park region is rewritten in every PROCESS
with the slot's background model rounded to Q1.15, as the model stands after
the last update of the frame. Park-valid is set once the slot has written the
last element of the region, which is during PROCESS and not at its end. A new
call, a tail change and a path change clear park-valid in the COMMIT that
applies them (section 6.7 gives the COMMIT of a path change). The region
itself is kept, so each element of a park read made during that COMMIT
returns either its value before the clear or zero. From the clear on, a park
read of the channel returns zero until its slot has written the region in a
later PROCESS. A transfer leaves park-valid as it is, so after a path change
ST_STATE can show bit 3 set and bit 4 clear. A background slot granted in a
BOUNDARY reads as zero until the first sweep of the next PROCESS has loaded
it from the park region of its new channel. Park is changed by an engine, so
a park read made during PROCESS waits as any read of an engine memory does,
and the elements of one region read across a PROCESS can come from two
frames.

A history read made during COMMIT waits until COMMIT ends and returns the
newly committed frame. A read that reached the memory before COMMIT began can
be answered after the tick, and then returns the history from before it.

8. Reset and initialization
===========================

Every unit registers ``rst_n`` once before it reaches any other flop, so the
block follows ``rst_n`` exactly one cycle late, on entry and on release. Edges
are counted below from the first rising edge of ``clk`` at which ``rst_n`` is
sampled low (entry edge, edge 0) or sampled high again (release edge, edge 0).
A port value at edge k is the value that edge k samples.

At the entry edge the block still runs one ordinary cycle, except that TREADY
of both receive ports is already low in it, because ingress gates it with its
own reset stage. Whatever a port accepts in that cycle, at edge 1, is
abandoned. From the edge after it until the initialization stream ends every
port is idle: TREADY, PREADY, TVALID of send-out, ``irq`` and ``frame_tick``
are low at edge 2 and every later edge while ``rst_n`` is low. A pulse of one
cycle on ``rst_n`` resets the whole block. Its release edge is edge 1 after
the entry edge and samples the ordinary cycle.

An APB access in flight at the entry edge is abandoned and writes nothing that
survives the reset. The block ignores PSEL and PENABLE from edge 1 until the
initialization stream ends, so a master that shares the reset may drop PSEL at
any edge from edge 1 on. A master that keeps PSEL and PENABLE high instead has
its access carried out as a new one after the stream ends.

One cycle after the release edge the block runs an initialization stream that
writes the reset value into every per-channel and per-slot control memory, one
address per cycle, for NUM_CHANNELS + 8 cycles. TREADY and PREADY stay low
until it ends, and the frame timer does not run. Memory contents are never
relied on: data memories are read only through validity flags that the stream
clears.

The port values at the edges after the release edge are listed below.

====================== ======================================================
Edge                   Ports
====================== ======================================================
0 to NUM_CHANNELS + 9  Every port idle
NUM_CHANNELS + 10      ``frame_tick`` high (first tick), every other port idle
NUM_CHANNELS + 11      PREADY can be high for the first time
After the tick         TREADY follows the reception pass (section 5.3)
====================== ======================================================

After the stream every channel is disabled with the reset configuration, every
slot is free, the statistics and counters are zero, and the first tick is
issued in the next cycle. A reset asserted in mid-traffic abandons every frame
in flight. The testbench must restart its streams from a frame boundary after
reset.

9. Error cases
==============

Every input error is handled by dropping the offending frame without stalling
any other channel. The cases and their outcomes are listed below.

=============================================== ============================
Case                                            Outcome
=============================================== ============================
Frame with the wrong beat count for its law     Dropped, MALFORMED event,
                                                malformed count
TUSER change before TLAST                       The frame so far is
                                                dropped as malformed. The
                                                beat with the new TUSER
                                                starts a new frame.
Channel at or above NUM_CHANNELS                Dropped, RANGE_COUNT, RANGE
                                                status bit
Frame for a channel not enabled                 Dropped, no count
Second frame of a channel and stream in one     Dropped, OVERFLOW event,
period                                          overflow count
No complete frame at the tick                   Silence, MISSING or LATE
                                                event and count
Tick while the previous period is unfinished    Held, OVERRUN (section
and no tick is pending                          5.4)
Tick while a tick is pending                    Period lost, FRAME_LOST,
                                                LOST_COUNT, no OVERRUN.
                                                Only its receive-in raises
                                                LATE and MISSING (section
                                                5.4).
=============================================== ============================

A frame is checked when it ends, against the law that its channel has for the
period to which the frame belongs (section 5.1). A frame longer than that law
allows is dropped as malformed with one event, however many beats it has. A
frame that spans a tick at which its channel's LAW changes is therefore
checked against the new law alone. For example, three beats accepted under
A-law followed by a TLAST beat after a tick that makes the channel linear form
a well-formed linear frame.
A frame for a channel that is not enabled is dropped without an event whatever
its length. A frame with a channel at or above NUM_CHANNELS gives exactly one
RANGE event whatever its length. Only a well-formed frame counts as the
channel's frame of the period, so a malformed frame followed by a good one
gives one MALFORMED event and no OVERFLOW event.

10. Concurrent requests
=======================

The outcomes where requests meet on one address or resource are listed below.

=============================================== ============================
Requests                                        Outcome
=============================================== ============================
APB write of a channel's shadow and the         A write completed before the
reception or COMMIT pass reading that channel   pass reads the channel takes
                                                effect in this pass, a later
                                                one in the next. The pass
                                                has priority and PREADY
                                                waits.
NEW_CALL and ENABLE cleared in one period       The channel is disabled and
                                                no call starts.
CH_CTRL write of ENABLE or GROUP, or            Every channel and group
GROUP_RESERVE write, and the reception pass     takes the write at the same
                                                tick (section 6.1). The
                                                pass has priority and
                                                PREADY waits.
LATE or MISSING event of a tick and the         Either order in the event
MALFORMED or OVERFLOW event of a frame that     FIFO (section 7.5).
ends during the COMMIT pass
QUANTUM write and a BOUNDARY                    A write completed before the
                                                first cycle of the first
                                                BOUNDARY of a quantum sets
                                                the length of that quantum,
                                                and a later one the length
                                                of the next (section 7.2).
QUANTUM, CH_XFER or CH_CTRL write accepted by   The running quantum keeps
the transfer rule while a quantum runs          its length, so in it a
                                                channel's span can exceed
                                                the quantum. That channel
                                                can lose its slot at the
                                                quantum end or miss one
                                                transfer. From the next
                                                quantum the rule holds.
Statistics update and APB read of it            Old or new value
Event and IRQ_STATUS clearing write             Bit stays set
Readback and an engine on one memory            The engine first; the read
                                                waits (section 7.1)
Readback and a copy on one memory               The copy first; the read
                                                returns the element as it
                                                was before or after the copy
Readback and the scrubber or an injection on    The readback first; the
one memory                                      element is read as it was
                                                before or after the scrub
                                                write or the injection
START write in the cycle in which the           Refused with PSLVERR while
injection ends                                  BUSY still reads as set;
                                                software waits for BUSY to
                                                clear before a START
Counted read and an ECC_CLEAR write in one      The read is kept or cleared
cycle                                           (section 11.4)
Readback and an engine read of one memory in    Either order in the error
the error log                                   log (section 11.4)
A frame's last beat and the tick in one cycle   The frame belongs to the
                                                period that the tick ends
A frame's last beat and a read of its event,    The read can return the
count or IRQ_STATUS bit                         state from before the frame
                                                until the frame has been
                                                checked, which takes a few
                                                cycles after the last beat
Receive-in and send-in of one channel           Independent; the order is
                                                free
=============================================== ============================

11. Error correction
====================

11.1 Code
---------

The foreground, park, history and background memories store every word with
check bits. A word is cut into 32-bit data groups, and each group is stored as
a 39-bit codeword of a Hsiao single-error-correcting, double-error-detecting
code. The stored words are listed below.

============ ========= ========= ============== ================================
Memory       Data bits Codewords Stored bits    Data group g
============ ========= ========= ============== ================================
Foreground   256       8         312            Taps 2g and 2g+1
Park         256       8         312            Taps 2g and 2g+1
History      128       4         156            Samples 2g and 2g+1
Background   384       12        468            Bits 32g+31:32g of the 16 taps
============ ========= ========= ============== ================================

Codeword g of a stored word holds data bits 32g+31:32g in stored bits
39g+31:39g and its check bits c6 to c0 in stored bits 39g+38:39g+32 (check bit
j in stored bit 39g+32+j). The data layout inside a word is that of the
Stint-LEC Microarchitecture document, section 2.

Each data bit i (0 to 31) has a 7-bit column h(i), the i-th value in
ascending order of the 7-bit values with exactly three bits set (0x07, 0x0B,
0x0D, 0x0E, 0x13 and so on, up to 0x62; the three largest values 0x64, 0x68
and 0x70 are not used). Check bit j of a group d is the XOR of every data bit
d(i) whose column has bit j set. Check bit j itself has the column with only
bit j set.

On a read the syndrome is s = c' XOR c(d'), where d' and c' are the stored data
and check bits and c(d') is the check computed from d'. The outcome of one
codeword is listed below.

===================================== ====================================
Syndrome                              Outcome
===================================== ====================================
Zero                                  Clean
Equal to h(i)                         Corrected, data bit i inverted
One bit set                           Corrected, data unchanged (check bit)
Any other value                       Uncorrectable
===================================== ====================================

A word is uncorrectable when any of its codewords is, corrected when at least
one codeword is corrected and none is uncorrectable, and clean otherwise. One
flipped stored bit in a codeword is always corrected and two are always
detected. Three or more can be taken for one.

11.2 Reads
----------

Every read of valid data is decoded. A corrected word is returned corrected,
so every result of the block stays exactly that of the error-free block. An
uncorrectable word is returned as zero in full, to every reader, and no
validity flag changes. The effect on each reader is listed below.

=================== ============================================================
Reader              Uncorrectable word
=================== ============================================================
Replica, FG word    The 16 taps count as zero in the replica of the frame.
Replica, history    The eight samples count as zero in the replica of the frame.
Background, BG word The sweep updates the 16 taps from zero and writes them back
                    with fresh check bits. The slot's interval is spoiled.
Background, history The eight samples enter the slot's window as zero in every
                    use of that period (updates, output, input power). The
                    slot's interval is spoiled, and its next frame starts with
                    a power sweep, as after a slot reset but keeping its
                    pending step and gain.
Warm read (park)    The 16 taps enter the slot as zero, and the slot's interval
                    is spoiled.
Transfer (BG word)  The foreground word is written as zero.
Readback            The element reads as zero with PSLVERR (section 7.6).
Scrubber            The word is left as it is.
=================== ============================================================

A spoiled interval does not qualify, as after a model reset (section 6.6), and
the count of qualifying intervals returns to zero. A slot whose window
reads an uncorrectable history word in every period is spoiled and runs the
power sweep in every period.

Reads of invalid data return zero and are neither decoded nor counted. Data
is invalid as listed below, where the written tail of a region is the channel's
applied TAIL for the foreground and park memories, and for a background slot
the TAIL of its channel when its background became valid.

=========== ===================================================================
Memory      Invalid word
=========== ===================================================================
Foreground  FG-valid clear, or word at or above 4 x the written tail
Park        Park-valid clear, or word at or above 4 x the written tail
History     Lag at or above the channel's fill count
Background  Slot not valid, or word at or above 4 x the written tail
=========== ===================================================================

11.3 Reads per period
---------------------

Each decoded read counts once. The reads that the engines make in a period
are listed below, for a tail of T (TAIL x 64 taps, W = 4 x TAIL words). They
are made in PROCESS, except the transfer reads in BOUNDARY.

========================== ====================================================
Reader                     Reads
========================== ====================================================
Replica, per enabled       With FG-valid set: foreground words 0 to W - 1 and
channel                    history lags 0 to 2 x W, once each. None with
                           FG-valid clear.
Background, per occupied   History lags 0 to 2 x W once, and in each of the
slot                       eight sweeps background words 0 to W - 1 once. A
                           slot with its warm flag reads sweep 0 from the park
                           region of its channel instead. The power sweep reads
                           no coefficients.
Transfer                   Background words 0 to W - 1 of the slot, once each
Readback                   One word per element read
Scrubber                   One word per valid address visited (section 11.5)
========================== ====================================================

A corrected background word is rewritten with fresh check bits by the sweep
that reads it, and so is counted once. A history word is rewritten by the
COMMIT that reuses its place, 129 periods after it was written, so an error
in history is counted in every period until then. A foreground or park word
is rewritten only by a transfer, by the slot's sweep 7 (park) or by the
scrubber.

11.4 Error log
--------------

The block keeps a log for each of the four memories, in registers ECC_COUNT
and ECC_CAPTURE (section 7.2). ECC_COUNT holds the number of corrected reads
and of uncorrectable reads, each saturating at 65,535. ECC_CAPTURE holds the
first error read since the log was cleared, of either kind, and keeps it until
a clear. Its fields are listed below.

======= ============= =========================================================
Bits    Field         Meaning
======= ============= =========================================================
[31]    VALID         An error has been captured
[30]    UNCORRECTABLE The word was uncorrectable (else corrected)
[28:20] INDEX         Channel (foreground, park, history) or slot (background)
[19:12] WORD          Word in the region, or history lag in words at the
                      time of the read (0 newest)
[11:8]  CODEWORD      Lowest codeword of the word with the outcome of the word
[6:0]   SYNDROME      Syndrome of that codeword
======= ============= =========================================================

A write of ECC_CLEAR with bit m set clears ECC_COUNT and ECC_CAPTURE of memory
m. A read counted in the same cycle as the clear is either kept or cleared. A
write with bits 3:0 clear does nothing.

Every corrected read sets IRQ_STATUS bit ECC_CORRECTED, and every
uncorrectable read sets ECC_UNCORRECT, also when the count has
saturated. Nothing is pushed into the event FIFO.

Reads of one memory are logged in the order they are made. The engines read
the foreground, park and background memories in the fixed order of section
11.3 (channels and slots ascending, words ascending within a region), so the
capture of each is given by its first error in that order. History is read by
both engines during PROCESS, and the order between their reads is free, so
with errors in two history words in one period the capture can hold either.
The order between a readback and an engine read of one memory is free, and so
is the order between memories.

11.5 Patrol scrubber
--------------------

The foreground and park memories are written only by transfers and by sweep
7, so a scrubber walks both. It runs only in IDLE. In each IDLE it visits the
next SCRUB_WORDS addresses of the foreground memory and the same addresses of
the park memory, from a pointer that starts at zero after reset, in address
order (channel x NUM_TAPS / 16 + word), wrapping after the last address. A
visited address counts whether or not it holds valid data, and only a valid
word is read. A corrected word is written back corrected, and an uncorrectable
word is left as it is. Scrub reads are logged as any read.

The IDLE from the end of the initialization stream to the first tick makes
no visits and takes no injection, so the pointer is zero at the first IDLE
that follows a BOUNDARY. SCRUB_WORDS is sampled in the first cycle of IDLE. A
SCRUB_WORDS of zero
disables the scrubber. The visits of one IDLE take at most 8 x SCRUB_WORDS +
32 cycles, plus the cycles that readback takes from the two memories. Visits
are started only in IDLE, so an IDLE that ends early leaves the rest of its
visits undone, and the pointer stays at the first address not visited. A
period whose BOUNDARY is followed straight by the COMMIT of a held tick has no
IDLE and makes no visits. Every scrub write lands before the next COMMIT ends.

11.6 Error injection
--------------------

Software can flip stored bits to test the code and the log. A write of
INJECT_CTRL with START set takes a copy of INJECT_ADDR and INJECT_BITS and
sets BUSY in the cycle in which the write completes (PREADY high). The
injection is carried out in the first IDLE whose first cycle comes at or after
that cycle (a START completed later in an IDLE waits for the IDLE of the next
period), and
within its first 8 cycles plus the cycles that readback takes from the
memory, the block reads the stored
word without decoding it, inverts the named bits (each enabled position once,
so two equal positions invert one bit), writes it back with every other bit,
check bits included, unchanged, and clears BUSY. It does this ahead of the
scrub visits of that IDLE, and the raw read is neither decoded nor counted.
An injection that an IDLE ends before its write completes in the COMMIT that
follows, ahead of every history write of that COMMIT. BUSY stays set while no
IDLE comes. A START write while BUSY is set, or with
an index, word or enabled bit position outside the memory, is refused with
PSLVERR and changes nothing. INJECT_ADDR and INJECT_BITS themselves accept
every value, so such a target is refused only at START.

One bit makes a corrected error in its codeword, two bits in one codeword an
uncorrectable one, and two bits in different codewords two corrected ones.
The word is named by memory, index (channel or slot) and word, for history
by lag in words of eight samples at the time of the injection (0 newest,
where RB_ADDR counts history lags in samples). An injection into invalid
data has no visible effect, because every word is written before its data
becomes valid again. An injection into history lag 128 is overwritten by the
next COMMIT.
