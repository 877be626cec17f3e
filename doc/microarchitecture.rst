==========================================
Stint-LEC Microarchitecture
==========================================

1. Structure
============

Stint-LEC is frame-synchronous. A sequencer inside slec_sched starts each phase
of a period and waits for the done signal of every unit before the next. All
traffic that changes a model happens in BOUNDARY, so the engines never see a
half-written model. Per-channel and per-slot state lives in single-port RAMs
behind wrappers, and bulk work is done by streams that touch one word or one
channel per cycle.

The units are listed below. Each is a directory under rtl/ with one module per
file and a file list of its own.

============ ===============================================================
Unit         Job
============ ===============================================================
slec_ingress Frame assembly for both streams, G.711 expansion, DC-blocking
             filter, three banks per stream, history commit, events
slec_mem     Foreground, park, history and background memories, arbitration,
             validity flags, copy engine, readback
slec_fg      Foreground convolution, replica subtraction, e_f level
slec_bg      NLMS and IPNLMS background adaptation in the slots
slec_xfer    Interval levels, transfer conditions, ERL and ERLE
slec_sched   Frame timer, phase sequencer, slot allocation
slec_csr     APB4 slave, configuration passes, statistics, interrupts
slec_egress  Bypass, mute, G.711 compression, send-out
slec_dtd     Near-end and echo-path-change detection
slec_nlp     Residual echo suppression and comfort noise
slec_tone    Single-tone disabler with phase-reversal detection
slec_top     Instances and wiring only
============ ===============================================================

The shared widths, formats and encodings are in ``rtl/include/slec_defs.vh``.

2. Memories
===========

The memories at full size are listed below. Every one is a single-port RAM
wrapper (``slec_ram_sp``) that is tiled onto ASAP7 fakeram macros for
synthesis and modelled behaviourally for simulation.

============= ====================== ===== ===================================
Memory        Contents               Word  Words
============= ====================== ===== ===================================
Foreground    512 x 1,024 x 16 b     256 b 64 per channel, tap 16k+j in
                                           bits 16j+15:16j of word k
Park          512 x 1,024 x 16 b     256 b same as foreground
History       512 x 1,032 x 16 b     128 b 129 per channel, oldest sample
                                           in bits 15:0
Background    256 x 1,024 x 24 b     384 b 64 per slot, two banks by word
                                           parity, tap 16k+j in bits
                                           24j+23:24j
============= ====================== ===== ===================================

The park memory gives every channel a region of its own. While a channel
holds a slot, slec_bg writes the slot's background model into that region,
rounded to Q1.15, in the last sweep of every frame. The region therefore
holds the model as it stood at the end of the last PROCESS, and adaptation
progress survives an eviction without a copy, whether or not the channel's
foreground is valid. The first sweep of a newly granted slot reads the park
region of its channel in place of the background memory (section 6.11).

History is circular with one global head. The history word address is
``channel * 129 + word``. A COMMIT writes the frame of every channel into word
``(head + 1) mod 129`` and then advances the head, so after the commit of frame
p lag 0 holds x(8p) to x(8p+7) and lag 128 holds x(8p-1024) to x(8p-1017).

Validity is kept in flags, never by clearing memory. The flags are FG-valid,
park-valid and the history fill count per channel, and BG-valid per slot. A
read of invalid data returns zero: an FG word with FG-valid clear, a park word
with park-valid clear, a history word at a lag at or above the fill count, and
a BG word with BG-valid clear.

3. Shared formats
=================

The fixed-point formats are listed below.

================== ========== ==============================================
Quantity           Format     Note
================== ========== ==============================================
Sample x, z, e     Q15 int16  After expansion and filtering
FG coefficient     Q1.15      16 bits
BG coefficient     Q1.23      24 bits
FG accumulator     48 bits    Sum of Q15 x Q1.15 products, exact
Frame level        19 bits    Sum of eight absolute samples
Interval level     28 bits    Sum of up to 512 absolute samples
Transfer rounding  Q1.23 to   (b + 128) >> 8, saturated to 16 bits
                   Q1.15
Warm load          Q1.15 to   h << 8
                   Q1.23
================== ========== ==============================================

4. Internal interfaces
======================

4.1 Initialization stream
-------------------------

slec_csr drives ``init_busy`` high from reset until the stream ends, and
``init_valid`` with ``init_index`` for NUM_CHANNELS cycles. Every unit writes
the reset state of channel ``init_index`` and, when ``init_index`` is below
NUM_SLOTS, of that slot. The sequencer holds the frame timer while
``init_busy`` is high.

4.2 Sequencer and banks
-----------------------

The sequencer owns the bank indices. Each stream has three banks. The signals
from the sequencer are listed below.

===================== ==== =================================================
Signal                Bits Meaning
===================== ==== =================================================
seq_tick              1    Tick (equals frame_tick)
seq_rx_start          1    Start the reception pass for the new fill banks
seq_rx_rin_bank       2    Receive-in fill bank from this tick
seq_rx_sin_bank       2    Send-in fill bank from this tick
seq_apply_start       1    Start a COMMIT configuration pass
seq_apply_rin_bank    2    Receive-in bank whose reception tags apply
seq_hist_start        1    Start a history commit pass
seq_hist_kind         2    FRAME, LOST (no levels) or SILENT (zeros)
seq_hist_rin_bank     2    Receive-in bank to commit
seq_process_start     1    Start PROCESS
seq_process_sin_bank  2    Send-in bank read during PROCESS
seq_boundary_start    1    Start BOUNDARY
seq_quantum_end       1    This BOUNDARY ends a quantum (level)
seq_frame_lost        1    A period was lost since the last PROCESS (level
                           from COMMIT to BOUNDARY)
seq_phase             2    Current phase
seq_overrun           1    Pulse, a tick was held
seq_lost              1    Pulse, a period was lost
===================== ==== =================================================

The done inputs are ``rx_done`` (csr and ingress), ``apply_done`` (csr),
``hist_done`` (ingress, delayed 16 cycles inside slec_sched), ``process_done``
(AND of the NLP's done, which follows fg, and bg), and ``boundary_done`` (AND
of xfer, sched allocation and the copy engine). The delay of ``hist_done`` lets
the tone disabler and the detector deliver the last frame beat of the pass
(11 cycles after ingress) before PROCESS starts, because the NLP reads those
beats. A COMMIT runs its steps in order: for a lost period kept, an apply pass
and a LOST history pass; then one SILENT history pass per further lost period;
then an apply pass and a FRAME history pass for the period to process. For a
tick taken in IDLE the reception pass comes first, so a COMMIT with no lost
period runs three passes of NUM_CHANNELS cycles, and its FRAME pass waits
while csr takes its LATE and MISSING events (interface specification, section
5.3, gives the length).

csr never receives overlapping passes. A reception pass whose banks are free
goes before an apply pass, so the apply pass of a tick taken in IDLE starts
after ``rx_done``. A reception pass is deferred while its new receive-in fill
bank is still being committed (a kept bank before its LOST pass, a process
bank before its FRAME pass). ``seq_rx_rin_bank`` and ``seq_rx_sin_bank`` change
in the cycle after the tick and are valid with ``seq_rx_start``. The other
bank and kind outputs are valid with their start pulse. The first tick after
reset commits banks that had no reception pass, so csr and ingress must hold
reset state that reads as a period in which no channel was enabled.

4.3 Reception pass (csr to ingress)
-----------------------------------

At every tick csr reads the shadow of each channel in order and sends
``rxcfg_valid``, ``rxcfg_channel``, ``rxcfg_enable``, ``rxcfg_law``,
``rxcfg_hpf`` and ``rxcfg_new_call``, with ``rxcfg_last`` on the last channel.
It records the same fields and GROUP as the tags of ``seq_rx_rin_bank``, and in
the first cycle of the pass it copies the eight reservations into a register of
that bank. No APB write is granted from the cycle the pass starts until its
last write-back, and GROUP_RESERVE writes wait for the same grant as CH_CTRL
writes. Ingress clears the channel's present bits in its new fill banks, stores
the tags, zeroes the filter state on a new call, and keeps TREADY low until it
has handled ``rxcfg_last`` and has stored every frame that ended before the
tick. It then pulses ``rx_done``. ``seq_rx_start`` may come later than
``seq_tick``.

A tick that arrives after the tick of a pass and before the cycle of its
``rx_done`` meets that pass. The sequencer counts a lost period for it and
requests no pass, and ingress ignores it, because its own ``rx_busy_reg`` is
set in exactly those cycles. The pass still ends and opens the ports, and the
receivers neither close a bank nor flag an open frame late. A tick in the
cycle of ``rx_done`` is taken by both units.

4.4 Apply broadcast (csr to every unit)
---------------------------------------

In each apply pass csr sends one channel per cycle with no backpressure:
``apply_valid``, ``apply_channel``, ``apply_cfg`` (``SLEC_CFG_W`` bits laid
out as the ``SLEC_CFG_*`` positions), ``apply_new_call``,
``apply_tail_change`` and ``apply_last``. ENABLE, LAW, GROUP and the new-call
flag come from the reception tags of ``seq_apply_rin_bank``, and every other
field comes from the shadow. With the first beat ``group_reserve`` takes the
reservations recorded for that bank, so slec_sched always sees a group layout
that the shadow held at one instant. Each unit keeps its own copy of the
fields it uses.

4.5 History commit (ingress to mem)
-----------------------------------

Ingress writes one word per channel in channel order with ``hist_wr_valid``,
``hist_wr_ready``, ``hist_wr_channel`` and ``hist_wr_data`` (128 bits), then
pulses ``hist_advance`` after the last write is accepted. The word of a channel
that is not enabled is zero. mem writes at ``(head + 1) mod 129``, increments
the fill count of enabled channels (saturating at 129) and advances the head on
``hist_advance``. A new call or a tail change in the apply broadcast clears the
fill count before the channel's write of the same step.

4.6 Send-in read ports (ingress to engines)
-------------------------------------------

Ingress serves two request ports, ``fg_sin_*`` and ``bg_sin_*``, from the
send-in bank ``seq_process_sin_bank``. A request carries a channel. The
response, in request order, carries ``z`` (filtered, 128 bits), ``raw`` (as
received, 128 bits, foreground port only) and the frame flags. The foreground
port has priority. The response comes two cycles after the request is accepted,
and the two ports together take one request per cycle.

4.7 Foreground memory ports (fg to mem)
---------------------------------------

The foreground engine has three request ports with a fixed latency of
``SLEC_FG_RD_LAT`` cycles and no backpressure: ``fg_fgv_req`` (channel, returns
FG-valid), ``fg_coef_req`` (channel, word 0 to 63, returns 256 bits) and
``fg_hist_req`` (channel, lag 0 to 128, returns 128 bits). mem serves them
ahead of every other requester. History must not be requested during COMMIT
(section 9.1).

4.8 Cancelled frames (fg to egress)
-----------------------------------

``cf_valid``, ``cf_ready``, ``cf_channel``, ``cf_data`` (e, 128 bits),
``cf_raw`` (128 bits), ``cf_flags``, ``cf_law``, ``cf_bypass`` and ``cf_mute``.
A frame is one transfer. slec_nlp sits on this stream between slec_fg and
slec_egress (section 12), and low ``cf_ready`` stalls the foreground engine.

4.9 Frame statistics
--------------------

``fst_valid``, ``fst_channel``, ``fst_source`` and ``fst_level`` carry the
level of one frame: X and Z from ingress during the FRAME history pass, EF from
fg and EB from bg during PROCESS. There is no backpressure. Ingress sends X
and Z of a channel in one strobe (``fst_x_level`` and ``fst_z_level``), once
per enabled channel. The same strobe carries the eight filtered samples
behind each level in ``fst_x_data`` and ``fst_z_data`` (128 bits each,
sample 0 in bits 15:0).

The ingress strobe passes through slec_tone and then slec_dtd, which add
their flags, and reaches slec_xfer as ``dtd_fst_*``. slec_tone analyses the
frames during the FRAME history pass of COMMIT, alongside the history commit,
and forwards each strobe three cycles later with the channel's tone-disabled
state (section 13). The EF and EB strobes go to slec_xfer and slec_dtd
directly.

4.10 Events and statistics
--------------------------

Ingress sends frame events to csr on ``ev_valid``, ``ev_ready``,
``ev_channel``, ``ev_stream`` and ``ev_code``. The LATE and MISSING events of a
period are raised by its history pass in channel order, receive-in first. A
FRAME pass raises those of both streams. A LOST pass raises those of receive-in
only, as section 5.4 of the interface specification requires. The send-in
bank of the kept period is refilled at the lost tick, and its flags go with
it. A SILENT pass raises none. Other units send statistics on
``stat_valid``, ``stat_ready``, ``stat_channel``, ``stat_id`` and
``stat_value`` (32 bits); a value replaces the register, except SLOT_TIME and
XFER_COUNT, which are incremented by it. A nonzero XFER_COUNT update also
raises the TRANSFER event of its channel (stream 0). A STATE update carries a
whole ST_STATE image, of which csr keeps only the bits owned by the sending
port (``SLEC_STATE_MASK_*``): class, holding and slot from slec_sched, FG-valid
and park-valid from slec_mem (``mem_stat_*``), and the hangover bit from
slec_xfer. The event stream accepts every code of section 7.5 of the interface
specification, so PATH_CHANGE and TONE events can be merged into it. csr takes
one event per cycle while consecutive events belong to one channel, and at
least one every two cycles otherwise.

4.11 Readback
-------------

csr sends ``rb_req_valid``, ``rb_req_ready``, ``rb_req_kind``,
``rb_req_index`` and ``rb_req_element`` to mem, which returns
``rb_rsp_valid`` and ``rb_rsp_data`` (24 bits, sign-extended by csr). mem
serves readback after every engine. A response with ``rb_rsp_error`` set
completes the read with zero and PSLVERR, and the element field steps as
after any response.

4.12 Slots, copies and classes
------------------------------

These interfaces connect the adaptation units and are listed below.

=============== ============= ==============================================
Interface       From, to      Fields
=============== ============= ==============================================
slot stream     sched, bg     slot, channel, reset flag, warm flag, last;
                              valid/ready, sent at PROCESS start in slot
                              order
grant, release  sched, xfer   channel, slot
copy command    xfer, sched,  kind (TRANSFER, CLEAR), channel, slot, tail;
                mem           valid/ready, queued, done per command
class update    csr, xfer,    channel, urgent reason, activity
                dtd, tone,
                sched
bg memory       bg, mem       coefficient read (slot, word, warm flag,
                              channel), coefficient write (slot, word, 384
                              bits, park flag, channel), set BG-valid, set
                              park-valid, history read (channel, lag)
flag clears     sched, mem    clear BG-valid (slot), clear park-valid
                              (channel), pulses of the apply pass
=============== ============= ==============================================

5. Foreground engine
====================

5.1 Operation
-------------

slec_fg forms the replica and the error e_f of every enabled channel once per
period, as section 6.3 of the Stint-LEC Interface Specification defines them.
At ``seq_process_start`` it reads its own channel table in channel order, one
channel per cycle, and every enabled channel becomes a job. ``fg_done`` pulses
once the frame of the last job has been accepted on ``cf_*`` and its level has
been sent, and also in a period with no enabled channel.

A job first sends the send-in request and the FG-valid query. With FG-valid
clear no coefficient or history word is read and y is zero. The MAC array then
loads zeros into both operand registers, because the word queues hold no word
of that job and their heads may never have been written. Otherwise, for a
tail of T blocks (L = 64 T taps), the engine reads coefficient words 0 to
4 T - 1 and history lags 0 to 8 T, and the MAC array runs 32 T cycles. In cycle
j the 16 lanes multiply taps 2j and 2j+1 with a window of nine samples, so that
output o takes x(8p+o-2j) and x(8p+o-2j-1), and two older samples shift into
the window. A coefficient word lasts eight cycles and a history word four.

The stages work on consecutive jobs at the same time. The address generator
runs ahead of the MAC array by the depth of its word queues, so the first
words of the next channel arrive while the current one finishes. The
accumulators hand their sums to a second bank in the last cycle of a job, and
the next job starts in the following cycle. In steady state a channel-frame
therefore takes 32 T cycles, and a channel with FG-valid clear takes one. When
four frames wait for ``cf_ready``, no new job starts until one is accepted.

The queues hold two coefficient words and four history words. A word is
requested in the cycle after a pop frees its place and is counted in the queue
``SLEC_FG_RD_LAT`` + 3 cycles after that pop. Inside a job this leaves 16
cycles for either queue. At a job boundary the second history word of the next
job follows the pop made 12 cycles before that job starts, so the overlap hides
a read latency of up to 9 cycles, against the 5 of slec_mem. The checker
asserts this bound and that a running job never waits for a word.

5.2 Ports
---------

The ports besides ``clk`` and ``rst_n`` are listed below. CH is the width of a
channel number.

======================= ========= ==== ========================================
Port                    Width     Dir  Description
======================= ========= ==== ========================================
init_valid, init_index  1, CH     in   Initialization stream (section 4.1)
apply_*                           in   Apply broadcast (section 4.4). ENABLE,
                                       LAW, BYPASS, MUTE and TAIL are kept.
seq_process_start       1         in   Start of PROCESS
fg_done                 1         out  Pulse, every enabled channel is done
fg_busy                 1         out  High from ``seq_process_start`` to
                                       ``fg_done``
fg_sin_req_*            1, 1, CH  out, Send-in request (valid, ready,
                                  in,  channel)
                                  out
fg_sin_rsp_*            1, 128,   in   Send-in response (valid, z, raw,
                        128, 4         flags), in request order, any latency
fg_fgv_req_*            1, CH     out  FG-valid query (section 4.7)
fg_fgv_rsp_*            1, 1      in   FG-valid response
fg_coef_req_*           1, CH, 6  out  Coefficient word request (section 4.7)
fg_coef_rsp_*           1, 256    in   Coefficient word response
fg_hist_req_*           1, CH, 8  out  History word request (section 4.7)
fg_hist_rsp_*           1, 128    in   History word response
cf_*                                   Cancelled frame (section 4.8)
fst_valid, fst_channel  1, CH     out  e_f frame level of a channel
fst_level               19        out  Sum of the eight values of abs(e_f)
======================= ========= ==== ========================================

The new-call and tail-change flags of the apply broadcast are not used,
because slec_mem keeps FG-valid and the history fill count. The channel table
is written only by the initialization stream and the apply broadcast, and
PROCESS must not overlap either of them.

5.3 Pipeline
------------

The pipeline stages from the operand registers to the frame level are listed
below.

=========== ==============================================================
Stage       Work
=========== ==============================================================
Operands    Window of ten samples (one waits to shift in) and two taps
Multiply    16 products of 16 x 16 bits
Pair sum    8 sums of two products, 33 bits
Accumulate  8 accumulators of 48 bits, copied to the result bank on the
            last cycle of a job
Round       Bits 47:15 of the sum plus bit 14
Subtract    sat16 of the replica, then z minus the replica
Error       sat16 of the difference, written to the cancelled-frame queue,
            and its magnitude
Level       Three adder stages to the 19-bit sum
=========== ==============================================================

5.4 Measured capacity
---------------------

The unit testbench (``test_fg_8ch_1024`` and ``test_fg_16ch_256`` in
``dv/tests/fg``) measures PROCESS with every channel enabled at the longest
tail of the build, FG-valid set and no backpressure. The results are listed
below.

============ ====== ============= ====================== =================
Channels     Taps   PROCESS       Per channel-frame      Steady state
============ ====== ============= ====================== =================
8            1,024  4,127 cycles  515.9 cycles           512 cycles
16           256    2,079 cycles  129.9 cycles           128 cycles
============ ====== ============= ====================== =================

The steady-state figure is the largest spacing between consecutive accepted
frames. Copy traffic is not included. Only the fill at the start of PROCESS
depends on the read latency, which it contains twice (the FG-valid query, then
the first words).

6. Background engine
====================

6.1 Operation
-------------

slec_bg adapts the background model of every occupied slot once per period.
At ``seq_process_start`` slec_sched streams every slot in slot order, and
slec_bg takes each occupied slot in turn. Unoccupied slots are accepted at one
per cycle and skipped. ``bg_done`` pulses once every slot of the stream has
been accepted and every occupied slot has finished, including a period with no
occupied slot.

Work on a slot is split between a prefetch stage and the sweep engine, which
run concurrently on different slots. The prefetch stage reads the channel
configuration and the slot state, requests the send-in frame z and loads the
history window of the channel into the free half of a double-buffered window
memory. The sweep engine then runs eight sweeps, one per sample of the frame,
over the coefficient words of the tail. A slot that was reset first gets one
power sweep, and so does a slot whose window read an uncorrectable history
word in its previous frame.

A sweep for sample n = 8p + k reads every coefficient word of the tail once,
one word a cycle, and for the 16 taps of each word, in 16 lanes:

1. applies the pending update of sample n - 1,
2. accumulates y_b(n) from the updated coefficient,
3. accumulates L1 and Q from the updated coefficient,
4. writes the updated word back.

Between sweeps the step of sample n is formed from e_s(n), the input power and,
for IPNLMS, the gain factor. The step of sample 8p + 7 is kept in the slot
state and applied in the first sweep of the next period.

6.2 Ports
---------

The ports besides ``clk`` and ``rst_n`` are listed below. CH_W and SL_W are
the widths of a channel and a slot number.

======================= ========= ==== ========================================
Port                    Width     Dir  Description
======================= ========= ==== ========================================
init_valid, init_index  1, CH     in   Initialization stream (section 4.1)
apply_*                           in   Apply broadcast (section 4.4). MU, A,
                                       FLOOR, TAIL and IPNLMS are kept.
seq_process_start       1         in   Start of PROCESS
seq_frame_lost          1         in   Every occupied slot counts as reset
bg_done                 1         out  Pulse, the period's slots are finished
bg_busy                 1         out  High from ``seq_process_start`` to
                                       ``bg_done``
slot_valid, slot_ready  1, 1      in,  Slot stream handshake
                                  out
slot_index              SL        in   Slot number
slot_channel            CH        in   Channel that holds the slot
slot_occupied           1         in   The slot holds a channel
slot_reset              1         in   The slot was reset since its last
                                       period
slot_warm               1         in   Sweep 0 reads the park region of the
                                       channel
slot_last               1         in   Last slot of the stream
bg_sin_req_*            1, CH          Send-in request (valid, ready,
                                       channel)
bg_sin_rsp_*            1, 128,   in   Send-in response (valid, z, flags),
                        4              in request order
bg_hist_req_*           1, CH, 8       History request (valid, ready,
                                       channel, lag)
bg_hist_rsp_*           1, 128, 1 in   History response (valid, data, error),
                                       in request order
bg_coef_rd_req_*        1, SL, 6, out  Coefficient read (valid, slot, word,
                        1, CH          warm, channel)
bg_coef_rd_rsp_*        1, 384, 1 in   Read data and error flag,
                                       ``SLEC_BG_RD_LAT`` (5) cycles after the
                                       request
bg_coef_wr_*            1, SL,    out  Coefficient write (valid, slot, word,
                        6, 384,        data, park, channel), every field
                        1, CH          from a flop
bg_bgv_set_*            1, SL, 5  out  Set the BG-valid bit of a slot (valid,
                                       slot, TAIL of its channel)
bg_parkv_set_*          1, CH     out  Set the park-valid bit of a channel
fst_valid, fst_channel  1, CH     out  e_b frame level of a channel
fst_level               19        out  Sum of the eight values of abs(e_b)
fst_error               1         out  With ``fst_valid``, the slot-frame read
                                       an uncorrectable word
======================= ========= ==== ========================================

The send-in flags are not used. A missing frame arrives as silence.

6.3 State
---------

The per-slot state is listed below. The initialization stream writes it to
zero, and a slot reset acts as described in section 6.10.

============ ====== =========================================================
Field        Bits   Meaning
============ ====== =========================================================
P            48     Input power P(8p + 7) of the last processed sample
S_M          16     Pending step mantissa, signed
S_SH         6      Pending step shift
G_M          16     Gain factor mantissa (IPNLMS_EN builds)
G_SH         6      Gain factor shift (IPNLMS_EN builds)
P_STALE      1      The last window read an uncorrectable history word
============ ====== =========================================================

Each channel keeps MU, A, FLOOR, TAIL and the IPNLMS bit from the apply
broadcast (reset values 128, 0, 16, NUM_TAPS / 64 and 0). A build without
IPNLMS_EN treats the IPNLMS bit as clear. The tail is L = 64 TAIL taps, or
W = 4 TAIL words.

6.4 Notation
------------

All quantities are integers. ``>>`` is an arithmetic shift right (floor),
``abs`` is exact (abs(-32,768) is 32,768), and the helpers below are used
throughout.

=================== =========================================================
Helper              Definition
=================== =========================================================
sat16(v)            v limited to -32,768 .. 32,767
sat24(v)            v limited to -2^23 .. 2^23 - 1
rs(v, s)            (v + 2^(s-1)) >> s for s > 0, v for s = 0, and
                    v x 2^-s for s < 0
rnd16(h)            sat16((h + 128) >> 8), the Q1.23 to Q1.15 rounding
lz(v)               floor(log2(v)) for v > 0
=================== =========================================================

x(n) and z(n) are the receive-in and send-in samples of the channel, as
section 6.3 of the Stint-LEC Interface Specification defines them. h(i) is
tap i of the background model in Q1.23.

6.5 Sweep arithmetic
--------------------

Sweep n applies the pending step s = (S_M, S_SH) with the gains of the
previous sweep. For every tap i below L, with u = x(n-1-i) and f = x(n-i)::

    p1  = S_M * u
    ho  = rnd16(h(i))                           (coefficient as read)
    g   = min(65535, 4 (8 - A) + min(65535, (G_M * abs(ho)) >> G_SH))
    d   = rs(p1, S_SH)                          (NLMS)
    d   = rs(rs(p1, 15) * g, S_SH - 9)          (IPNLMS)
    h'  = sat24(h(i) + d)
    hr  = rnd16(h')

The gain g is in UQ10.6, so NLMS is the gain 1 and uses the narrower path. h'
is written back. The sweep then forms::

    acc  = sum of hr * f
    res  = 2^22 + sum of (h' - 256 hr) * f
    y_b  = sat16((acc + 2^14) >> 15)
    e_b  = sat16(z(n) - y_b)
    y_s  = sat16((acc + (res >> 8)) >> 15)
    e_s  = sat16(z(n) - y_s)
    L1   = sum of abs(hr)
    Q    = sum of ((abs(hr * f) + 2^14) >> 15) * abs(f)

The filter product uses the coefficient rounded to Q1.15, so y_b is the
replica that the foreground would form after a transfer. Note that L1 and Q
are formed from the same rounded coefficient. The frame level sent on
``fst_level`` is the sum of abs(e_b) over the eight sweeps.

The step is formed from e_s instead, the error of the full Q1.23 model (y_s is
sum of h' f / 2^23, rounded). Adapting on e_b would hold the background within
about one Q1.15 step of the echo path and cost up to about a decibel of ERLE
(1.1 dB near 48 dB). The residual h' - 256 hr lies between -128 and 255, so
each lane forms it in 10 bits and multiplies it beside the Q1.15 product.

6.6 Input power
---------------

P is the running sum of x^2 over the tail, updated exactly for each sample::

    P(n) = P(n-1) + x(n)^2 - x(n-L)^2

A reset slot first runs a power sweep. It reads no coefficients and sets
P(8p) to the sum of x(8p-i)^2 for i below L. Sweep 0 of that period then uses
P(8p) without the update above.

6.7 Reciprocal
--------------

Every reciprocal is formed by recip(X) for X >= 1 below 2^48. It returns r,
close to 2^(16+b) / X, and b::

    b  = lz(X)
    m  = X >> (b - 15)   if b >= 15,  else X << (15 - b)
    r0 = T[(m >> 8) & 127]
    t  = 2^31 - m * r0
    r1 = r0 + ((r0 * (t >> 9)) >> 22)
    r  = min(r1, 65535)

The constant table is T[j] = floor(2^31 / (32,896 + 256 j) + 1/2), the
reciprocal of the middle of each interval, which is held in the RTL as
constants computed at elaboration. The error of r is below 2 units of the last
place.

6.8 Gain factor and normalization
---------------------------------

After every sweep the gain factor is formed from that sweep's L1 and the
channel's A and TAIL, whether or not the channel uses IPNLMS::

    (rL, bL) = recip(L1 + 16)
    G1       = (8 + A) * TAIL * rL
    ge       = max(0, lz(G1) - 15),   ge = 0 when G1 = 0
    G_M      = G1 >> ge
    G_SH     = max(0, 8 + bL - ge)

The constant 16 is the regularization eps / 2 in Q1.15 units. The normalizing
power of the step is N = P(n) for NLMS. For IPNLMS it is the gain-weighted
power of the next update, formed from P and Q::

    qe  = max(0, lz(Q) - 15),   qe = 0 when Q = 0
    c1Q = (G_M * (Q >> qe)) x 2^(1 + ge + qe - bL)       (floor)
    N   = min(2^48 - 1, (((8 - A) * P(n)) >> 4) + c1Q)

Normalizing by P alone would let a burst under a few large taps multiply the
error by 1 - mu g with g up to L / 32, and the background would diverge on
speech.

6.9 Step
--------

The step of sample n is formed from e_s(n) and D = max(N, max(FLOOR, 1) x
2^16). FLOOR = 0 therefore acts as FLOOR = 1::

    (r, b) = recip(D)
    a      = abs(MU * e_s(n))
    c      = lz(a)
    em     = a << (15 - c)   if c <= 15,  else a >> (c - 15)
    pr     = em * r
    mag    = pr >> 17,  sh = b - c - 1      if pr >= 2^31
    mag    = pr >> 16,  sh = b - c          otherwise
    mag    = 32,767,    sh = 0              if sh < 0
    S_M    = mag with the sign of e_s(n),   S_SH = sh

The step is zero (S_M = 0, S_SH = 0) when a = 0. With these values, h grows by
about mu e_s g x 2^23 / D for each x, and a step that would exceed 32,767 x
2^0 is held there.

6.10 Slot reset
---------------

A slot is reset when ``slot_reset`` is set in its stream entry, and every
occupied slot is reset while ``seq_frame_lost`` is high. A reset slot starts
with a zero pending step and a zero gain factor, and runs the power sweep
before sweep 0. Sweep 0 therefore applies no update, and the first gains that
take effect come from its own L1. After the last write of sweep 0 of a reset
slot, ``bg_bgv_set`` is pulsed for the slot with the TAIL of its channel, at
least eight cycles before the next read of that slot. slec_mem must apply the
bit to every later read.

A slot with P_STALE set also runs the power sweep before sweep 0, and sweep 0
uses the new P(8p) as after a reset. Its pending step and gain factor are kept,
and ``bg_bgv_set`` is not pulsed. P_STALE is saved with the slot state at the
end of every frame, so a window that reads an uncorrectable word in every
period runs the power sweep in every period.

6.11 Memory traffic
-------------------

A sweep reads words 0 to W - 1 in consecutive cycles and writes each word back
exactly 15 cycles after its read request. Reads and writes in one cycle
therefore always fall in opposite banks. The updated word passes one register
stage before ``bg_coef_wr_*``, because slec_mem encodes the write data before
its request register. Every sweep writes every word of the tail, changed or
not. The power sweep reads no coefficients.

The history window holds x(8p - L) to x(8p + 7). The prefetch stage requests
lags 0 to L / 8 in increasing order, one request a cycle, and accepts every
response as it arrives. It requests z of the next slot in the same period.

Every write of sweep 7 has ``bg_coef_wr_park`` set and carries the slot's
channel, so the word is also written to the park region of that channel at
the same word address. slec_mem rounds the word to 16 Q1.15 taps in one
register stage, as a transfer does, and writes the park memory one cycle
after the background memory. ``bg_parkv_set`` is pulsed for the channel in
the cycle after the last write of sweep 7.

A slot whose stream entry has ``slot_warm`` set reads sweep 0 from the park
region of its channel. Each read of that sweep has ``bg_coef_rd_req_warm``
set, and slec_mem returns the park word shifted left by 8, or zero without
park-valid, with the latency of a background read. The writes of sweep 0 go
to the background memory as usual, and ``bg_bgv_set`` follows the last of
them. A warm slot is always a reset slot, so its power sweep comes first.

The park memory is used only by slec_bg in PROCESS, and never in one cycle
for a read and a write. The last park write of sweep 7 reaches the park memory
16 cycles after the last read of that sweep, and the next read of the park
memory is at least one slot switch and one power sweep later.

A response with its error flag set carries zero data, which the engine uses
as it would any other word. A zero coefficient word is updated and written
back, and zero history samples enter the window. ``fst_error`` is set with the
slot's ``fst_valid`` when any history response of its window or any
coefficient response of its eight sweeps had the flag set. A history error
also sets P_STALE (section 6.10).

6.12 Timing
-----------

The cycle counts of the sweep engine are listed below. Once a slot has been
prefetched the engine waits for nothing else, because a prefetch of up to 129
words fits within one slot's sweeps. Only the first slot of a period waits for
its own prefetch.

==================================== ==========================================
Item                                 Cycles
==================================== ==========================================
Sweep 0 to 6, NLMS                   W + 44
Sweep 0 to 6, IPNLMS                 W + 46
Sweep 7, NLMS                        W + 49
Sweep 7, IPNLMS                      W + 51
Power sweep                          W + 21
Slot switch                          2
Slot-frame at 1,024 taps, NLMS       7 (64 + 44) + (64 + 49) + 2 = 871
Slot-frame at 1,024 taps, IPNLMS     7 (64 + 46) + (64 + 51) + 2 = 887
Slot-frame with a power sweep        one power sweep more (85)
==================================== ==========================================

The filter, residual and L1 sums are complete 21 cycles after the last read,
and Q two cycles later. Only IPNLMS uses Q, so an NLMS sweep starts its step
without waiting for it. The step takes 27 cycles after the sums. The next
sweep starts its reads 5 cycles before the step is ready, because the lanes
first use the step, the gains and the sample number in count 5 of the sweep.
Sweep 7 waits for its step, which is saved with the slot state.

The figures measured at the top level with 8 channels, 4 occupied slots and
1,024 taps are listed below per channel-frame for slec_fg and per slot-frame
for slec_bg, over the 98 periods of the slow runs
``test_adapt_capacity_fg_charged`` (NLMS) and ``test_adapt_capacity_ipnlms``
(every channel on IPNLMS) in ``dv/tests/top_adapt`` (``python3 -m pytest -m
slow dv/tests/top_adapt/test_top_adapt.py -k capacity_``). They were taken at
the read latency of 5 with no backpressure on the ports, and include the
unhidden prefetch of the first slot and the end of the period. Copy cycles are
the cycles in which the copy engine is not idle.

=================================================== ====== ====== ======== ========
Period                                              FG     FG     BG       BG
                                                    NLMS   IPNLMS NLMS     IPNLMS
=================================================== ====== ====== ======== ========
Average                                             372.9  372.9  922.0    936.9
Worst                                               515.8  515.8  1,003.0  1,019.0
Worst, with the copies of the run spread over it    518.5  518.8  1,008.6  1,025.1
Worst, with the copies of its own BOUNDARY charged  526.1  526.1  1,003.0  1,019.0
Target                                              560    560    1,100    1,100
=================================================== ====== ====== ======== ========

The runs made 29 (NLMS) and 32 (IPNLMS) transfers, and the copy engine was
busy for 2,154 and 2,370 cycles in all. The worst foreground frame with its
copies charged carries 83 copy cycles in both runs, and the worst background
frame has none in its own BOUNDARY. A slot-frame takes one cycle more per
sweep for the read latency of 5, and sweeps 0 to 6 overlap the step formation
by 5 cycles.
The unit test ``test_bg_capacity`` (four slots at 1,024 taps, two of them on
IPNLMS, every port always ready) measures 998 cycles per slot-frame in its
reset frame and 913 on average.

7. Transfer control
===================

7.1 Operation
-------------

slec_xfer decides when a background model is copied into its channel's
foreground. For every channel it sums the absolute values of x, z, e_f and
e_b over intervals of M = 64 x 2^MSEL samples (M / 8 frames), evaluates the
three conditions at the end of each interval and requests a transfer after D
consecutive qualifying intervals. At the same interval ends it reports ERL,
ERLE and the channel's class to slec_csr and slec_sched.

The x and z levels arrive from slec_dtd with three flags of the frame: near-end
speech, tone-disabled and echo path change. A tone-disabled frame spoils its
interval, and so does a near-end frame of a channel whose NEAR_GATE is set.
NEAR_GATE also spoils the interval of a frame whose background ERLE has fallen
abruptly (section 7.4). A path change ends a running hangover only when the
channel's PATH_HANG bit is set (``SLEC_CFG_PATH_HANG``, reset value 0). The bit
is clear after reset because the detector can declare a path change in double
talk when it misses the near-end speech, and ending the hangover then lets a
background model disturbed by that speech reach the foreground. With every flag
clear the transfer control behaves as it did without the detector.

The e_b level arrives from slec_bg with an error flag, set when the slot-frame
read an uncorrectable background, park or history word (section 14). The flag
spoils the interval, as a model reset does, so a background damaged in an
interval is never transferred at its end and the count of qualifying intervals
returns to zero.

The frame levels of one period arrive as strobes and are stored as they come,
one word per channel and source. Nothing is added at strobe time, so every
source can deliver one strobe a cycle. In every BOUNDARY an evaluation pass
then visits every channel in ascending order, one channel a cycle. It adds
the frame levels to the interval sums, evaluates the channels whose interval
ends in this frame and writes the state back. Evaluation results are queued
and sent on the output ports in channel order. ``xfer_done`` pulses once the
pass has finished and every queued output has been accepted, including a
BOUNDARY with no output.

Interval ends are staggered by channel number. Let F be the number of
BOUNDARY phases since reset, modulo 64 (F is 0 in the first BOUNDARY). The
interval of channel c ends in the BOUNDARY where (F + c) mod (M / 8) = 0.
Because M / 8 is a multiple of 8 for every MSEL, at most one channel in any
eight consecutive channels ends an interval in one BOUNDARY, whatever the
channels' MSEL values.

7.2 Ports
---------

The ports besides ``clk`` and ``rst_n`` are listed below. CH and SL are the
widths of a channel and a slot number.

===================== ====== ==== ============================================
Port                  Width  Dir  Description
===================== ====== ==== ============================================
init_valid            1      in   Initialization stream (section 4.1)
init_index            CH     in   Channel to initialize
apply_valid           1      in   Apply broadcast (section 4.4)
apply_channel         CH     in   Channel of the apply beat
apply_cfg             157    in   Configuration fields (``SLEC_CFG_*``)
apply_new_call        1      in   The channel starts a new call
apply_tail_change     1      in   The channel's tail changes
seq_boundary_start    1      in   Start of BOUNDARY
seq_frame_lost        1      in   A period was lost, sampled at
                                  ``seq_boundary_start``
xfer_done             1      out  Pulse, the BOUNDARY work is complete
dtd_fst_valid         1      in   x and z frame levels of one channel
dtd_fst_channel       CH     in   Channel of the levels
dtd_fst_x_level       19     in   Sum of the eight values of abs(x)
dtd_fst_z_level       19     in   Sum of the eight values of abs(z)
dtd_fst_tone_disabled 1      in   The frame is tone-disabled
dtd_fst_near_end      1      in   Near-end speech declared for the frame
dtd_fst_path_change   1      in   Echo path change declared in the frame
fg_fst_valid          1      in   e_f frame level of one channel
fg_fst_channel        CH     in   Channel of the level
fg_fst_level          19     in   Sum of the eight values of abs(e_f)
bg_fst_valid          1      in   e_b frame level of one channel
bg_fst_channel        CH     in   Channel of the level
bg_fst_level          19     in   Sum of the eight values of abs(e_b)
bg_fst_error          1      in   With ``bg_fst_valid``: the slot-frame read
                                  an uncorrectable word
grant_valid           1      in   Grant event
grant_channel         CH     in   Channel granted
grant_slot            SL     in   Slot granted
release_valid         1      in   Release event
release_channel       CH     in   Channel released
release_slot          SL     in   Slot released
xfer_req_valid        1      out  Transfer request
xfer_req_ready        1      in   Transfer request accepted
xfer_req_channel      CH     out  Channel to transfer into
xfer_req_slot         SL     out  Slot to transfer from
xfer_req_tail         5      out  Tail of the channel in blocks of 64 taps
cls_valid             1      out  Class update
cls_ready             1      in   Class update accepted
cls_channel           CH     out  Channel of the update
cls_urgent            1      out  Foreground ERLE below threshold
cls_active            1      out  Far-end activity in the interval
stat_valid            1      out  Statistics update (section 4.10)
stat_ready            1      in   Statistics update accepted
stat_channel          CH     out  Channel of the update
stat_id               3      out  ``SLEC_STAT_ERL``, ``SLEC_STAT_ERLE``,
                                  ``SLEC_STAT_XFER_COUNT`` or
                                  ``SLEC_STAT_STATE``
stat_value            32     out  Value of the update
===================== ====== ==== ============================================

The detector's far-end reference level (``dtd_fst_far_level``) is not used
and has no port. slec_csr raises the TRANSFER event from the XFER_COUNT
update, so the unit has no event port.

The strobe, grant and release ports have no backpressure. A strobe writes the
stored level of its channel, so a second strobe of one source for one channel
in a period replaces the first. Strobes arrive only in COMMIT and PROCESS, and
grant and release events only after ``xfer_done``. A grant and a release in
the same cycle must name the same channel, and the grant then wins. The
output ports hold their payload stable while valid is high and not accepted.

7.3 State
---------

Each channel keeps the fields listed below. The initialization stream writes
the reset values. The fields are split over several single-port RAM wrappers
by writer, and every RAM that the pass both reads and writes is split into two
banks by channel parity.

=============== ===== ======= =================================================
Field           Bits  Reset   Meaning
=============== ===== ======= =================================================
FX, FZ          19    0       x and z levels of the current period
TONE            1     0       The current period is tone-disabled
NEAR            1     0       Near-end speech in the current period
PATH            1     0       Path change in the current period
PATH_LAST       1     0       The last pass had PATH set
FEF             19    0       e_f level of the current period
FEB             19    0       e_b level of the current period
FEB_ERROR       1     0       The e_b strobe of the current period carried
                              the error flag
NEW_CALL        1     0       A new call was applied since the last pass
CFG             50    0       ENABLE, INHIBIT, TAIL, THETA, GAMMA, MSEL, D,
                              HANG, ERLE, NEAR_GATE, PATH_HANG and the
                              tail-change flag of the last apply beat
HOLD            1     0       The channel holds a slot
SLOT            SL    0       Slot held
CHANGED         1     0       A grant or release reached the channel since
                              the last pass
SUM_X, SUM_Z    28    0       Interval sums of abs(x) and abs(z)
SUM_EF, SUM_EB  28    0       Interval sums of abs(e_f) and abs(e_b)
SPOILED         1     1       The running interval cannot qualify
FIRST           1     0       The last pass ended the channel's interval
MSEL_RUN        2     0       MSEL of the last pass
COUNT           4     0       Consecutive qualifying intervals
HANG_LEFT       10    0       Hangover frames remaining
ERLE_LAST       8     -128    Background ERLE of the last unspoiled interval
                              with far-end activity, quarter octaves, signed
DROPPED         1     0       A frame of the running interval fell below
                              ERLE_LAST by more than 12 dB
=============== ===== ======= =================================================

A channel is disabled after the stream and produces no output until an apply
beat enables it, so the zero configuration is never used.

A strobe writes FX, FZ, TONE, NEAR and PATH, or FEF, or FEB and FEB_ERROR
together. An apply beat writes CFG, and with ``apply_new_call`` it also sets
NEW_CALL. A grant writes HOLD = 1, SLOT and CHANGED = 1, and a release writes
HOLD = 0 and CHANGED = 1. Only the pass writes the other fields, PATH_LAST
among them, and it clears FX, FZ, TONE, NEAR, PATH, FEF, FEB, FEB_ERROR,
NEW_CALL and CHANGED of every channel it visits.

7.4 Evaluation pass
-------------------

In the pass of BOUNDARY F, channel c is updated as below. All values are
integers, ``lost`` is ``seq_frame_lost`` sampled at ``seq_boundary_start``,
and primed names are the values written back::

    K     = 8 << MSEL
    end   = ((F + c) mod K) = 0
    S     = 0 if NEW_CALL, else (SUM_X, SUM_Z, SUM_EF, SUM_EB)
    lx    = S.SUM_X + FX,   lz  = S.SUM_Z + FZ
    lef   = S.SUM_EF + FEF, leb = S.SUM_EB + FEB
    h     = 0 if NEW_CALL or (PATH and PATH_HANG), else HANG_LEFT
    bad   = SPOILED or NEW_CALL or TC or lost or not ENABLE or INHIBIT
            or MSEL != MSEL_RUN or not HOLD or (CHANGED and not FIRST)
            or TONE or (NEAR and NEAR_GATE) or PATH_LAST or FEB_ERROR
    c1    = 256 leb < THETA lef
    c2    = 256 leb < GAMMA lz
    c3raw = lz < lx
    ref   = -128 if NEW_CALL, else ERLE_LAST
    fstep = ql(max(FZ, 1)) - ql(max(FEB, 1))
    drop  = (DROPPED and not NEW_CALL)
            or (NEAR_GATE and FZ >= 2048 and fstep + 8 < ref)
    step  = ql(max(lz, 1)) - ql(max(leb, 1))
    act   = lx >= 2^(12 + MSEL)
    qual  = not bad and not drop and c1 and c2 and c3raw and h = 0

    if end:
        xfer       = qual and COUNT + 1 >= D
        COUNT'     = COUNT + 1 if qual and not xfer, else 0
        HANG_LEFT' = HANG if ENABLE and not c3raw, else max(h - 1, 0)
        ERLE_LAST' = step if ENABLE and act and not bad, else ref
        DROPPED'   = 0
        sums'      = 0,  SPOILED' = 0,  FIRST' = 1
    else:
        xfer       = 0
        COUNT'     = COUNT
        HANG_LEFT' = max(h - 1, 0)
        ERLE_LAST' = ref
        DROPPED'   = drop
        sums'      = (lx, lz, lef, leb),  SPOILED' = bad,  FIRST' = 0
    MSEL_RUN'  = MSEL
    PATH_LAST' = PATH

ql(v) = 4 e + (((v << 2) >> e) & 3) with e = floor(log2(v)) is log2(v) in
quarter octaves, formed from the leading-one position and the two bits below
it. step and fstep are therefore the background ERLE of the interval and of
the frame in steps of about 1.5 dB, and 8 steps are 12.04 dB.

TC is the tail-change flag in CFG. Unlike NEW_CALL it is not sticky, but a
COMMIT with two apply passes always has ``lost`` set, so a tail change in the
first of them still spoils the interval. The configuration fields are those of
the last apply beat, so THETA, GAMMA, D and the others take effect at the next
interval end after they are applied. A change of MSEL spoils the running
interval, which then ends at the first BOUNDARY that meets the new K.

An interval qualifies only when the channel held one slot through every PROCESS
of the interval. HOLD read by the pass of frame f tells whether the channel
held a slot during PROCESS of frame f. A grant in the BOUNDARY that ended the
previous interval leaves FIRST and CHANGED set together and does not spoil the
new interval, whereas a grant or a release in any later BOUNDARY of the
interval does. A transfer that qualifies in the BOUNDARY where its slot is
evicted is therefore requested from that slot, because the pass runs before the
allocation passes.

A failure of (iii) at an interval end of an enabled channel loads HANG_LEFT
with HANG, also when a hangover is running. The hangover counts down by one
in every pass, so (iii) counts as failed at every interval end in the HANG
frames that follow. A new call clears the hangover and the sums of the old
call. A path change with PATH_HANG set clears the hangover but not the
sums, and a failure of (iii) at an interval end in the same pass starts a new
hangover. A transfer
returns COUNT to zero, so the next transfer needs D new qualifying intervals.

TONE and NEAR act like INHIBIT. They spoil the interval of the frame that
carries them, with NEAR_GATE taken from the last apply beat before the pass,
so a NEAR_GATE change takes effect from the next frame. PATH_LAST spoils the
interval of the frame after a path change, because the slot that the channel
holds is reset in that frame's PROCESS (section 11.5).

The drop rule stops near-end speech that starts well below the echo. The
detector cannot declare such speech, because the echo still explains the
send-in level. The background tracks part of the speech, so it still beats
the foreground by the margin of (i), and while the speech is weak e_b stays
18 dB below z, so (ii) also holds. The background error of each frame rises
at once with the speech, however, so the frame's background ERLE falls far
below that of the last interval, whereas a background that converges further
keeps its ERLE or raises it. The background rather than the foreground is
watched because before the first transfer of a call the foreground cancels
nothing and its ERLE cannot fall. Frames with FZ below 2,048 (an average
absolute sample of 256) are not tested, because the ratio of two small frame
sums is too noisy. ERLE_LAST follows only unspoiled intervals with far-end
activity, so near-end speech that the detector declares does not lower it. A
drop does not spoil the interval for ERLE_LAST, so after a path change that
the detector misses the reference follows the new path at the next interval
end. The floor of -128 lies below every step, which lies between -111 and
111, so no frame drops before the first unspoiled interval of a call.

The sums never saturate. An interval spans at most 64 frames, so a sum stays
below 2^25.

7.5 Levels in decibels
----------------------

ERL and ERLE are formed from the interval sums of every interval end of an
enabled channel, whether or not the interval qualifies. The logarithm is an
integer approximation of 256 log2(v) for v from 1 to 2^28 - 1::

    e   = lz(v)
    m   = v << (15 - e)   if e <= 15,  else v >> (e - 15)
    f   = (m >> 7) & 255
    lg  = 256 e + f + TL[f >> 4]

where lz(v) = floor(log2(v)) as in section 6.4. The table TL corrects the
straight line between the powers of two at the middle of each sixteenth,
TL[j] = round(256 (log2(1 + (2j + 1) / 32) - (2j + 1) / 32)). Its values for
j = 0 to 15 are listed below.

=== === === === === === === === === === === === === === === ===
0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
=== === === === === === === === === === === === === === === ===
3   9   14  17  20  21  22  22  21  20  18  16  13  10  6   2
=== === === === === === === === === === === === === === === ===

The error of lg is below 0.018 in units of log2, or 0.11 dB. With a zero sum
replaced by 1, the two values in Q8.8 dB are::

    erl   = sat16((1541 (lg(max(lx, 1)) - lg(max(lz, 1))) + 128) >> 8)
    erle  = sat16((1541 (lg(max(lz, 1)) - lg(max(lef, 1))) + 128) >> 8)

1541 is 20 log10(2) in units of 2^-8, and ``>>`` is an arithmetic shift.

7.6 Outputs
-----------

Every interval end of an enabled channel produces one record, and so does
every pass in which the hangover bit (HANG_LEFT' != 0) differs from the stored
one (HANG_LEFT != 0). The record drives the outputs listed below.

==================== ======================================================
Output               Content
==================== ======================================================
Statistics           ERL, then ERLE, then XFER_COUNT with value 1 when xfer
                     is set. ERL and ERLE are sign-extended to 32 bits, and
                     slec_csr keeps bits 15:0.
Class update         ``cls_active`` = active, ``cls_urgent`` = active and
                     lz < ERLE x lef
Transfer request     When xfer is set, the channel, SLOT and TAIL
State update         When the hangover bit changes, a STATE update after
                     the other statistics of the record, with the new bit
                     in bit 5 (``SLEC_STATE_HANGOVER``) and every other bit
                     zero
==================== ======================================================

A record made only by a hangover change carries the state update alone. Its
channel may be disabled, because the hangover counts down in every pass.

The far end is active when lx >= 2^(12 + MSEL), an average absolute sample of
at least 64 over the interval. The three output ports run independently. Each
port carries its parts of the records in channel order, and a record leaves
the queue once every part has been accepted. The queue holds four records, and
the pass stalls while it is full.

7.7 Timing
----------

The pass reads a channel in its first stage and writes it back five cycles
later, so a read and a write in one cycle always fall in opposite banks. A
stall holds every stage, which keeps that distance. The cycle counts are
listed below.

=================================== ========================================
Item                                Cycles
=================================== ========================================
Evaluation pass without stalls      NUM_CHANNELS + 9
``xfer_done`` after                 at most NUM_CHANNELS + 16, measured
``seq_boundary_start``, outputs     NUM_CHANNELS + 13 (``boundary_budget``
always ready                        in ``dv/tests/xfer``)
Strobes                             one per source per cycle
=================================== ========================================

The budget holds while hangover changes stay staggered like the interval
ends. A path change or a new call on many channels in one frame can add up
to three cycles for every eight such channels, because the statistics port
then carries more than one beat per channel.

8. Slot scheduler
=================

8.1 Operation
-------------

The slot allocation of slec_sched lends the ``NUM_SLOTS`` background slots to
requesting channels. It keeps a channel table (one entry per channel), a slot
table (slot to channel) and a free-slot FIFO, all in single-port RAM wrappers.
Every change to the tables is made by a streaming pass that visits one channel
a cycle, so no logic searches a RAM.

In every BOUNDARY the allocation first forwards the transfer requests of
slec_xfer to the copy engine. After ``xfer_done_in`` it runs its passes. On
the last frame of a quantum (``seq_quantum_end`` high) it reallocates every
slot, releasing losers and granting winners. In every BOUNDARY, including a
quantum end, it then releases the slots of channels that no longer request
and grants the free slots to waiting requesters. ``alloc_done`` pulses when
the passes have finished, every copy command that the BOUNDARY issued has
completed and the statistics queue is empty.

At ``seq_process_start`` the slot table is streamed to slec_bg in slot order.
During COMMIT the apply broadcast updates the channel table. Class updates
from slec_xfer, slec_dtd and slec_tone arrive on a port of their own each and
are accepted from ``seq_process_start`` until the passes start, one at a time
and only while no other table access is in flight. A fixed-priority arbiter
takes the transfer control first, then the detector, then the tone disabler.
The three sources write disjoint fields of the entry (section 8.4), so the
order between them never changes the outcome. The passes of a BOUNDARY start
only after ``xfer_done_in`` and in a cycle in which no class input is valid,
so every update offered before the passes takes effect in the same BOUNDARY.
``seq_quantum_end`` and ``group_reserve`` are sampled at
``seq_boundary_start``. NUM_SLOTS must be at least 4.

8.2 Ports
---------

The ports besides ``clk`` and ``rst_n`` are listed below. CH and SL are the
widths of a channel and a slot number, and G is NUM_GROUPS.

===================== ====== ==== ============================================
Port                  Width  Dir  Description
===================== ====== ==== ============================================
init_valid            1      in   Initialization stream (section 4.1)
init_index            CH     in   Channel and slot to initialize
apply_valid           1      in   Apply broadcast (section 4.4)
apply_channel         CH     in   Channel of the apply beat
apply_cfg             157    in   Configuration fields (``SLEC_CFG_*``)
apply_new_call        1      in   The channel starts a new call
apply_tail_change     1      in   The channel's tail changes
group_reserve         9 G    in   Reserved slots of group g in bits
                                  9g+8:9g
seq_process_start     1      in   Start of PROCESS
seq_boundary_start    1      in   Start of BOUNDARY
seq_quantum_end       1      in   This BOUNDARY ends a quantum
seq_frame_lost        1      in   Every occupied slot is sent as reset
alloc_done            1      out  Pulse, the BOUNDARY work is complete
xfer_cls_valid        1      in   Class update from slec_xfer
xfer_cls_ready        1      out  Class update accepted
xfer_cls_channel      CH     in   Channel of the class update
xfer_cls_urgent       1      in   Urgent reason (section 8.4)
xfer_cls_active       1      in   Activity (section 8.4)
dtd_cls_valid         1      in   Class update from slec_dtd
dtd_cls_ready         1      out  Class update accepted
dtd_cls_channel       CH     in   Channel of the class update
dtd_cls_urgent        1      in   Urgent reason (section 8.4)
dtd_cls_active        1      in   Activity, unused
tone_cls_valid        1      in   Class update from slec_tone
tone_cls_ready        1      out  Class update accepted
tone_cls_channel      CH     in   Channel of the class update
tone_cls_urgent       1      in   Urgent reason, unused
tone_cls_active       1      in   Activity (section 8.4)
slot_valid            1      out  Slot stream valid
slot_ready            1      in   Slot stream ready
slot_index            SL     out  Slot number
slot_channel          CH     out  Channel that holds the slot
slot_occupied         1      out  The slot holds a channel
slot_reset            1      out  Reset the slot's state before its update
slot_warm             1      out  Read sweep 0 from the channel's park region
slot_last             1      out  Last slot of the stream
grant_valid           1      out  Grant event
grant_channel         CH     out  Channel granted
grant_slot            SL     out  Slot granted
release_valid         1      out  Release event
release_channel       CH     out  Channel released
release_slot          SL     out  Slot released
xfer_req_valid        1      in   Transfer request
xfer_req_ready        1      out  Transfer request accepted
xfer_req_channel      CH     in   Channel to transfer into
xfer_req_slot         SL     in   Slot to transfer from
xfer_req_tail         5      in   Tail of the channel in blocks of 64 taps
xfer_done_in          1      in   Every transfer request of this BOUNDARY
                                  has been accepted (pulse or level, taken
                                  from ``seq_boundary_start`` on)
copy_cmd_valid        1      out  Copy command valid
copy_cmd_ready        1      in   Copy command accepted
copy_cmd_kind         2      out  ``SLEC_COPY_TRANSFER`` or ``_CLEAR``
copy_cmd_channel      CH     out  Channel of the command
copy_cmd_slot         SL     out  Slot of the command
copy_cmd_tail         5      out  Tail in blocks of 64 taps
copy_done             1      in   Pulse, one command has completed
bgv_clr_valid         1      out  Clear the BG-valid bit of a slot
bgv_clr_slot          SL     out  Slot to clear
parkv_clr_valid       1      out  Clear the park-valid bit of a channel
parkv_clr_channel     CH     out  Channel to clear
stat_valid            1      out  Statistics update (section 4.10)
stat_ready            1      in   Statistics update accepted
stat_channel          CH     out  Channel of the update
stat_id               3      out  ``SLEC_STAT_SLOT_TIME`` or
                                  ``SLEC_STAT_STATE``
stat_value            32     out  Value of the update
===================== ====== ==== ============================================

Grant, release, ``bgv_clr`` and ``parkv_clr`` events have no backpressure.
Copy commands are executed in the order they are accepted, and ``copy_done``
pulses once for each of them in that order.

8.3 Channel table
-----------------

The fields of a channel table entry are listed below. The initialization
stream writes every field to zero, puts slot i into the free-slot FIFO in
order and marks every slot free in the slot table.

============= ==== ============================================================
Field         Bits Meaning
============= ==== ============================================================
ENABLE        1    From the apply broadcast
BYPASS        1    From the apply broadcast
INHIBIT       1    From the apply broadcast
GROUP         3    From the apply broadcast
TAIL          5    From the apply broadcast
STICKY        1    Urgent reason of a new call or an echo path change
ERLE_URGENT   1    Urgent reason reported by slec_xfer
TONE_OFF      1    Tone disabler detection reported by slec_tone
ACT_CUR       1    Far-end activity seen in the running quantum
ACT_PREV      1    Far-end activity seen in the previous quantum
HOLD          1    The channel holds a slot
SLOT          SL   Slot held
GRANT_GROUP   3    Group used to count the slot held
AGE           2    Quantum ends lost while waiting, saturating at 3
HELD_FULL     1    The slot held was granted or kept at a quantum end
PATH_RESET    1    A path change waits for the next apply beat to reset the
                   slot held and clear park-valid (section 11.5)
WIN           1    Chosen at this quantum end but not yet granted
STAMP         16   Frame count when slot time was last counted
REP_CLASS     2    Class last sent in a STATE update
============= ==== ============================================================

The table is split into two RAM banks by channel parity. A pass reads the
entry of one channel per cycle and writes it back three cycles after its
read, so the write always falls in the other bank. A pass that stalls holds
every stage, which keeps that distance. The apply broadcast is handled the same
way, so the beats of one apply pass must arrive in ascending channel order on
consecutive cycles.

8.4 Classes and ranks
---------------------

A channel requests a slot when ENABLE is set, BYPASS, INHIBIT and TONE_OFF are
clear, and it is active. A channel is active when ACT_CUR or ACT_PREV is set,
except in the quantum-end passes, where only ACT_CUR counts. A requesting
channel is urgent when STICKY or ERLE_URGENT is set, and tracking otherwise.
A channel that does not request is idle.

Class updates change the entry as listed below. The urgent and active
fields are ignored where the table shows no use.

=============== ================ =============================================
Port            Urgent           Active
=============== ================ =============================================
xfer_cls        ERLE_URGENT is   1 sets ACT_CUR, 0 leaves it
                set to the value
dtd_cls         1 sets STICKY,   -
                clears HELD_FULL
                and resets a
                held slot
tone_cls        -                TONE_OFF is set to the inverse
=============== ================ =============================================

An apply beat writes ENABLE, BYPASS, INHIBIT, GROUP and TAIL and clears
PATH_RESET. With ``apply_new_call`` it also sets STICKY and ACT_CUR and clears
ERLE_URGENT, TONE_OFF and HELD_FULL. When the channel holds a slot and the beat
has ``apply_new_call`` or ``apply_tail_change``, or PATH_RESET was set, the
slot is sent with ``slot_reset`` in the next slot stream and ``bgv_clr`` is
pulsed for it during the apply pass. When PATH_RESET was set, ``parkv_clr`` is
also pulsed for the channel during the apply pass, whether or not it holds a
slot. A new call keeps the slot held.

Requesting channels are ranked by the levels listed below, 0 first. Waiting
means holding no slot, or holding one with HELD_FULL clear. Such a holder was
granted its slot between quantum ends, or lost HELD_FULL to a new call or a
path change, and it ranks with its AGE as if its slot were free. It can
therefore win the whole quantum that a transfer needs (section 8.15). The
frame-boundary allocation never takes a holder as a candidate.

===== ===========================================
Level Requester
===== ===========================================
0     Urgent, waiting, AGE 3
1     Urgent, waiting, AGE 2
2     Urgent, waiting, AGE 1
3     Urgent, waiting, AGE 0
4     Urgent, holding with HELD_FULL
5     Tracking, waiting, AGE 3
6     Tracking, waiting, AGE 2
7     Tracking, waiting, AGE 1
8     Tracking, waiting, AGE 0
9     Tracking, holding with HELD_FULL
===== ===========================================

Levels 0 to 2 are overdue. An overdue channel waited at the previous quantum
end, lost it and was granted no slot in the rest of that BOUNDARY, because a
holder with HELD_FULL set that loses its slot leaves the quantum end with AGE 0
(section 8.6) and a grant in a quantum-end BOUNDARY clears AGE (section 8.7).
Ties within a level are broken in walk order, which starts at the channel held
in the tie pointer and runs up through the channel numbers, wrapping at
NUM_CHANNELS. The pointer is zero after the initialization stream.

8.5 Selection rule
------------------

Both allocations choose channels by the same walk over the candidates in level
order and, within a level, in walk order. Its inputs are a quota q(g) and a
cap c(g) per group and a general count G. First every group g selects its
own first q(g) candidates (reserved picks). The walk then visits the
remaining candidates and makes a general pick of a candidate of group g when
fewer than G general picks have been made and one of these holds:

* caps are off,
* the candidate is overdue and overdue candidates are exempt,
* the reserved and general picks of group g so far are fewer than c(g).

The RTL computes the same outcome from a histogram of (group, level) counts
and per-group thresholds, so the passes decide each channel in one cycle.

8.6 Quantum-end allocation
--------------------------

At a quantum end every requesting channel is a candidate. First a channel that
holds a slot with HELD_FULL set clears STICKY, because its urgent reason has
been served for a whole quantum. Let D(g) be the requesters of group g (by
GROUP), R(g) its reservation and S = NUM_SLOTS. The inputs of the walk are:

* q(g) = min(R(g), D(g)),
* G = S minus the sum of q(g),
* caps on when an urgent requester is waiting (a holder without HELD_FULL
  included) and the sum of D(g) exceeds S,
  with c(g) = max(q(g), D(g) - R(g)) and overdue candidates exempt.

Winners are the reserved and general picks. A release pass then visits every
channel. A holder that did not win releases its slot, which is pushed into the
free-slot FIFO and sent as a release event. A holder that won keeps
its slot with no copy and takes its current group as GRANT_GROUP, whether or
not HELD_FULL was set. A winner that holds no slot is marked with WIN. The release pass runs in walk order, so the slots
enter the FIFO in that order. AGE becomes min(AGE + 1, 3) for a waiting
requester that did not win, a holder without HELD_FULL included, and zero for
every other channel, including a holder with HELD_FULL that loses its slot.
HELD_FULL is set for winners and cleared for the rest. ACT_PREV takes ACT_CUR and ACT_CUR is cleared. A grant
pass then pops a slot for every channel marked WIN. Because every loser was
released first, the FIFO holds a slot for every such winner.

The tie pointer moves between the release pass and the grant pass. It moves
to one past the channel of the last general pick when G general picks were
made, and one place up otherwise. Every later pass of the BOUNDARY walks from
the new value, and every grant pass pops slots in its walk order.

8.7 Frame-boundary allocation
-----------------------------

In every BOUNDARY, after the quantum-end allocation when there is one, a scan
pass releases the slot of every holder that does not request (with a release
event), clears its HELD_FULL and keeps its AGE. The pass also counts the
requesters that hold no slot, which are the candidates. Let H(g) be the slots
held by channels with GRANT_GROUP g, W(g) the candidates of group g, and F the
free slots after the scan.
The amount still owed to group g is o(g) = max(0, min(R(g), D(g)) - H(g)),
and q'(g) = min(o(g), W(g)). The inputs of the walk are:

* q(g) = q'(g), G = F minus the sum of q'(g), caps off, when F is at least
  the sum of q'(g),
* q(g) = 0, G = F, caps on with c(g) = q'(g) and no exemption, otherwise.

A grant pass pops a slot for every winner. A grant in a quantum-end BOUNDARY
sets HELD_FULL and clears AGE, because the slot is held for the whole next
quantum. A grant in any other BOUNDARY clears HELD_FULL and keeps AGE, so the
holder competes at the next quantum end with the quantum ends that it has
already lost. A grant never moves the tie pointer. A free slot therefore goes
to a requester without a slot at the next BOUNDARY unless another group with
requests is owed it.

8.8 Boundary order and copy commands
------------------------------------

The commands of one BOUNDARY reach the copy engine in this order:

1. transfers (forwarded from ``xfer_req_*``),
2. a CLEAR for every grant of the quantum-end grant pass,
3. a CLEAR for every grant of the frame-boundary grant pass.

A release issues no command, because slec_bg wrote the channel's park region
in the last sweep of the PROCESS that just ended. A grant needs no copy,
because sweep 0 of the slot reads the park region of its new channel
(section 6.11). The CLEAR of a grant clears BG-valid of the slot after every
transfer queued ahead of it, so a transfer from an evicted slot still reads
the evicted model, and readback of the granted slot reads zero until the
first PROCESS of its new channel.

A slot is granted with ``slot_reset`` and ``slot_warm`` pending. Sending the
entry clears both. An apply pass that pulses ``bgv_clr`` for a slot (section
8.4) also clears its pending ``slot_warm``, so that a path-change reset of a
newly granted slot starts from zero. A new call, a tail change or a pending
path change clears park-valid in the same apply pass, so its warm read returns
zero in any case.

A release and a grant of one channel in the same BOUNDARY are possible (a
quantum-end loser that is granted again by the frame-boundary allocation).
The new slot then reads the park region written in the PROCESS that just
ended, which holds the model that the old slot reached. With a path change
pending, the next apply beat resets the new slot and clears park-valid
instead. A channel that holds no slot at that beat keeps only the cleared
park-valid, so the slot of a later grant warm-loads zeros.

8.9 Slot stream
---------------

At ``seq_process_start`` the slot table is sent in slot order, one entry per
handshake, with ``slot_last`` on slot NUM_SLOTS - 1. ``slot_reset`` is set when
a grant, a new call, a tail change or a path-change reset reached the slot
since it was last sent, or when ``seq_frame_lost`` is high. Sending the entry
clears the pending reset.

8.10 Statistics
---------------

A SLOT_TIME update carries the frames held since STAMP, counted in BOUNDARY
starts, and sets STAMP to the current count. It is sent at every release and,
for every winner that keeps its slot, at every quantum end. A grant sets STAMP.
A STATE update carries the fields of ST_STATE that slec_sched owns: class in
bits 1:0, holding in bit 2 and the slot in bits 15:8. It is sent by the
release, scan and grant passes for a channel whose holding changes, and by the
scan pass for a channel whose class differs from REP_CLASS. Updates leave in
walk order, and a SLOT_TIME update precedes the STATE update of the same
channel. The other bits of ST_STATE are sent as zero and must be merged by
slec_csr.

8.11 Sharing guarantee
----------------------

Every group holds at least min(R(g), D(g)) slots after each quantum end, and a
requesting holder loses its slot only at a quantum end. An urgent channel that
loses a quantum end while waiting, is granted no slot in the rest of that
BOUNDARY and is still urgent and waiting at the next quantum end wins there,
with waiting taken as in section 8.4, provided that:

* the sum over groups of max(2 min(R(g), D(g)), D(g)) is at most 2 NUM_SLOTS
  at both quantum ends,
* no GROUP_RESERVE value and no channel's GROUP changed from the quantum end
  before the first of them (or from reset) up to the second, and
* no channel was disabled between the quantum end before the first (or
  reset) and the first.

Class updates and the other changes of ENABLE are free. After a change of
GROUP_RESERVE or GROUP, or the disabling of a channel, the bound starts
again, so an urgent channel that is still waiting wins at the third quantum
end after the change.

The overdue candidates of a quantum end are the channels that waited at the
previous one, lost it and were granted no slot in the rest of its BOUNDARY. They come first in the reserved picks of their
group and in the general walk, and the caps exempt them, so they all win when
the sum over groups of max(q(g), O(g)) is at most NUM_SLOTS, where O(g) is the
number of overdue candidates of group g. The caps keep each group with D(g)
above 2 R(g) at no more than D(g) - R(g) slots, so at least R(g) of its
channels wait and take its reservation at the next quantum end. Without the
caps, a group can take the general slots in one quantum and spend its
reservation on its holders in the next, and the urgent channels of another
group then wait three quanta.

No allocation can keep the bound across a change of the group layout. For
example, take 8 channels, 4 slots, reservations 3 and 0, channels 0 to 5 in
group 0 and channels 6 and 7 in group 1, all starting new calls in the period
of a quantum end while every slot is free. Group 0 must win 3 slots, so 4
urgent channels lose. If all 4 winners are in group 0, the next quantum end
must give group 0 its 3 slots, including its 2 losers, and group 1 its
2 losers, which is 5 slots. If a winner is in group 1, that channel is
disabled and a loser of group 0 moves to group 1, with the same result. Every
write keeps the rule below. A change of reservations breaks the bound of this
allocation as well. With both reservations 0 at the first quantum end,
channels 0 to 3 win. If group 0 then reserves 3 slots, the second quantum end
gives them to 4, 5 and 0 and the only general pick to 6, and channel 7 loses
again.

A holder with HELD_FULL that loses its slot leaves the quantum end with AGE 0,
because it held a slot for the whole quantum that ended. If its AGE were
raised, evicted holders would rank with the channels that waited and lost at
the same quantum end and could take the general picks from them at the next one
(the regrouping test of section 8.14 is such a case).

A holder without HELD_FULL is a waiting channel to the quantum-end allocation.
It ranks at its waiting level with its AGE, turns the caps on as a waiting
urgent requester would, and leaves a lost quantum end with its AGE raised. The
allocation does not depend on which slots are free, because the release pass
frees the slot of every loser before the grant pass. A quantum end therefore
picks the winners that it would pick if every such holder were waiting and its
slot free, and the argument of this section, which counts only candidates,
winners and losers, holds with waiting taken as in section 8.4. A grant between
quantum ends neither serves the bound nor restarts it. A grant in a quantum-end
BOUNDARY serves it, because the slot is held for the whole next quantum, and
clears AGE. A channel that then loses HELD_FULL to a new call or a path change
waits again with AGE 0, so it can lose the next quantum end and wins the one
after. Every holder with HELD_FULL has AGE 0, because a quantum-end grant and a
win at a quantum end both clear it.

D(g) changes with the request pattern, so slec_csr must keep the sum over
groups of max(2 R(g), E(g)) at or below 2 NUM_SLOTS, where E(g) is the number
of enabled channels of group g in the shadow configuration. A GROUP_RESERVE
write, and a CH_CTRL write that changes ENABLE or GROUP, that would break this
rule must be refused with PSLVERR, in addition to the existing rule that the
reservations sum to at most NUM_SLOTS. With every reservation zero (the reset
state) the rule always holds. The check reads the shadow, so the layout of
ENABLE, GROUP and GROUP_RESERVE reaches slec_sched as one sample taken by the
reception pass (section 4.3). Taking ENABLE at the reception pass and GROUP
or the reservations at another time would let a disable and a group move
written between the two passes appear as an enabled channel in its new group,
which the check never saw.

The conditions reach back to the quantum end before the first, because its
waiting losers are overdue at the first and exempt from the caps. A group can
then win more than its cap and push out the waiting urgent channels of another
group, which outnumber the general picks at the second. Take 8 channels, 4
slots, channels 0 and 1 in group 0, 2 to 6 in group 1 and 7 in group 2,
reservations 0, 2 and 1, and every channel but 1 enabled as a new call. At a
quantum end with every slot free, 2 and 3 win by reservation for group 1, 7
for group 2 and 0 the general pick, so 4 to 6 lose. In the next period 0 and 4
to 6 do not request, so 0 is released and no slot is granted, channel 2 is
disabled and channel 1 enabled. At the next quantum end every enabled channel
requests. The overdue channels 4 and 5 take the reservation of group 1 and
overdue 6 the general pick, so the urgent channels 0 and 1 lose. At the
quantum end after that, groups 1 and 2 keep their reservations and only one
general pick is left, so channel 1 loses again. Every write keeps the rule of
slec_csr. If the conditions looked only at the span between the two quantum
ends, no allocation could keep the bound here. 4, 5 and 6 would have to win
the second quantum end, because they lost the first while urgent and waiting,
and the reservation of group 2 requires 7, so 0 and 1 lose. At the third, 0
and 1 and the reservations of groups 1 and 2 need five slots. The disable of
channel 2 is what makes this possible, so it restarts the bound.

A reservation change has the same effect with two groups. With channels 0 to 2
in group 0, 3 to 7 in group 1 and no reservations, 4 to 7 lose a quantum end,
0 to 2 are released in the next period and group 1 then reserves 2 slots. The
overdue channels 4 to 7 win every slot at the next quantum end, and at the one
after, with nothing changed, channel 2 loses again.

When the conditions hold, a group can win more than its cap at the first
quantum end only with overdue channels that lost the quantum end before under
the same reservations and groups. They number at most E(g) - R(g), so the rule
of slec_csr leaves enough slots at the second for the reservations and for
every urgent channel that lost the first. This is reasoned from the rule and
checked by the tests of section 8.14, and it is not proved.

8.12 Timing
-----------

A pass takes NUM_CHANNELS + 5 cycles when it does not stall, and a threshold
computation takes 36 cycles. A pass stalls while the copy command queue or the
statistics queue is full. The cycle counts are listed below.

=================================== ========================================
Item                                Cycles without stalls
=================================== ========================================
Frame boundary                      2 (NUM_CHANNELS + 5) + 36 + 8
Quantum end                         5 (NUM_CHANNELS + 5) + 2 x 36 + 8
Class update                        4 per update
Slot stream                         one entry per cycle while ready
=================================== ========================================

At 512 channels a frame boundary takes about 1,100 cycles and a quantum end
about 2,700 cycles, plus the copy commands. Every pass ends within
NUM_CHANNELS + 5 cycles plus its stalls.

After the last pass the allocation waits until its copy commands have
completed and its statistics queue is empty. The queue holds at most four
entries of two updates each. The wait keeps no engine busy and adds
nothing to the engine cycles of section 9.6.

8.13 Measured frame load
------------------------

The frame load at full size (512 channels, 1,024 taps, 256 slots, QUANTUM 16)
is measured by the slow run ``test_adapt_full_load`` in ``dv/tests/top_adapt``
(``python3 -m pytest -m slow
dv/tests/top_adapt/test_top_adapt.py::test_adapt_full_load``). Every channel
carries a call with transfer settings under which a transfer qualifies in the
first whole interval that a slot holds (THETA 255, GAMMA 255, MSEL 0, D 1,
HANG 0). Channels 0 to 255 take the slots and transfer. Each of them is then
held back with INHIBIT, and its slot passes at the next BOUNDARY to a channel
of the second half, which waited with INHIBIT set. Once every foreground is
valid the first half requests again. Its ERLE threshold of 255 keeps it urgent
and the second half's threshold of 0 keeps it tracking, so the next quantum
end hands every slot back with one CLEAR per grant, besides the transfers of
that BOUNDARY. That quantum end, with every foreground valid and every slot
held, is measured against 315,000 cycles. The periods before it run at a
FRAME_CYCLES of 320,000 to shorten the run, and the quantum end runs at
450,000. The end of a frame's work is taken as the first STATUS read that
shows IDLE after the tick.

A frame with every foreground valid needs 512 x 515.5 = 263,936 foreground
cycles (section 6.12). The run uses QUANTUM 16, the transfer span of its
channels and the shortest that the transfer rule takes (section 8.15). Its
echo paths lie between 10 and 20 dB ERL and every channel has a tone purity
of 255 (Stint-LEC Known Issues, section 1.1).

The periods of the run are summarized below. The cycles are counted from the
tick to the end of the period's work, and the copies are the transfers and
CLEARs of the BOUNDARY.

======== ===================== ================= ========================== =============
Periods  Cycles after the tick Valid foregrounds Copies (transfers, CLEARs) Period cycles
======== ===================== ================= ========================== =============
1 to 2   3,688 to 5,739        0                 0 to 256 (0, 0 to 256)     320,000
3        248,052               0                 0                          320,000
4 to 9   226,290 to 226,294    0                 0                          320,000
10 to 29 226,556 to 232,727    29 to 466         8 to 64 (3 to 32, 0 to 32) 320,000
30 to 36 243,356 to 266,081    483 to 512        31 to 32 (31 to 32, 0)     320,000
37 to 46 266,590 to 266,906    512               31 to 32 (31 to 32, 0)     450,000
47       269,232               512               288 (32, 256)              450,000
======== ===================== ================= ========================== =============

Period 47 is the quantum end that hands every slot over with every foreground
valid and every slot held. Its work ends 269,232 cycles after the tick, within
the 315,000 cycles of the capacity target, and no period of the run ends
later. Every send-out frame of the run (24,064) matched the block model. The
run takes about 2.4 hours on one core, and the simulation needs less than
0.5 GB of memory.

8.14 Verification
-----------------

The allocation is checked against a transaction model written from the rules of
sections 8.1 to 8.12. Every test compares the grant, release, copy command
and statistics sequences of each BOUNDARY, the ``bgv_clr`` and ``parkv_clr``
sequences of each apply pass and every slot stream entry with the model, and
runs with the bound checker. The tests of ``dv/tests/sched`` are listed below.

========================== ============ =======================================
Test                       Size         Stimulus
========================== ============ =======================================
All urgent                 512, 256, 8  Every channel urgent at once for four
                                        quanta of three frames
Release before grant       8, 4, 2      Channels 4 to 7 hold every slot and
                                        channels 0 to 3 turn urgent
Review groups              16, 8, 3     Groups of 8, 4 and 4 channels reserving
                                        4, 2 and 0 slots, all urgent
Caps case                  16, 8, 3     A layout that breaks the bound without
                                        the caps
Changes while holding      8, 4, 2      Group, tail, new call, bypass, disable,
                                        inhibit, tone, path change, lost frame
                                        and transfers on holders
Free slot latency          8, 4, 2      New calls one at a time with free slots
Reset in BOUNDARY          8, 4, 2      Reset during a quantum end, restart
BOUNDARY length            8 and 512    Counts of section 8.12
Random groups (3 seeds)    16, 8, 4     Random configuration, classes,
                                        reservations, transfers and stalls,
                                        one group switching between all urgent
                                        and all quiet
Sharing rule               16, 8, 3     Model only, 400 random scenarios with
                                        and without the caps, and 400 from
                                        random table states with pauses
Regrouping                 8, 4, 2      Waiting channels disabled and evicted
                                        whole holders moved between quantum
                                        ends
Reservation change         8, 4, 2      The reservation case of section 8.11
Enable changes             8 and 12     Model only, described below
Overdue push               8, 4, 2      Overdue channels of group 1 take the
                                        general picks from urgent channels of
                                        group 0, which must win next
Enable change push         8, 4, 3      The restart cases of section 8.11
Reservation change push    8, 4, 2      with a disable and a reservation
                                        change
Spare channel              8 and 9, 4,  Model only, the two-group push with
                           2            a disable, with and without a spare
                                        channel, and with the losers granted
                                        slots in mid-quantum
Path change regrant        8, 4, 2      A holder with a path change pending
                                        loses its slot at a quantum end and
                                        is granted another in the same
                                        BOUNDARY
Path change regrant later  8, 4, 2      A holder with a path change pending
                                        loses its slot at a quantum end, gets
                                        none in that BOUNDARY and is granted
                                        one at a later quantum end
Path change after regrant  8, 4, 2      A holder loses its slot at a quantum
                                        end and is granted another in the
                                        same BOUNDARY, and the detector
                                        update of its path change arrives in
                                        the next PROCESS
Path change reset          8, 4, 2      A path change alone on a holder, with
                                        detector updates that must reset
                                        nothing
Mid-quantum grant keeps    8, 4, 2      A loser with AGE 1 granted a freed
                                        slot in mid-quantum keeps it at the
                                        next quantum end ahead of new calls
Mid-quantum grant loses    8, 4, 2      A mid-quantum grantee with AGE 0 loses
                                        the next quantum end and must win the
                                        one after
Release timing attack      8, 4, 2      BYPASS timed so that channel 7 is
                                        granted slots only in mid-quantum
Scan release keeps AGE     8, 4, 2      A mid-quantum grantee with AGE 1 stops
                                        requesting and requests again before
                                        the quantum end
Partial winner keeps slot  8, 4, 2      Channels 0 to 3, granted every slot at
                                        a frame boundary, win the next quantum
                                        end among eight new calls and keep
                                        their slots
Path change after grant    8, 4, 2      A channel granted at a quantum-end
                                        BOUNDARY loses HELD_FULL to a path
                                        change, loses the next quantum end and
                                        must win the one after
========================== ============ =======================================

The size gives NUM_CHANNELS, NUM_SLOTS and NUM_GROUPS. The sharing results
measured by these tests are listed below.

================================ ==============================================
Measurement                      Result
================================ ==============================================
Urgent quantum ends lost in a    At most 1 in every test, counted as section
row while waiting                8.11 restarts the bound, with waiting taken as
                                 in section 8.4
Holdings per group, all urgent   32 in every group and every quantum (reserving
at 512 channels                  16 each)
Holdings per group, review       4, 2 and 2 in every quantum
groups
Free slot grant latency          0 periods (granted at the BOUNDARY of the
                                 first period)
Model without caps               31 of 400 scenarios lose two quantum ends
Model from random table states   At most 1 lost in a row, and 392 of 400
with pauses                      scenarios meet a partial holding with AGE 1
                                 or more at a quantum end
Model with enable changes        No urgent channel loses both quantum ends in
                                 the 2,347 scenarios at 8 channels and 2,592
                                 at 12 channels that leave one waiting
Release timing attack            Channel 7 granted in mid-quantum in quanta 1,
                                 2, 4 and 6 of the attack, and holding quanta
                                 3, 5 and 7 whole
================================ ==============================================

The regrouping test (``regroup_before_quantum_end``, 8 channels, 4 slots,
reservations 2 and 0) checks the holder rule of section 8.11. Channels 2, 3, 6
and 7 of group 0 take every slot at a quantum end, and channels 0, 1, 4 and 5
of group 1 then wait as new calls. Channels 6 and 7 are urgent by ERLE, so the
first quantum end keeps them by reservation, gives the general picks to 0 and
1, releases 2 and 3 and leaves 4 and 5 waiting. In the next period 0 and 1 are
disabled and 2 and 3 move to group 1 and turn urgent, with every write keeping
the rule of section 8.11. At the second quantum end 4 and 5 are overdue and
take the general picks. With AGE raised for evicted holders, 2 and 3 would
win instead because they come first in walk order.

The enable change test runs the model alone from 4,000 random table states
at 8 channels (4 slots, 2 groups) and 4,000 at 12 channels (6 slots,
3 groups), each meeting the ownership invariants and the rule of section
8.11 with nearly every slot held. A holder has HELD_FULL set with AGE 0 or
clear with any AGE, at random, and a waiting channel has any AGE. No group
has more channels with AGE 1 or more than E(g) - R(g), the most that can have
lost the quantum end before. After a quantum end that leaves an urgent
channel waiting, random writes that keep the rule change ENABLE, classes
change, and a second quantum end follows, with or without a period between.
No urgent channel may lose both quantum ends while the condition of section
8.11 holds at both, with waiting taken as in section 8.4, so a grant in the
period between does not count as a win. States in which most slots are free
at the first quantum end are not reached. The sharing rule test draws the
same table states for its runs with pauses, in which every channel stops
requesting for single periods at random, so slots are freed and granted in
mid-quantum.

The overdue push test (``overdue_push``, 8 channels, 4 slots, reservations 0
and 2, channels 0 to 2 in group 0 and 3 to 7 in group 1) makes channels 5 to
7 of group 1 lose a quantum end and leaves two slots free in the next
period. At the second quantum end the overdue channels take the reservation
of group 1 and one general pick, so the urgent channels 0 and 1 lose, and at
the third they must win. ``enable_change_push`` and ``reserve_change_push``
run the two sequences of section 8.11 in which an urgent channel loses twice
after a disable or a reservation change, and ``a_urgent_two_quanta`` must
stay quiet. The spare channel test runs the push with two groups, 9 channels
and a disable on the model, and the same writes at 8 channels, where no
urgent channel loses twice. Both runs are repeated with the losers of group 1
taking the freed slots in mid-quantum, and they must give the same holders
and the same runs of losses.

The path change regrant test (``path_change_regrant``, 8 channels, 4 slots,
reservations 2 and 1) declares a path change on holder 2 in the period of a
quantum end in which channels 0 and 1 start new calls. The path change clears
HELD_FULL, so channel 2 ranks with AGE 0 behind the new calls, which come
first in walk order once earlier quantum ends have moved the tie pointer to 5.
The caps leave the general pick unmade, so channel 2 is released and then
granted another free slot by the frame-boundary grant pass of the same
BOUNDARY. The next apply pass pulses ``bgv_clr`` for that slot only, and its
stream entry has ``slot_reset`` set and ``slot_warm`` clear, while the slots
of the new calls keep ``slot_warm``. The test asserts each step on the model
as well, so it fails if the case is not reached.

The path change after regrant test (``path_change_after_regrant``) runs the
same layout with a poor ERLE instead of a path change on channel 2, so the
channel is released and granted again in the quantum-end BOUNDARY without
PATH_RESET. The detector update then arrives in the next PROCESS, as one that
waited in the class FIFO of slec_dtd (section 11.5) does. The first stream
entry of the new slot has ``slot_reset`` and ``slot_warm`` set, and the next
apply pass pulses ``bgv_clr`` for it and ``parkv_clr`` for channel 2, with
``slot_warm`` clear in the following entry. Every path change test also
checks that ``bgv_clr`` and ``parkv_clr`` pulse only in the apply pass.

The mid-quantum grant tests place channels 0 to 3 in group 0 and 4 to 7 in
group 1 and check the waiting rank of section 8.4. In
``mid_quantum_grant_keeps`` (reservations 2 and 0) the cap of group 0 leaves
channel 3 waiting at a quantum end, and in the next period it takes the slot
that channel 0 frees. At the next quantum end channel 3 ranks at level 2 and
takes a reserved pick ahead of the new call on channel 1, which comes first
in walk order, and keeps its slot with no CLEAR and no release.
``scan_release_keeps_age`` starts the same way, after which channel 3 stops
requesting for one period and is released by the scan pass. It requests
again before the quantum end and must win there as an overdue channel. In
``mid_quantum_grant_loses_then_wins`` (reservations 2 and 1) channel 7 is
granted a slot in mid-quantum with AGE 0 and loses the reservation of group 1
to channel 4, which comes first in walk order. It leaves with AGE 1 and must
win the quantum end after, ahead of the new calls on channels 5 and 6. Each
of the three tests also runs the deciding quantum end on a copy of the model
with the AGE of the channel set to 0, and asserts that the channel then
loses.

The release timing test (``release_timing_attack``, 8 channels, 4 slots, no
reservations, every channel urgent, quanta of three periods) checks the
mid-quantum rule of section 8.15 against timed releases. After each quantum
end the three channels other than 7 that hold no slot set BYPASS, in the next
period a holder other than 7 sets BYPASS so that its slot goes to channel 7,
and all four clear BYPASS for the quantum end. Every mid-quantum grant of
channel 7 must be followed within two quantum ends by a quantum end that it
wins, and ``a_urgent_two_quanta`` must stay quiet. The test asserts that
channel 7 loses at least one quantum end as a holder without HELD_FULL. If
such a holder ranked as a holder, channel 7 would lose every quantum end.

The top-level test ``test_mid_quantum_grant`` (Stint-LEC Verification Plan,
section 12.2) times BYPASS writes of seven urgent calls without echo so that
an echo call is granted its slot between quantum ends and meets each quantum
end with four urgent calls waiting. It checks that the call wins a later
quantum end and transfers (section 8.15).

The proofs run at 8 channels, 4 slots and 2 groups, from reset. The
environment drives the initialization stream, whole apply passes and periods
with free configuration, class updates, reservations within NUM_SLOTS,
transfer requests and quantum ends, and ends every wait of the copy engine,
the statistics port and the slot stream within three cycles. The copy engine
stand-in takes 5 cycles for a TRANSFER of one block and 1 for a CLEAR. The
proofs of the allocation and of the copy engine that ``make formal`` runs are
listed below with the engine of each. The run times of the allocation proofs
were taken with ``make formal FORMAL_JOBS=1`` on one core, and the copy tasks
were timed alone with sby as processor time on one core.

=============== ============================================ ========= ============== ===========
Proof           Properties                                   Depth     Engine         Result
=============== ============================================ ========= ============== ===========
ownership       No slot holds two channels and no channel    Unbounded smtbmc yices   Proved,
                holds two slots. The stream matches the      (k = 4)                  51 s
                grants, no bank conflict occurs and the
                free-slot FIFO stays in range.
reserve         Every group holds min(R(g), D(g)) slots      98        abc bmc3       Passed,
                once the quantum-end grant pass has ended.                            213 s
reserve_witness The check of reserve is reached with a       98        abc bmc3       Reached at
                reservation in use and more requesters                                96, 24 s
                than slots. The task must fail.
bound           Every allocation state ends within 100       180       abc bmc3       Passed,
                cycles.                                                               152 s
copy prove      Writes, clears and done pulses of TRANSFER   Unbounded smtbmc         Proved,
                and CLEAR, the source of every TRANSFER      (k = 1)   bitwuzla       18 s
                from its place in the command order, and
                progress within 8 cycles while commands
                wait, at 2 channels, 2 slots and tails of
                one and two blocks (128 taps), and the
                park-valid rules of section 9.3 on the
                channel flags, with apply resets and park
                clears in COMMIT only and every TRANSFER
                offered for a channel with park-valid set.
copy witness    Seven commands are owed at once. The task    12        smtbmc         Reached at
                must fail.                                             bitwuzla       11, 3 s
=============== ============================================ ========= ============== ===========

The ownership proof is complete. Its induction step holds because the
environment also asserts invariants that tie the shadow ownership of the
checker to the channel table, the slot table, the free-slot FIFO, the pass
pipeline and the registered grant and release events, and the allocation
states to the phase of the environment. They are proved with the properties.

The copy proof is complete as well. Its induction step holds at k = 1
because the environment asserts invariants that place every accepted command
in the command queue, in the issuing TRANSFER, in one of the three pipeline
stages or in the done register, with its kind, channel, slot and tail. They
tie the records of TRANSFERs and CLEARs still owed, the count of written words
and the CLEARs owed per slot to those places. A queued TRANSFER must latch a
set source flag exactly when BG-valid of its slot is set and no CLEAR of that
slot is queued ahead of it. The stall count plus the cycles until the next
write, clear or done is at most 4, and at most seven commands are owed. The
witness shows that seven can be owed.

The other depths are counted in clock cycles from reset, and each covers only
the start of a run. The reservation check falls two cycles after the scan
pass of a quantum end starts, before that pass can release anything, and is
first reached at cycle 96 in a first BOUNDARY that is a quantum end. The depth
of 98 covers the traces in which this check falls at cycle 96 to 98, with free
configuration, classes and reservations. The slot stream is left out of this
proof, so PROCESS may end in any cycle. Channels 0 to 3 are placed in group 0
and channels 4 to 7 in group 1, because abc bmc3 does not pass cycle 96 with
a free group per channel. The same count at ``alloc_done`` is asserted in
simulation only. It follows from the earlier one because the scan pass
releases only channels that no longer request.

The bound proof covers the first BOUNDARY, which starts at about cycle 20. A
quantum end without stalls lasts about 145 cycles, so the depth leaves about
15 cycles for stalls. The limit of 400 cycles on a whole BOUNDARY cannot fail
within the depth and is covered by the BOUNDARY length test.

The reservation proof covers only the first quantum end after reset with a
fixed group layout, and the two-quanta urgent bound is not proved. Both run
as concurrent assertions in simulation (Stint-LEC Known Issues, section 1.3).

8.15 Transfer rule
------------------

A transfer needs D qualifying intervals in one holding, and the interval in
which the slot is granted never qualifies. With interval length I = M / 8
frames, a holding that starts at a quantum-end grant therefore needs up to
(D + 1) I - 1 BOUNDARY phases before its transfer, depending on where the
grant falls in the channel's interval. When urgent waiters fill every general
pick of a quantum end (at least 2 NUM_SLOTS urgent requesters with no
reservations), an urgent holder ranks below every urgent waiter there
(section 8.4), so every holding ends at the first quantum end after its
grant, and the two-quanta bound of section 8.11 allows no longer holding. A
quantum shorter than (D + 1) I - 1 then lets no channel with an invalid
foreground transfer in the worst alignment, and its foreground never becomes
valid. A quantum shorter than I also contains quantum ends with no interval
end of a channel, where ACT_CUR is clear and the quantum-end passes release
the slot of a holder whose far end is active.

slec_csr therefore keeps QUANTUM at or above the transfer span
H(c) = (D + 1) I of every channel that is enabled in the shadow
configuration (Stint-LEC Interface Specification, section 7.2), which leaves
one frame of margin. A slot granted at a quantum end is then held for QUANTUM
BOUNDARY phases, which contain the granting interval and D whole intervals in
every alignment, and the transfer at the quantum end that ends the holding is
made before the reallocation (section 8.8). Every quantum contains at least
two interval ends of every enabled channel, so the quantum-end passes, which
take activity from ACT_CUR alone, see the activity of the running quantum.
This holds from the first quantum that starts after a change of QUANTUM,
CH_XFER or ENABLE has been applied.

A slot granted by a frame-boundary allocation in mid-quantum leaves HELD_FULL
clear, so at the next quantum end its holder ranks at its waiting level with
the AGE that it had when the slot was granted (section 8.4). If it wins there,
it keeps the slot for the whole next quantum. If it loses, it leaves with its
AGE raised and is overdue at the quantum end after, which an urgent channel
wins under the conditions of section 8.11. An urgent call granted a slot in
mid-quantum therefore starts a whole-quantum holding at one of the next two
quantum ends. The same holds for a holder that lost HELD_FULL to a new call or
a path change.

slec_csr keeps the span of a channel as its code (D + 1) x 2^MSEL, so that
H = 8 x code. The 60 (MSEL, D) pairs give only 39 codes, because pairs such
as (0, 7) and (1, 3) share a span. slec_csr_span keeps a count of the
shadow-enabled channels for each of these codes, beside the enabled counts of
the sharing rule. An accepted CH_CTRL or CH_XFER write, in the cycle of its
shadow write, removes its channel from the count of its old code when it was
enabled and adds it to the count of its new code when it is enabled after the
write. A CH_CTRL write that keeps ENABLE set therefore changes no count. The
init stream clears every count. The largest code with a nonzero count is
found in three register stages (the codes in use, the highest code of each
chunk of 16 codes, the highest chunk), and a QUANTUM write launched at the
earliest cycle after the last change still compares with a settled value.

A CH_CTRL or CH_XFER write first reads the shadow CH_CTRL and then the shadow
CH_XFER of its channel, each through the access grant of a configuration read
(the second in the FETCH state), and then enters CHECK, as a QUANTUM write
does. The check runs there beside the sharing check, in two register stages,
and compares one span with one limit as listed below. Other CH_CTRL and
CH_XFER writes pass the transfer rule. A write refused by either rule changes
no count and no register.

============================= ==================== ================
Write                         Span                 Limit
============================= ==================== ================
CH_CTRL that sets ENABLE      Shadow span          QUANTUM register
CH_XFER to an enabled channel Span written         QUANTUM register
QUANTUM                       Largest enabled span Value written
============================= ==================== ================

A CH_CTRL or CH_XFER write takes three grants of the shadow and 14 cycles
without a pass, and a QUANTUM write takes 7 cycles (Stint-LEC Interface
Specification, section 7.1).

9. Memory unit
==============

9.1 Operation
-------------

slec_mem holds the foreground, park, history and background memories, the
validity flags, the readback path, the copy engine, the error log and the
scrubber. Every request is registered when it is accepted and drives its
memory in the next cycle, so at most one access reaches each memory in a
cycle. Write data are encoded before the request register (section 14.5). The
four memories have a read latency of three cycles (section 9.7). Their
registered read data pass one registered decoder stage and are then zeroed or
selected by bank on the way to the port, which gives every read port a fixed
latency of five cycles (``SLEC_FG_RD_LAT`` and ``SLEC_BG_RD_LAT``).

The requesters of each memory are listed below in priority order. A
requester with no backpressure is always served, and the valid/ready ports
are refused in the cycle in which a higher one asks for the same memory.

============== ==============================================================
Memory         Requesters, highest first
============== ==============================================================
Foreground     fg coefficient read, copy engine, readback, scrubber
Park           bg park write, bg warm read, readback, scrubber
History        fg history read, history write, bg history read, readback,
               injection
Background     bg coefficient write, bg coefficient read, copy engine,
(each bank)    readback, injection
============== ==============================================================

The engines and the copy engine never meet on a memory in a legal frame,
because the engines run in PROCESS and the copy engine in BOUNDARY. The copy
engine never touches the park memory. The bound checker asserts this, and it
asserts that a bg read and a bg write of one cycle fall in opposite banks
and that a park read and a park write never meet.

A read sees every write accepted in an earlier cycle and every flag change up
to and including the cycle of its request. History is not read during COMMIT,
where the fill counts of written channels run ahead of the head until
``hist_advance``. fg must not request history then, and mem holds
``bg_hist_req_ready`` low and delays readback of history until COMMIT ends.

9.2 Ports
---------

The ports are those of the interfaces in sections 4.4, 4.5, 4.7, 4.11 and
4.12, with the widths below. CH is log2(NUM_CHANNELS) and SL is
log2(NUM_SLOTS).

====================== ============ ==== =====================================
Port group             Widths       Dir  Handshake and latency
====================== ============ ==== =====================================
init_valid, _index     1, CH        in   none
seq_phase              2            in   level
apply_*                1, CH, 157,  in   none
                       1, 1
hist_wr_*              1, CH, 128   in   valid/ready; ready is low while
                                         fg requests history and while an
                                         injection into history is open
hist_advance           1            in   pulse
fg_fgv_req/rsp         1, CH / 1    in   none, response after 5 cycles
fg_coef_req/rsp        1, CH, 6 /   in   none, response after 5 cycles
                       256
fg_hist_req/rsp        1, CH, 8 /   in   none, response after 5 cycles
                       128
bg_hist_req/rsp        1, CH, 8 /   in   valid/ready, response 5 cycles
                       128, 1            after acceptance, with
                                         ``bg_hist_rsp_error``
bg_coef_rd_req/rsp     1, SL, 6,    in   none, response after 5 cycles,
                       1, CH /           with ``bg_coef_rd_rsp_error``
                       384, 1
bg_coef_wr_*           1, SL, 6,    in   none
                       384, 1, CH
bg_bgv_set_*           1, SL, 5     in   none, with the slot's TAIL
bgv_clr_*              1, SL        in   none
bg_parkv_set_*         1, CH        in   none
parkv_clr_*            1, CH        in   none
copy_cmd_*             1, 2, CH,    in   valid/ready
                       SL, 5
copy_done, copy_idle   1, 1         out  pulse, level
rb_req/rsp             1, 2, 9, 11  in   valid/ready, one request open,
                       / 24, 1           with ``rb_rsp_error``
mem_stat_*             1, CH, 3, 32 out  valid/ready, STATE updates
                                         (section 9.3)
ecc_scrub_words        10           in   level
ecc_clear_*            1, 4         in   pulse
inject_*               1, 2, 9, 8,  in   level, fields stable while
                       9, 1, 9, 1        ``inject_valid`` is high
inject_done            1            out  pulse
ecc_count,             128, 128     out  level, register layouts
ecc_capture
ecc_corrected,         1, 1         out  pulse
ecc_uncorrectable
====================== ============ ==== =====================================

Every ready output is low while the unit's registered reset is low and in
the cycle after it rises, before the unit's flops have run.

9.3 Validity flags
------------------

FG-valid, park-valid, the fill count, ENABLE and TAIL of every channel and
BG-valid and the tail of every slot are kept in flops, because several ports
look them up in the same cycle. A foreground or park word at or above the
channel's TAIL x 4 and a background word at or above the slot's tail x 4 are
invalid, as are the words of a cleared flag. Their updates are listed below.

===================== ======================================================
Event                 Effect
===================== ======================================================
Reset, init stream    Every flag and count of the channel (and of the slot
                      with the same index) cleared
Apply                 ENABLE and TAIL stored. With ``apply_new_call`` or
                      ``apply_tail_change``: fill count, FG-valid and
                      park-valid cleared
History write         Fill count incremented if ENABLE is set, saturating
                      at NUM_TAPS / 8 + 1
Transfer done         FG-valid set
``bg_parkv_set``      park-valid set
``parkv_clr``         park-valid cleared
``bg_bgv_set``        BG-valid set, slot tail taken from ``bg_bgv_set_tail``
``bgv_clr``, CLEAR    BG-valid and slot tail cleared
===================== ======================================================

An apply and a history write of one channel in the same cycle act in that
order, so the write uses the new ENABLE and counts from zero after a reset.
A clear of BG-valid or park-valid wins over a set in the same cycle, and the
init stream wins over every other event. A transfer sets FG-valid only while
park-valid is set, because it comes only from a slot that ran sweep 7 in the
PROCESS before it, and park-valid is cleared only in COMMIT and by the init
stream. FG-valid without park-valid is left only by ``parkv_clr`` after a path
change, until the channel's next sweep 7, new call or tail change. The bound
checker asserts both rules for every channel, and the copy formal run proves
them.

FG-valid and park-valid are reported to slec_csr as ST_STATE bits 3 and 4 on
``mem_stat_*``, with ``mem_stat_id`` = ``SLEC_STAT_STATE`` and every other
bit zero. Each channel keeps a copy of the two flags it last reported, cleared
with the flags. A scan visits one channel per cycle in ascending order and
wraps. When the channel's flags differ from its copy, the flags are loaded
into a one-entry output register, the copy takes them, and the scan moves on.
While the register is still full, the scan waits at that channel. No other
port ever waits for a report, and the last value reported for a channel
always equals its flags once the scan has passed it after the last change.
Changes that cancel each other between two visits of the scan are not
reported, and a report follows its change by at most NUM_CHANNELS cycles plus
the stalls of ``mem_stat_ready``.

9.4 History addressing
----------------------

A build keeps NUM_TAPS / 8 + 1 history words per channel (129 at full size).
The word of lag L is (head - L) mod (NUM_TAPS / 8 + 1), and the address is
``(channel << log2(NUM_TAPS / 8)) + channel + word``. A lag at or beyond the
fill count returns zero. A lag beyond the history is read as lag 0, so the
access stays inside the channel's region, and returns zero.

9.5 Readback
------------

Readback takes one request at a time. The request is decoded in the cycle
after acceptance and issued in the first cycle in which its memory is free
(and, for history, COMMIT has ended). The response follows five cycles after
the issue, and the next request can be accepted in the cycle of the response.
``rb_rsp_error`` is set with a response whose word was uncorrectable, and the
element then reads as zero.
Invalid data read as zero as in section 7.6 of the Stint-LEC Interface
Specification, and foreground and park taps at or above the channel's applied
TAIL also read as zero. A read that meets a copy returns the word as it was
before or after the copy. A park read in PROCESS waits for slec_bg like any
engine read, and returns each word as it was before or after the write of
sweep 7, so the words of one region can come from two frames.

9.6 Copy engine
---------------

Commands are queued in a four-entry FIFO and executed in the order they are
accepted, only in BOUNDARY. There are two kinds, listed below.

========= ====================== =================== ========================
Kind      Source                 Destination         Effect
========= ====================== =================== ========================
TRANSFER  Background of the slot Foreground of the   (b + 128) >> 8,
          (zero without          channel             saturated to 16 bits,
          BG-valid)                                  FG-valid set
CLEAR     none                   none                BG-valid of the slot
                                                     cleared
========= ====================== =================== ========================

A TRANSFER moves TAIL x 4 words, one word a cycle, from word 0 upwards. Its
cycles are listed below, with W = TAIL x 4 and k from 0 to W - 1.

====== ======================================================================
Cycle  Action
====== ======================================================================
0      Start. BG-valid and the tail of the slot are latched as the source.
k + 1  Read of background word k, in bank k mod 2, if k is below the
       source tail x 4
k + 4  Word k returned by the memory
k + 5  Word k decoded
k + 6  Word k rounded, encoded and written to foreground word k
W + 5  Last write, with FG-valid set in the same cycle
W + 6  ``copy_done``
====== ======================================================================

A CLEAR makes no memory access. It clears BG-valid of its slot in the cycle in
which it starts, so a TRANSFER of that slot queued behind it reads zero, while
a TRANSFER ahead of it has already latched its source flag. The CLEAR then
passes the five pipeline stages as a tag with no read, and ``copy_done``
follows stage 5, so the done pulses stay in command order. A word that is not
read (no source, or at or above the source tail) and a word that decodes as
uncorrectable are written as zero. Each word read is logged as a background
read. Up to nine commands can be owed at once (three queued, six started). A command starts one
cycle after the previous one has issued its last read, so in a run of queued
commands a TRANSFER takes TAIL x 4 + 1 cycles and a CLEAR one cycle. Every
TRANSFER reads the background and writes the foreground, so no command waits
for the writes of the one before it. ``copy_idle`` is high when no command is
offered, queued or in flight. TAIL must be 1 to NUM_TAPS / 64, and a larger
value is clipped to the build.

Parks and warm loads are not copies. slec_bg writes the park region in the
last sweep of every frame and reads it in sweep 0 of a granted slot (section
6.11). This engine write path was chosen over a copy engine that moves two
words a cycle for the reasons below.

* It removes every park and warm load from BOUNDARY, which then carries at
  most one transfer per slot and one CLEAR per grant. The worst quantum end
  stays within both targets with IPNLMS, whereas a two-word engine exceeds
  the foreground target when every slot transfers, is parked and is
  warm-loaded (table below).
* No memory changes its size, word or banking. A two-word engine needs the
  foreground and park memories in two banks by word parity, or 512-bit
  words, and a write converter twice as wide.
* The park words are rounded as a park copy rounds them, and a warm read
  returns what a warm load writes, so the background models and send-out
  are those of the copy form.
* A warm read never uses the foreground memory, which slec_fg reads in
  PROCESS at the highest priority, and needs no foreground fallback because
  a transfer sets FG-valid only while park-valid is set (section 9.3). After
  a path change FG-valid stays set without park-valid, and the warm read
  then returns zero, the intended start for the new path.

The cost is one park write per word in sweep 7 of every occupied slot, and
a warm read port on the park memory.

The copy cycles of a BOUNDARY are the cycles in which ``copy_idle`` is low. A
run of commands costs its command cycles plus 7 (the cycle of the offer, five
pipeline stages and ``copy_done``). The copy figures below were measured with
the three-stage pipeline of release 1.0, which cost 5, and have not been
measured again. With parks and warm loads copied in
BOUNDARY, the quantum end of the NLMS run of section 6.12 took 593 copy cycles
(nine commands of 65 cycles, one 3-cycle wait at the change of direction and
these 5) and 1,093.2 background cycles per slot-frame with them charged. The
transfers of a BOUNDARY are forwarded in the transfer pass at its start, faster
than the engine takes them, and form one run. The CLEAR commands follow the
grant passes and can arrive one at a time, so the reckoning charges each CLEAR
as a run of its own (6 cycles).

A slot that runs its power sweep in a frame never transfers in that frame's
BOUNDARY, because a grant starts a new interval of at least 8 frames (M is at
least 64 samples), and a new call, a tail change, a lost period and a path
change spoil the interval of that frame (section 7). The reset slots and the
transferring slots of one frame are therefore at most NUM_SLOTS together.

The reckoned frames at 1,024 taps, 8 channels and 4 slots are listed below.
The busy cycles are taken from the measured quantum-end frame of
``test_adapt_capacity`` (4,124 foreground cycles, and 3,780 background cycles
with NLMS), with 64 cycles added for IPNLMS. The foreground figure is per
channel-frame and the background figures are per slot-frame, with the
frame's own copies charged.

=================================================== ====== ====== ======== ========
Frame                                               Copy   FG     BG       BG
                                                                  NLMS     IPNLMS
=================================================== ====== ====== ======== ========
Quantum end as measured, 1 transfer and 4 grants    94     527.3  968.5    984.5
Quantum end, 4 transfers and 4 grants               289    551.6  1,017.3  1,033.3
Frame after a quantum end, 4 reset slots, 4 grants  24     518.5  1,035.0  1,051.0
Two-word engine, 1 transfer, 4 parks, 4 warm loads  305    553.6  1,021.3  1,037.3
Two-word engine, 4 transfers, 4 parks, 4 warm loads 404    566.0  1,046.0  1,062.0
Target                                                     560    1,100    1,100
=================================================== ====== ====== ======== ========

The third row adds its copies to a slot-frame of 1,029.0 cycles, taken as a
frame in which every slot runs its power sweep (4 x 974 cycles and the 220
fixed cycles of the quantum-end frame). The second and
third rows are reckoned, and the second is measured below. The two-word rows
take a command as TAIL x 2 + 1 cycles and keep the 3-cycle wait at a change of
direction. At full size the hand-over quantum end of section 8.13 carries 256
CLEAR commands where the copy form carried 256 parks and 256 warm loads.

At 8 channels no BOUNDARY carries more than one transfer, because interval ends
are staggered by channel number modulo 8 (section 7.1). The quantum end of the
second row is therefore measured on a build of 32 channels, 1,024 taps, 4 slots
and QUANTUM 16, in which 8 channels carry calls. Four holders are placed on
channels whose interval ends fall in quantum-end BOUNDARY phases (channels 1,
9, 17 and 25 in the run). Four waiters start as new calls in the first half of
a quantum after 16 periods. Every channel runs with MSEL 0, D 1, THETA and
GAMMA 255 and an ERLE threshold of 0, so the slots pass between the two sets at
every quantum end and a converging background qualifies at every interval end
that it holds through. The third quantum end after the waiters start is
measured, when all eight foregrounds are valid. The runs read the transfer
count and state of the eight channels before and after that quantum end, and
fail unless every holder transferred and was released and every waiter was
granted a slot. They are the slow runs ``test_adapt_quantum_end_nlms`` and
``test_adapt_quantum_end_ipnlms`` in ``dv/tests/top_adapt`` (``python3 -m
pytest -m slow dv/tests/top_adapt/test_top_adapt.py -k quantum_end``).

The measured quantum end is listed below, per channel with a call for the
foreground and per slot-frame for the background, with the copies of its own
BOUNDARY charged.

========================================== ====== ====== ======== ========
Frame                                      Copy   FG     BG       BG
                                                         NLMS     IPNLMS
========================================== ====== ====== ======== ========
Quantum end, 4 transfers and 4 grants      271    549.8  985.8    1,001.8
Target                                            560    1,100    1,100
========================================== ====== ====== ======== ========

The frame takes 4,127 foreground cycles with either update, against 4,126 in
the quantum-end frame of ``test_adapt_capacity``, so the channels without a
call add almost nothing. It takes 3,672 (NLMS) and 3,736 (IPNLMS) background
cycles. The 271 copy cycles are one run of four transfers and four CLEAR
commands (4 x 65 + 4 + 7), whereas the reckoning charged each CLEAR as a run
of its own. The heaviest background frame of both runs is the frame after
the first handover, in which every slot is reset, at 1,003.0 (NLMS) and
1,019.0 (IPNLMS) cycles per slot-frame with no copies in its BOUNDARY.

9.7 RAM tiling
--------------

Under ``SYNTHESIS`` the RAM wrapper tiles each memory onto one kind of ASAP7
fakeram macro in rows (by address) and columns (by bit), and a memory under
4,096 bits stays in flops. The kind is the one with the smallest total area,
where each macro is charged 1,500 square microns on top of its own area for
halo and pin access. The macros drive undefined data except in the cycle
after a read, so the wrapper takes the word only in that cycle and holds it
in flops until the next read.

The wrapper parameter ``READ_LATENCY`` selects one of two forms, and the
behavioural model of simulation has the same latency as the tiling in both.
Every RAM outside slec_mem uses the plain form.

============ ======= ==========================================================
Form         Latency Structure
============ ======= ==========================================================
Plain        1       Address, data and enable go straight to every macro. The
                     row read is selected in the next cycle and held in flops.
Staged       3       Every macro row has its own registered enable, address
                     and write data, and every macro its own registered read
                     select. The columns are AND-OR multiplexed into an output
                     register that loads only in the cycle after a read.
============ ======= ==========================================================

The staged form is used by the foreground, park, history and background
memories of slec_mem, so no net drives more than one row of macros (at most
12 macros at full size). The row copies carry the synthesis keep attribute,
because Yosys would otherwise merge registers with equal inputs.

The tilings of the memories are listed below.

============= ================= ================== ==========================
Memory        Full size         16 channels,       Macros (full, reduced)
                                256 taps
============= ================= ================== ==========================
Foreground    32,768 x 312      256 x 312          2048x39 16 x 8,
                                                   256x256 1 x 2
Park          32,768 x 312      256 x 312          as foreground
History       66,048 x 156      528 x 156          2048x39 33 x 4,
                                                   256x256 3 x 1
Background    2 x 8,192 x 468   2 x 64 x 468       2048x39 4 x 12,
                                                   64x256 1 x 2 per bank
============= ================= ================== ==========================

The stored words carry the check bits of section 14, so the full-size unit
has 484 macros, 48 more than release 1.0, and the unit at the layout size has
11.

The park memory takes its write data from the rounding register of section
6.11, which drives the staged row copies, and its registered read data join
the background read response in the output multiplexer. Every RAM output
therefore stays registered, and no net drives more than one row of macros.

Mapped to ASAP7 by make synth, the unit has 200,006 cells at full size and
56,819 at 16 channels and 256 taps, macros included. The netlists are timed in
section 10.3.

9.8 Verification
----------------

The unit testbench drives every port at once from a reference model of the
rules above: random traffic in COMMIT, PROCESS and BOUNDARY, history
wrap-around, same-cycle apply and history write, park clears in COMMIT,
readback of every kind, copies in every order of direction, and a reset in
mid-traffic followed by requests in the first cycle after it. It runs at 8
channels and 64 taps, at 16 channels and 128 taps, and at 16 channels and 256
taps on the macro array of the synthesis path with macro models. The wrapper
is also tested alone on five tilings. The error-correction checks of the unit
are listed in section 14.5. A SymbiYosys run on the copy engine and the channel flags
checks the copy and park-valid properties of the bound checker as immediate
assertions (section 8.14).

The checks of the copy engine and of the park path are listed below.

=================== ==========================================================
Item                Check
=================== ==========================================================
Bound checker       The copy engine never accesses the park memory, a CLEAR
                    makes no access and clears only its own slot, a park
                    write or warm read happens only in PROCESS, a park read
                    and write never meet, ``bg_parkv_set`` follows a park
                    write of word TAIL x 4 - 1 of its channel, a transfer
                    sets FG-valid only with park-valid set, FG-valid
                    outlives park-valid only after ``parkv_clr``, and
                    ``parkv_clr`` comes only in COMMIT and takes effect in
                    the next cycle.
Top invariants      A park write and a warm read name the channel that holds
                    the slot of the same access.
Copy formal run     Kinds TRANSFER and CLEAR only. The fg-only write rule,
                    the source of every TRANSFER before and after a CLEAR of
                    its slot, and one ``copy_done`` per command in order are
                    proved by k-induction (section 8.14). The park path lies
                    outside the engine and is checked in simulation only,
                    except the park-valid rules of section 9.3, which the
                    run proves on the channel flags.
Unit model          Park write and warm read ports. Park-valid is set by
                    ``bg_parkv_set`` and is not cleared by a transfer.
Unit testbench      Transfers and clears in every order after a PROCESS with
                    park writes and warm reads, readback of park during
                    sweep 7, and a reset in the quantum-end frame.
Block model         Parks every holder at the end of PROCESS, reads warm
                    slots from park, clears BG-valid on a grant and clears
                    park-valid at the apply beat of a pending path change.
Background tests    ``slot_warm`` entries, park words against the rounding
                    of the written words, ``bg_parkv_set`` timing.
Capacity tests      The charged foreground run and an IPNLMS run of the same
                    frames (section 6.12).
Scheduler tests     The transaction model carries ``slot_warm``, set by a
                    grant and cleared by the stream entry and by
                    ``bgv_clr``, and every stream entry is compared with it.
=================== ==========================================================

10. Synthesis and timing
========================

10.1 Flow
---------

``make synth`` runs the synthesis step of the OpenROAD flow scripts on ASAP7
with the slang front end and ``SYNTH_ARGS = -noabc``. The front end defines
``SYNTHESIS``, so every RAM wrapper of 4,096 bits or more is tiled onto
fakeram macros and no large array reaches Yosys as a memory. The block is
synthesized at full size (512 channels, 1,024 taps, 256 slots), every unit
top is synthesized alone at full size and at the layout size of 16 channels
and 256 taps, and the submodules that layout takes alone (section 10.5) at
the layout size. ``RUNS`` selects a subset, for example
``make -C syn synth RUNS=slec_mem/full``, and ``make -C syn report``
summarizes runs already made.

Two runs are assembled from the netlists of their parts rather than
synthesized whole. The flow first synthesizes the shell of the run with the
parts as black boxes, and ``syn/stitch.tcl`` then links the part netlists
into it and flattens the result, which is timed like any other netlist. The
parts are listed below.

============ =============================== ==================================
Run          Parts                           Reason
============ =============================== ==================================
slec_bg      slec_bg_lane                    The 16 lanes are one module, so
                                             one lane is mapped instead of 16
slec_top     The eleven unit netlists of the A flat run reached ABC only after
             same size                       38 minutes, and ABC then maps the
                                             whole block in one call
============ =============================== ==================================

No logic is optimized across a part boundary, so an assembled netlist keeps
the boundary buffers of its parts and no constant crosses a boundary. Only
cells that drive nothing once the parts are linked are removed, such as the
drivers of unit outputs that the block leaves open, so the block has 5,946
cells fewer than the sum of its units. The runs must come after their parts
in ``RUNS``, which is the default order.

OpenSTA then times every netlist at the slow corner (WC, SS libraries) and
the fast corner (BC, FF libraries). ``syn/report.py`` collects the cell
counts, the slack and the worst path into and within every unit and memory.
The target fails when a netlist or a report section is missing, cut short or
cannot be parsed, when a timing report is older than its netlist, when a
timing run ends with an error, meets a cell without a timing model or finds no
constrained setup or hold path, and when a run has negative setup slack at
either corner. A negative hold slack is listed without failing the target,
because the netlist has no clock tree yet (section 10.2). The reports round
to 0.1 ps, so a slack printed as -0.0 counts as negative, here and in make
pnr. One synthesis runs at a time, and all output is placed in
``build/syn/``. ``syn/config.mk`` and ``syn/constraints.sdc`` serve both make
synth and make pnr.

10.2 Constraints
----------------

The constraints are listed below. Times are in picoseconds, the unit of the
ASAP7 libraries.

=================== ======== ================================================
Constraint          Value    Note
=================== ======== ================================================
Clock period        2,222    450 MHz on ``clk``, rounded down to the
                             picosecond
Input delay, max    666.6    30% of the period, every input but ``clk``
Input delay, min    40       Just under the fastest flop output beyond the
                             port
Output delay, max   666.6    30% of the period, every output
Output delay, min   -20      Hold time of the capturing flop beyond the port
Port delay origin            Clock pin of the first DFF cell of the design
Input drive         BUFx2    The driver the platform gives ABC
Output load         3.9 fF   The load the platform gives ABC
=================== ======== ================================================

The flow takes the ABC delay target from the ``set clk_period`` line of
``syn/constraints.sdc`` by pattern, so the period is written there as a plain
number.

The port delays are given from the clock pin of one flop of the design
(``-reference_pin``), because the neighbouring blocks hang on the same
balanced clock tree. Given from the ``clk`` port, they would leave every
input short of its hold time by the insertion delay once the tree is built,
which in slec_mem came to -458 ps of input hold at BC on 2,536 endpoints,
more than the hold repair may buffer. Before the tree exists the clock is
ideal and the reference adds nothing, so the synthesis figures do not change.

Every unit registers ``rst_n`` in its own reset stage (``slec_reset_stage``)
and resets its flops from the stage outputs only. The block port therefore
drives a few flops, one or more per unit, and every reset path inside a unit
is one register-to-register hop. A unit takes one stage copy per submodule
group that holds reset flops, so that no copy drives more than one part of
the floorplan. Each copy is a one-bit register whose process carries a keep
attribute, because synthesis would otherwise merge the bits of a vector and
flops with equal inputs. Submodules take a copy through their ``rst_n`` port
and never register it again, so every flop of the block leaves reset at the
same edge.

The copies of each unit are listed below. slec_top holds no flops and has no
stage.

============ ====== ==========================================================
Unit         Copies Parts driven, one copy each
============ ====== ==========================================================
slec_ingress 4      Unit control, receive-in receiver, send-in receiver,
                    history commit
slec_mem     6      Port arbitration, validity flags, copy engine, readback,
                    error log, scrubber
slec_fg      3      Control and its FIFOs, MAC array, output stage
slec_bg      2      Unit control, step and reciprocal
slec_xfer    8      Unit control, six banked state RAMs, output queue
slec_sched   3      Phase completion, sequencer, slot allocator
slec_csr     4      APB and unit control, configuration, statistics, events
slec_egress  1      Whole unit
slec_dtd     4      Unit control and class FIFO, state RAM, beat pipeline,
                    report queue
slec_nlp     4      Unit control, rule pipeline, frame buffer, statistics
slec_tone    1      Disabler core, absent when TONE_EN is 0
============ ====== ==========================================================

make synth cuts the paths from the stage outputs (``syn/sta.tcl``), because
before placement each copy is one unbuffered driver with up to thousands of
loads, and its delay means nothing until the placer's repair step has built a
buffer tree. This is the only timing exception, and the constraint file has
none. make pnr times every path of the tops it lays out, the reset nets
included. The reset paths of the full-size runs, of the block and of the unit
parts timed by synthesis alone (section 10.5) are therefore not timed
(Stint-LEC Known Issues, section 1.4).

Synthesis builds no buffer trees for high-fanout nets. A path whose largest
single stage takes nanoseconds is therefore load-bound rather than
logic-bound, and the report gives the largest stage delay of each worst path
to tell the two apart.

The netlist has no clock tree either. The staged RAM form drives every macro
pin straight from a flop, and at BC the flop's clock-to-output delay (about
44 to 48 ps) falls just short of the 50 ps hold time of the fakeram pins.
These pins are left to the hold repair that the flow runs after clock tree
synthesis, and no exception is written for them.

10.3 Results
------------

The units and the block were synthesized at full size and timed at both corners
by ``make synth`` in ``syn/`` on the present RTL. Every run was made by ``make
netlists`` into one build, with slec_sched and the block last (``make netlists
RUNS="slec_sched/full slec_sched/reduced slec_top/full"``), and ``make timing``
timed it and ``make report`` summarized it. The figures are listed below in
picoseconds. Cell counts include the fakeram macros, whose number follows in
parentheses.

============ ============= ======== ======= ======== =======
Run          Cells         Setup WC Hold WC Setup BC Hold BC
============ ============= ======== ======= ======== =======
slec_ingress 47,732 (22)   740.6    33.8    818.0    20.4
slec_mem     200,006 (484) 648.6    25.9    774.8    -2.3
slec_fg      57,310 (2)    658.0    31.2    1,324.5  15.4
slec_bg      224,668 (6)   587.8    25.9    1,343.9  9.2
slec_xfer    40,918 (10)   750.5    41.3    1,174.0  15.4
slec_sched   57,342 (2)    744.1    31.2    819.6    14.1
slec_csr     100,928 (18)  440.0    33.8    672.4    20.1
slec_egress  5,956 (0)     1,187.6  25.9    1,381.1  27.2
slec_dtd     28,859 (15)   468.6    25.9    1,017.4  -2.3
slec_nlp     21,011 (6)    788.8    33.8    1,269.2  15.4
slec_tone    65,949 (14)   653.9    25.9    1,128.7  1.4
slec_top     844,536 (579) 587.8    47.3    1,292.6  -2.3
============ ============= ======== ======= ======== =======

No run has negative setup slack at either corner, so no unit was pipelined
further. The worst setup path of slec_csr at WC, the lowest of the units,
runs from a statistics handshake input to a ready output through ten cells,
and it carries both port delays of section 10.2. The worst setup path of the
block at WC lies in slec_bg, from the reciprocal of the step pipeline at a
logic depth of 32, and a lane alone (slec_bg_lane, 11,410 cells) keeps
212.0 ps with its inputs taken from ports. The decode stage of slec_mem is
not its worst path at either size. Error correction added 68,000 cells and 48
macros to slec_mem at full size.

The only negative slack is the hold of staged flop-to-macro pins at BC
(section 10.2). It is -2.3 ps in slec_mem (42,975.6 ps total), in slec_dtd
(41.8 ps total, report queue RAM) and in the block (43,017.4 ps total). At
the layout size slec_mem (56,819 cells, 11 macros) has the same -2.3 ps
(4,683.5 ps total).

10.4 Memory unit timing
-----------------------

The memories of slec_mem use the staged RAM form of section 9.7 for timing.
In the plain form one cell drove the address or select net of 132 (history)
or 112 (foreground, park) macros, and that single stage took 2 to 13 ns
before any buffer was inserted, so slec_mem alone failed setup by 13,362 ps
at WC and the block by 4,828 ps. In the staged form a row register drives at
most 12 macro pins. The worst setup path of the unit at WC is then the
combinational path from ``fg_hist_req_valid`` to ``hist_wr_ready`` at 648.6
ps, which carries both port delays, and the worst path into a flop ends in
the fill counters of ``u_flags`` at 671.7 ps (section 10.3). The only
negative slack left is the hold of the flop-to-macro pins at BC.

The error-correction stages of section 14 are listed below with their worst
setup slack at WC in the full-size netlist, in picoseconds.

=============================== ========== ==================================
Stage                           Slack (ps) Worst path
=============================== ========== ==================================
Decode, background              1,327.0    Bank 0 read data register to
                                           ``u_decode.fixed_reg``
Decode, park                    1,372.6    Read data register to
                                           ``u_park_decode.fixed_reg``
Decode, history                 1,382.3    Read data register to
                                           ``u_hist_decode.fixed_reg``
Decode, foreground              1,383.0    Read data register to
                                           ``u_fg_decode.fixed_reg``
Encode, background write        1,227.7    ``bg_coef_wr_data`` to
                                           ``bg_write_data1_reg``
Encode, history write           1,256.8    ``hist_wr_data`` to
                                           ``hist_write_data1_reg``
Encode, park write              1,280.9    Rounding to
                                           ``park_write_data2_reg``
=============================== ========== ==================================

10.5 Layout
-----------

make pnr runs the flow at 16 channels and 256 taps up to its ``finish`` step,
one top after another with ``PNR_CORES`` threads (one by default). A unit over
about 40,000 cells is split along its submodules. A layout that fails does not
stop the others.

The detailed router works on the die a quarter at a time and keeps every
routed clip of a quarter until that quarter is done, so its memory follows the
die area as well as the cell count. The runs of ``make layouts`` gave about
1 GB, plus 0.3 MB per square micron of die, plus 0.18 MB per cell, with three
or four threads, and routed the larger tops in 17 to 51 minutes with three to
six threads. Six threads took slec_sched to 12.0 GB, against 10.4 GB with
three. The floorplan of each
top is set in ``syn/config.mk`` to keep that memory near 10 GB, as listed
below.

================ ==============================================================
Top              Floorplan
================ ==============================================================
slec_mem         Die of 201 x 251 um with the 11 macros placed by
                 ``syn/slec_mem_macros.tcl`` in three rows, placement density
                 0.55. Every pin edge of a macro faces a channel of 11 to 16
                 um that holds its own logic, so the launching flops of the
                 macro inputs sit beside their macro. I/O pins on M4 to M7
slec_ingress_rx  Die of 140 x 122 um with the six macros placed by
                 ``syn/slec_ingress_rx_macros.tcl`` in the same way,
                 placement density 0.55
slec_xfer,       50 % utilization, placement density 0.65
slec_bg_step,
slec_csr_stats
slec_nlp,        45 % utilization, placement density 0.60, because their pin
slec_fg_mac      count sets the perimeter
slec_sched,      30 % utilization, placement density 0.45
slec_csr_cfg
Other tops       40 % utilization, placement density 0.55
================ ==============================================================

slec_sched and slec_csr_cfg keep the settings they were routed with. Their
30 % was chosen because at 40 % the first layouts of slec_sched and slec_xfer
left thousands of violations to the detailed router.

The macro rows of slec_mem are listed below. The four macro columns start at
x = 12.00, 61.25, 110.50 and 159.75 um, and every macro has its pins on its
left edge, so each pin edge faces a channel of 16 um (11 um in the first
column). Each row origin puts the macro pins on M4 tracks.

====== ======= ====== ========================================================
Row    y (um)  Orient Macros, left to right
====== ======= ====== ========================================================
Bottom 7.968   R0     Background bank 0 columns 0 and 1, bank 1 columns 0 and
                      1 (fakeram7_64x256)
Middle 64.800  R0     Foreground columns 0 and 1, park columns 0 and 1
                      (fakeram7_256x256)
Top    158.760 MX     History rows 0, 1 and 2 (fakeram7_256x256). The fourth
                      column holds logic only.
====== ======= ====== ========================================================

The channels are 16 um wide rather than the 10 um of release 1.0, because the
decoders, encoders and wider row registers take about 8,300 square microns
of cells at the layout size. That is 57 % of the rows that 10 um channels
leave between the 2 um halos, more than a placement density of 0.55 allows.

The I/O pins of slec_mem, slec_ingress_rx, slec_xfer, slec_sched,
slec_bg_step, slec_csr_stats, slec_nlp and slec_fg_mac are kept 0.5 um apart
(0.4 um on slec_nlp and slec_fg_mac). The flow's default of two tracks packed
most pins of slec_sched at minimum pitch along one edge. Spreading them did
not change the router's memory, and it keeps the edges of the smaller dies
clear. The tops are listed below with their
synthesized cell counts on the present RTL at the layout size (macros in
parentheses), from the ``make synth`` run of section 10.3.

================ =========== ==================================================
Top              Cells       Plan
================ =========== ==================================================
slec_mem         56,819 (11) One run
slec_xfer        37,057      One run
slec_sched       30,433      One run
slec_egress      5,837       One run
slec_dtd         18,933 (4)  One run
slec_nlp         32,331      One run
slec_ingress_rx  20,996 (6)  Once, placed for receive-in and for send-in
slec_fg_mac      39,198      One run, the MAC array of slec_fg
slec_bg_lane     11,410      Once, placed for each of the 16 lanes
slec_bg_step     21,964      One run
slec_bg_sum      3,077       Once, placed for each of the four lane sums
slec_tone_corr   14,468      Once, placed for each of the two correlators
slec_tone_stream 5,345       Once, placed for each of the two stream tests
slec_csr_cfg     18,472      One run, shadow configuration and passes
slec_csr_stats   28,464      One run, statistics and frame event counts
slec_csr_events  3,619       One run, event FIFO and interrupt status
================ =========== ==================================================

slec_mem has grown past the split size with error correction (from 19,639
cells in release 1.0). It is still laid out whole, in one run, and its
detailed router does not fit the machine (section 10.6).

slec_csr has 54,619 cells at the layout size, so it is split along its
submodules. The configuration, statistics and event blocks hold 50,555 of
them. slec_csr_cfg takes NUM_CHANNELS and NUM_TAPS from the flow,
slec_csr_stats takes NUM_CHANNELS, and slec_csr_events has no parameter.
slec_csr_cfg keeps its default reservation width of 72 bits, which is the
width slec_csr gives it with its default of eight groups. slec_tone has
58,447 cells (4 macros) at the layout size, so it is split as well. The two
correlators and the two stream tests hold 39,626 of them.

Five units are split, and only part of each is laid out. The rest is timed
by synthesis alone (section 10.3), until it can be placed around the split
parts as block abstracts of the flow. The division is listed below.

============ ============================= ===================================
Unit         Laid out                      Timed by synthesis alone
============ ============================= ===================================
slec_ingress Stream assembler with G.711   History commit, history RAM
             expansion and high-pass       wrapper, unit control and reset
             filter (slec_ingress_rx)      stage
slec_fg      MAC array (slec_fg_mac)       Channel table, job, coefficient
                                           and history FIFOs, output stage
                                           (slec_fg_post), unit control
slec_bg      Lane (slec_bg_lane), step     Window, state and configuration
             and reciprocal pipeline       RAM wrappers, the narrower lane
             (slec_bg_step), lane sum      sums, weighted accumulation, unit
             (slec_bg_sum, 32 bits)        control and reset stage
slec_tone    Correlator (slec_tone_corr)   Reference (slec_tone_ref), class
             and stream test               and state FIFOs, RAM wrappers,
             (slec_tone_stream)            unit control and reset stage
slec_csr     Shadow configuration and      APB access control and decode,
             passes (slec_csr_cfg),        group sharing check, transfer
             statistics and event counts   rule check and span counts
             (slec_csr_stats), event FIFO  (slec_csr_span), global
             and interrupts                registers, error correction
             (slec_csr_events)             registers (slec_csr_ecc),
                                           readback request, statistics
                                           merge (slec_csr_stat_merge) and
                                           reset stage
============ ============================= ===================================

The flow builds the clock tree with its default arguments and
``-no_insertion_delay`` (``CTS_ARGS`` in ``syn/config.mk``), so clock tree
synthesis ignores sink insertion delay when it builds and balances the tree.
With the default arguments alone the fakeram clock pins of slec_mem were
reached about 250 ps after the flops.

Every routed layout is then timed by OpenROAD (``syn/pnr_sta.tcl``) at WC
and at BC, from the final database, the constraints written by the flow and
the parasitics that the flow extracted after routing, with propagated clocks.
The report counts cells and cell area without fillers and tap cells, takes
the detailed router's violation count after its last iteration, counts
signal nets without wires, and gives the worst setup and hold slack and the
worst slack of the paths that start at ``rst_n`` or at a reset stage flop.
A datapath part with neither reports no reset path. The target fails when a
figure is missing or cannot be parsed, when a timing run ends with an error,
meets a cell without a timing model or finds no constrained path, when a top
with a reset has no path from it, or when a top has a router violation, an
unrouted net, or a negative worst or total slack at WC or BC. It also fails
when WC or BC is left out of ``CORNERS``, and when the final database of a
top is older than an earlier result of its run or older than its timing
report. A layout that fails has its final database removed, because a run
that stops early leaves the database of the previous run behind.
``PNR_TOPS`` selects the tops, for example
``make -C syn pnr PNR_TOPS=slec_egress``, and ``make -C syn pnr_report``
repeats the check on the layouts already made.

10.6 Layout results
-------------------

Release 1.0 laid out every top of section 10.5 in one build, and one ``make
pnr_report`` run timed all 16 at both corners. The layouts were made with
``make layouts PNR_TOPS="<tops>"`` in ``syn/``, with ``PNR_CORES`` of 2 for the
small tops and 3 to 6 for the large ones, one or two tops at a time. Error
correction changed the RTL of four tops. slec_csr_events and slec_bg_step were
laid out again on it in a second build with ``PNR_CORES`` of 2 and timed by
``make pnr_report PNR_TOPS="slec_csr_events slec_bg_step"``, and their rows
below come from that build. slec_xfer was laid out on it in a third build with
``PNR_CORES`` of 3 (52 minutes, 33 of them in the detailed router, at a peak of
10.9 GB) and timed by ``make pnr_report PNR_TOPS=slec_xfer``. The scheduler
change of section 8.4 changed slec_sched, which was laid out again in a fourth
build with ``PNR_CORES`` of 4 (43 minutes, 30 of them in the detailed router,
at a peak of 11.4 GB) and timed by ``make pnr_report PNR_TOPS=slec_sched``. The
RTL of the other eleven tops is unchanged, and their rows are those of the
release 1.0 build. The slec_mem row is the release 1.0 unit (nine macros on a
die of 183 x 167 um), because the unit with error correction has no routed
layout (see the end of this section). The tops are listed below with the
figures of make pnr_report, in picoseconds and square microns. No top has an
unrouted net. The reset columns give the worst setup or hold slack of any path
from ``rst_n`` or from a reset stage flop, and "none" marks a datapath part
without a reset.

================ ========== ========= === ======== ======= ======== ======== ======= ========
Top              Cells      Area      DRC Setup WC Hold WC Reset WC Setup BC Hold BC Reset BC
================ ========== ========= === ======== ======= ======== ======== ======= ========
slec_mem         22,610     19,488.0  0   508.2    20.0    32.0     711.6    1.7     14.6
slec_xfer        35,566     5,265.2   0   379.5    70.4    70.4     932.9    43.5    46.3
slec_sched       29,114     4,033.9   0   501.5    40.5    40.5     792.9    36.4    38.4
slec_egress      5,904      872.2     0   1,047.1  32.3    34.9     1,295.4  30.4    38.3
slec_dtd         19,255     9,551.3   0   516.7    0.2     36.9     957.2    2.8     33.0
slec_nlp         31,471     4,518.7   0   418.8    56.9    56.9     983.1    41.3    41.3
slec_ingress_rx  22,233     12,370.3  0   179.5    74.8    140.3    786.0    15.1    95.2
slec_fg_mac      38,468     4,960.4   0   314.9    60.8    95.3     739.6    27.9    66.2
slec_bg_lane     11,317     1,529.4   0   69.2     32.1    none     827.0    27.8    none
slec_bg_step     21,402     2,785.9   0   63.5     40.4    119.2    836.8    32.1    79.2
slec_bg_sum      3,678      579.6     0   829.2    72.5    none     1,205.8  43.3    none
slec_tone_corr   14,320     1,866.6   0   198.3    97.9    none     896.0    44.0    none
slec_tone_stream 5,714      939.8     0   473.7    31.1    none     1,038.0  30.1    none
slec_csr_cfg     17,841     2,817.3   0   526.7    58.8    112.6    790.9    24.7    77.1
slec_csr_stats   27,230     4,184.8   0   282.4    56.3    99.1     706.5    24.8    69.2
slec_csr_events  3,707      520.7     0   786.8    65.2    109.2    1,178.4  45.4    75.5
================ ========== ========= === ======== ======= ======== ======== ======= ========

The eight tops that were routed first came out of the same flow settings
with exactly the figures of their first layouts. The worst reset path of
slec_egress is the hold path from ``rst_n`` into its stage flop at both
corners. The worst setup path of slec_bg_lane at WC runs from the input
``power_sweep`` into bit 31 of ``filter_product`` and carries the 666.6 ps
input delay of section 10.2.

The cells and area of the three macro tops include their macros. The
flop-to-macro hold of section 10.2 is closed on each routed layout. The worst
hold path of slec_dtd at WC runs from the input ``tone_fst_x_level`` into
``u_beat.s1_x_reg``, and at BC from a beat pipeline flop straight to a data
pin of a fakeram7_64x256 of its state RAM (+2.8 ps). The worst hold path of
slec_mem at BC runs from a staged write data flop of the history RAM straight
to ``wd_in`` of a fakeram_256x128 (+1.7 ps), with the macro clock 3.8 ps after
the flop, and none of its 2,011 macro input pins has negative hold. In
slec_ingress_rx the worst hold path at BC runs from a read word flop to the
output ``rd_raw``, and the worst flop-to-macro path, from the assembly word to
``wd_in`` of a fakeram7_64x256, keeps +50.2 ps, with none of the 1,590 macro
input pins below zero (OpenSTA on the routed database and its parasitics).

The detailed router took 22 to 27 minutes with four threads for slec_nlp,
slec_fg_mac and slec_ingress_rx, at a peak of 10.4, 11.5 and 8.8 GB. The
release 1.0 slec_mem, laid out again with six threads, took 20 minutes at a
peak of 12.7 GB.

slec_mem with error correction (56,819 cells and 11 macros at the layout
size) was laid out by ``make layouts PNR_TOPS=slec_mem PNR_CORES=4`` on the
floorplan of section 10.5. Neither of its two runs routed, so it has no
figures from make pnr_report. The runs are listed below, with times and
memory from the flow logs.

===== ============================ ===========================================
Run   Start                        Outcome
===== ============================ ===========================================
1     Synthesized netlist, layers  Floorplan to clock tree in 9.8 min, with
      derated by 25 % (platform)   4,203 hold buffers at clock tree synthesis.
                                   Global routing failed after its 30
                                   congestion iterations (39.6 min, 2.0 GB)
                                   with five gcells over capacity, beside the
                                   pin edges of the middle row.
2     Clock tree of run 1, layers  Global routing without overflow in 8.6 min.
      derated by 12 %              The repair on its parasitics inserted 284
      (``syn/slec_mem_route.tcl``) buffers for slew and 234 hold buffers, and
                                   left -8.1 ps of hold on
                                   ``u_fg_decode.syndrome_reg[5]`` (57.3 min,
                                   2.4 GB). Stopped in the first iteration of
                                   the detailed router, at 20 % and 13.2 GB
                                   after 5.6 min (17.0 GB resident), when the
                                   machine ran short of memory.
===== ============================ ===========================================

The hold left by run 2 lies on paths with a late capture clock. At BC on the
parasitics of global routing, the clock reaches the history row registers
after 240.3 ps and the foreground decode registers after 581.4 ps (341.1 ps
of skew). The read data register of the foreground is clocked 306.2 ps before
the decode register that it feeds, and hold repair has put chains of ten
buffers on such paths. Eight endpoints keep -2.4 to -8.6 ps at BC, all of
them foreground decode registers, scrubber foreground word registers or data
pins of the history and foreground macros (OpenSTA on the database of global
routing).

The detailed router of run 2 grew by about 5 GB for every 10 % of its first
iteration (7.6 GB at 10 %, 13.2 GB at 20 %), so a whole iteration would not
fit the 24 GB of the machine. The unit with error correction can therefore
not be laid out whole on this floorplan. It needs a split along its
memories, as the other units past the split size have, or fewer cells.

10.7 Gate-level check
---------------------

``make -C syn gate``, which make pnr also runs, synthesizes the block with
Yosys to generic gates at 8 channels and 64 taps, the size of the default
top-level test build. ``SYNTHESIS`` is defined as in the flow, so every RAM
wrapper of 4,096 bits or more takes fakeram macros, which are simulated by
the models of ``rtl/common/sim``. The smaller arrays stay behavioural
memories rather than flops and multiplexers, and the netlist keeps one module
per instance of the RTL hierarchy, because Icarus did not finish compiling
the flat netlist with those arrays in flops (94,051 flops and 91,663
multiplexers) in 87 minutes. Initial values are removed, so every flop,
memory word and macro word starts unknown. Internal nets are split into
single bits before the netlist is written. Both testbenches are compiled into
one Icarus image, and the reset check runs only when ``+xcheck`` is given.
The three tests of ``dv/tests/gate`` are listed below.

============== ==============================================================
Test           Check
============== ==============================================================
Reset from X   Inputs idle and ``rst_n`` low for 8 cycles, then NUM_CHANNELS
               + 64 cycles. In each of the next 512 cycles every ready,
               valid, ``s_apb_pslverr``, ``irq`` and ``frame_tick`` output
               must be known, the send-out beat whenever ``tvalid`` is high,
               and ``s_apb_prdata`` whenever ``s_apb_pready`` is high.
Frames         The top-level testbench resets the block, sets every channel
               to linear coding with the odd channels bypassed, drives two
               periods of traffic and compares send-out, status, counters
               and channel state with the model.
Invalid data   After reset from X, one injection per IDLE into data that
               is not valid (history of the call at its fill count, a
               foreground word without FG-valid, a park word without
               park-valid and a word of a slot never granted) while a call
               runs. The error logs, IRQ_STATUS bits 12 and 13, ``irq`` and
               every read are checked for zero and for X and Z bits
               (Stint-LEC Verification Plan, section 10.1).
============== ==============================================================

The ASAP7 netlists of the flow are not simulated, and the check does not
run at the layout size. The netlist had 427,896 cells in the run whose cell
counts are listed below by kind, 427,952 on the RTL before error correction
467,364 with it, and 469,037 on the present RTL.

=================================== ======= ==================================
Cells                               Count   Source
=================================== ======= ==================================
AND, XOR, OR and NOT gates          339,790 Adders and multipliers, largely
                                            in the 16-lane engines (12,443
                                            cells in each background lane)
Multiplexers                        48,902  Datapath selects and register
                                            enables
Flops                               38,959  Pipelines and control state
Behavioural memories                242     Arrays under 4,096 bits
fakeram macros                      3       Simulated by their models
=================================== ======= ==================================

The results of the three tests on the RTL with error correction are listed
below. Each was run with ``SLEC_SLOW=1`` by ``python3 -m pytest
dv/tests/gate -k`` on a machine that was running other simulations. The
reset check was run first and built the netlist and the Icarus image, which
took 240 s with the check. The frames test then ran beside an earlier run of
the invalid-data test on the second core, and the run listed here ran alone.

============== ======= ========================================================
Step           Result  Time
============== ======= ========================================================
Netlist        467,364 120 s (Yosys)
Reset from X   Passed  Every control output known in all 512 cycles
Frames         Passed  Send-out, status, counters and channel state of two
                       periods match the model, 663 s in the test
Invalid data   Passed  Four injections landed, no count, capture or ECC
                       interrupt bit, and 678 reads and ``irq`` free of X and
                       Z, 668 s in the test (11 min 25 s in all)
============== ======= ========================================================

On the present RTL (with QUANTUM_INIT 64 in the gate-level shell), ``make -C
syn gate`` passed all three tests in one run of 1,011 s on a netlist of 469,037
cells, with 362 s in the frames test and 411 s in the invalid-data test.

A job without FG-valid must load a zero MAC window (section 5.1). The
generic-gate multiplier gives its upper 17 product bits unknown for an
unknown window even with a zero coefficient pair, because Yosys builds the
signed multiplier with sign-bit partial products of the form ~c & x and
cancels them with a constant, which an unknown x defeats.
``a_mac_no_stale_operands`` in the foreground checker fails if a job without
FG-valid starts with a nonzero operand. A transfer needs D intervals of M
samples, so neither the two periods of the frames test nor the seven of the
invalid-data test set FG-valid, and no MAC job with coefficients runs on the
netlist.

11. Near-end and path-change detector
=====================================

11.1 Operation
--------------

slec_dtd sits in the frame-state chain between slec_tone and slec_xfer and
slec_nlp. For every beat of the FRAME pass it decides whether the frame
carries near-end speech and whether the channel's echo path has changed, and
it forwards the beat with its far-end reference level and both decisions. It
never stalls the chain and adds no cycles to the engines.

The near-end test compares send-in with what the far end can explain. The
far-end reference is the largest receive-in frame level of at least the last
128 frames, kept as the maxima of blocks of 32 frames, so echo alone never
looks louder than the far end explains at any echo delay within the tail. In
the log2 domain of section 7.5 the apparent echo return loss of a frame is the
far-end reference minus the send-in level. Near-end speech is declared when the
apparent loss falls below the channel's own ERL estimate by more than
NEAR_MARGIN, and the declaration is held for NEAR_HOLD frames after the last
frame that met the test. While the hold runs, half the margin is enough to meet
the test. The ERL estimate is the smallest apparent loss of at least the last
128 training frames, kept in the same way as block minima and never below
6.02 dB. A frame trains the estimate one beat later, once the error levels of
that frame show that the foreground or the background cancelled it by at least
12 dB. Near-end speech is not cancelled by either model, so it never trains the
estimate, whether it was declared or not.

The path-change test looks at the error levels of the previous frame. On a path
change the foreground ERLE drops while the background, which keeps adapting,
soon cancels better than the foreground. In double talk both errors carry the
near-end speech, so neither ERLE is far better than the other. Both ERLE values
are smoothed over about four frames. A path change is declared when the
smoothed foreground ERLE is below 12 dB and has fallen below its recent best by
more than twice PATH_MARGIN, the smoothed background ERLE is above it by more
than twice PATH_MARGIN, no near-end speech is declared, and this has held for a
net count of four evaluated frames. The recent best decays by 3 dB in
128 frames and restarts from the poor ERLE at a declaration, and a declaration
blocks the test for 64 frames. While a call converges for the first time its
foreground ERLE only rises, so the test does not fire. A louder echo on a new
path looks like near-end speech to the level test, so a frame that the
background cancelled by 12 dB while beating the foreground by twice PATH_MARGIN
does not meet the near-end test. The level-comparison rule that the transfer
control keeps as its condition (iii) is described in Echo Canceler with Two
Echo Path Models (IEEE Transactions on Communications, 1977), section A,
Transfer Control Logic.

Decisions reach slec_xfer and slec_nlp on ``dtd_fst``. A path change also sends
an urgent class update to slec_sched, which resets the channel's slot at its
next apply beat (section 11.5). The STATE bits and the NEAR_FRAMES count go to
slec_csr when the foreground engine reports the channel's e_f level in
PROCESS.

11.2 Ports
----------

The ports besides ``clk`` and ``rst_n`` are listed below. CH is the width of a
channel number. The unit uses no sequencer signal.

===================== ====== ==== ============================================
Port                  Width  Dir  Description
===================== ====== ==== ============================================
init_valid            1      in   Initialization stream (section 4.1)
init_index            CH     in   Channel to initialize
apply_valid           1      in   Apply broadcast (section 4.4)
apply_channel         CH     in   Channel of the apply beat
apply_cfg             157    in   Configuration fields (``SLEC_CFG_*``)
apply_new_call        1      in   The channel starts a new call
apply_tail_change     1      in   The channel's tail changes
tone_fst_valid        1      in   Frame beat from slec_tone
tone_fst_channel      CH     in   Channel of the beat
tone_fst_x_level      19     in   Sum of the eight values of abs(x)
tone_fst_z_level      19     in   Sum of the eight values of abs(z)
tone_fst_disabled     1      in   The frame is tone-disabled
fg_fst_valid          1      in   e_f frame level of one channel
fg_fst_channel        CH     in   Channel of the level
fg_fst_level          19     in   Sum of the eight values of abs(e_f)
bg_fst_valid          1      in   e_b frame level of one channel
bg_fst_channel        CH     in   Channel of the level
bg_fst_level          19     in   Sum of the eight values of abs(e_b)
dtd_fst_valid         1      out  Frame beat to slec_xfer and slec_nlp
dtd_fst_channel       CH     out  Channel of the beat
dtd_fst_x_level       19     out  Forwarded
dtd_fst_z_level       19     out  Forwarded
dtd_fst_tone_disabled 1      out  Forwarded
dtd_fst_far_level     19     out  Far-end reference FAR of the frame
dtd_fst_near_end      1      out  Near-end speech declared for the frame
dtd_fst_path_change   1      out  Path change declared in this frame
cls_valid             1      out  Class update
cls_ready             1      in   Class update accepted
cls_channel           CH     out  Channel of the update
cls_urgent            1      out  Always 1 (path change)
cls_active            1      out  Always 1, ignored by slec_sched
stat_valid            1      out  Statistics update (section 4.10)
stat_ready            1      in   Statistics update accepted
stat_channel          CH     out  Channel of the update
stat_id               3      out  ``SLEC_STAT_STATE`` or
                                  ``SLEC_STAT_NEAR_FRAMES``
stat_value            32     out  Value of the update
===================== ====== ==== ============================================

The beat, strobe, apply and initialization inputs have no backpressure. Beats
arrive only in the FRAME pass of COMMIT, in ascending channel order and at most
one per cycle, and channels may be skipped. ``dtd_fst`` repeats every beat
exactly 8 cycles after it arrives, in the same order. The strobes arrive only
in PROCESS, at most one of each source per cycle, and never in the same cycle
as a beat or an apply beat. Apply beats never meet a beat either. The output
ports hold their payload stable while valid is high and not accepted.

11.3 State
----------

Each channel keeps the detector fields listed below. They are reset by the
initialization stream and by a new call or a tail change. Levels in the log2
domain (written L) are in units of 2^-8 of a factor of two, about 0.0235 dB.

============== ===== ======= ==================================================
Field          Bits  Reset   Meaning
============== ===== ======= ==================================================
FAR_COUNT      5     0       Beats in the current far-end block, 0 to 31
FAR_CURRENT    19    0       Largest X of the current far-end block
FAR_BLOCK0 to  19    0       Largest X of each of the last four far-end
FAR_BLOCK3                   blocks, FAR_BLOCK0 the newest
ERL_COUNT      5     0       Training frames in the current ERL block, 0 to
                             31
ERL_CURRENT    12    2,560   Smallest clipped apparent loss of the current
                             ERL block, L
ERL_BLOCK0 to  12    256     Smallest clipped apparent loss of each of the
ERL_BLOCK3                   last four ERL blocks, L, ERL_BLOCK0 the newest
                             (256 is 6.02 dB)
HOLD_COUNT     8     0       Near-end hold frames remaining
NEAR_PREVIOUS  1     0       Near-end speech was declared for the last frame
PROCESSED      1     0       A beat was processed since the reset
SEND_PREVIOUS  13    0       L of the send-in level of the last frame
CANDIDATE\_    1     0       The last frame had FAR >= 512 and Z >= 512
PREVIOUS
RECEIVE\_      1     0       The last frame had X >= 512
PREVIOUS
LOSS_PREVIOUS  12    0       Apparent loss of the last frame, clipped to 256
                             to 2,560, L
FOREGROUND\_   14    0       Smoothed foreground ERLE, L, signed
ERLE
BACKGROUND\_   14    0       Smoothed background ERLE, L, signed
ERLE
BEST_ERLE      14    0       Recent best of FOREGROUND_ERLE, L, signed
PATH_COUNT     2     0       Net count of path-change frames, 0 to 3
PATH_HOLD      7     0       Frames left with the path-change bit set
CLASS_PENDING  1     0       A class update is waiting for room
============== ===== ======= ==================================================

The reporting fields listed below follow what slec_csr holds. They are reset
only by the initialization stream, because a new call does not change the
stored ST_STATE bits.

============== ===== ======= ==================================================
Field          Bits  Reset   Meaning
============== ===== ======= ==================================================
DELIVERED      2     0       Bits 7 and 6 of ST_STATE as last delivered
REPORT_BITS    2     0       Bits 7 and 6 in the last record
REPORT_UPDATE  1     0       The last record carries a STATE update
REPORT_COUNT   8     0       NEAR_FRAMES increment carried by the last record
============== ===== ======= ==================================================

Three flags per channel are kept in flip-flops beside the word. PENDING is set
while the last record has not yet met an fg strobe, BG_SEEN while an EB level
has been stored since the channel's last beat, and MARK while a new call or a
tail change waits for the channel's next beat.

An apply beat stores NEAR_MARGIN, NEAR_HOLD and PATH_MARGIN of the channel.
With ``apply_new_call`` or ``apply_tail_change`` it also sets MARK, and the
channel's next beat starts from the reset values of the detector fields.
A strobe stores EF (fg) or EB (bg) of its channel, and a bg strobe sets
BG_SEEN. A beat clears BG_SEEN after reading it. The initialization stream
clears the configuration, EF, EB, BG_SEEN, PENDING and MARK.

11.4 Beat arithmetic
--------------------

A beat of channel c carries X and Z, the frame levels of frame p. EF, EB and
BG_SEEN hold what the strobes stored in the PROCESS that followed the
channel's previous beat, which is the PROCESS of frame p - 1. SEND_PREVIOUS,
CANDIDATE_PREVIOUS, RECEIVE_PREVIOUS and LOSS_PREVIOUS were written by that
beat, so they belong to frame p - 1 as EF and EB do, even across lost periods.
``lg`` is the function of section 7.5, and all values are integers. Primed
names are the values written back, and unprimed names are the values read.
When MARK is set, every detector field is first set to its reset value::

    FAR   = max(X, FAR_CURRENT, FAR_BLOCK0, FAR_BLOCK1, FAR_BLOCK2, FAR_BLOCK3)
    ERL   = min(ERL_CURRENT, ERL_BLOCK0, ERL_BLOCK1, ERL_BLOCK2, ERL_BLOCK3)
    lf    = lg(max(FAR, 1))
    lz    = lg(max(Z, 1))
    a     = lf - lz
    mn    = (NEAR_MARGIN * 2721 + 128) >> 8
    mp    = (PATH_MARGIN * 2721 + 128) >> 8
    qf    = SEND_PREVIOUS - lg(max(EF, 32))
    qb    = SEND_PREVIOUS - lg(max(EB, 32))

FAR covers the current frame, the FAR_COUNT earlier frames of the current
block and the 128 frames of the four completed blocks. mn and mp are the
margins in L, because one step of a margin field is 0.25 dB. qf and qb are the
foreground and background ERLE of frame p - 1. The error levels are raised to
32, four LSB a sample, because on a converged channel the ratio of two sums of
a few LSB swings by more than 20 dB between frames.

Far-end blocks, at every beat::

    if FAR_COUNT = 31:
        FAR_BLOCK3'  = FAR_BLOCK2
        FAR_BLOCK2'  = FAR_BLOCK1
        FAR_BLOCK1'  = FAR_BLOCK0
        FAR_BLOCK0'  = max(FAR_CURRENT, X)
        FAR_CURRENT' = 0
        FAR_COUNT'   = 0
    otherwise:
        FAR_CURRENT' = max(FAR_CURRENT, X)
        FAR_COUNT'   = FAR_COUNT + 1

Near-end speech::

    louder      = PROCESSED and BG_SEEN and qb >= 512 and qb > qf + 2 mp
    mh          = mn >> 1 if HOLD_COUNT > 0, else mn
    raw         = Z >= 512 and a < ERL - mh and not louder
    near        = raw or HOLD_COUNT > 0
    HOLD_COUNT' = NEAR_HOLD if raw, else max(HOLD_COUNT - 1, 0)

The comparisons are signed. The send-in floor of 512 (an average absolute
sample of 64) keeps line noise without far-end signal from being declared.
The halved margin keeps a weak syllable from ending the declaration early.
Echo alone still does not meet it, because ERL is the smallest loss of the
window. ``louder`` keeps the louder echo of a changed path from being declared
once the background has learnt it (512 is 12.04 dB). In double talk the
background does not cancel near-end speech by 12 dB while leading the
foreground by twice the margin, so ``louder`` stays clear there.

ERL blocks are updated only in a training beat, which is a beat with
PROCESSED and CANDIDATE_PREVIOUS set and with qf >= 512 or (BG_SEEN and
qb >= 512). It enters LOSS_PREVIOUS, the clipped loss of frame p - 1. In any
other beat ERL_COUNT, ERL_CURRENT and ERL_BLOCK0 to ERL_BLOCK3 keep their
values::

    if ERL_COUNT = 31:
        ERL_BLOCK3'  = ERL_BLOCK2
        ERL_BLOCK2'  = ERL_BLOCK1
        ERL_BLOCK1'  = ERL_BLOCK0
        ERL_BLOCK0'  = min(ERL_CURRENT, LOSS_PREVIOUS)
        ERL_CURRENT' = 2560
        ERL_COUNT'   = 0
    otherwise:
        ERL_CURRENT' = min(ERL_CURRENT, LOSS_PREVIOUS)
        ERL_COUNT'   = ERL_COUNT + 1

FAR bounds every echo frame within the tail from above, so on echo alone a is
never much below the true loss, and ERL, the smallest a of at least 128
training frames, lies close to it. A frame trains only after one of the models
cancelled it by 12 dB, so near-end speech, declared or not, stays out of the
estimate. LOSS_PREVIOUS is never below 256, so ERL never falls below 6.02 dB.
After a reset the estimate stays at 6.02 dB until 128 training frames have
passed. A path change to a lower loss lowers ERL in the first training frame
after the background has learnt the new path. A change to a higher loss is
followed once the old block minima have left the window.

The path-change test runs only when PROCESSED is set. With PROCESSED clear
(the first beat after a reset) hit and pc are 0, and PATH_COUNT,
FOREGROUND_ERLE, BACKGROUND_ERLE and BEST_ERLE keep their values::

    quiet = not near and not NEAR_PREVIOUS
    eval  = CANDIDATE_PREVIOUS and RECEIVE_PREVIOUS and quiet
    sf    = FOREGROUND_ERLE + ((qf - FOREGROUND_ERLE) >> 2)   if eval
            FOREGROUND_ERLE                                   otherwise
    sb    = BACKGROUND_ERLE + ((qb - BACKGROUND_ERLE) >> 2)   if eval and BG_SEEN
            BACKGROUND_ERLE                                   otherwise
    hit   = eval and BG_SEEN and PATH_HOLD = 0 and sf < 512
            and sf + 2 mp < BEST_ERLE and sb > sf + 2 mp
    pc    = hit and PATH_COUNT = 3

``>>`` is an arithmetic shift. The counter, the recent best and the smoothed
levels are then updated as below::

    PATH_COUNT'      = 0                        if not quiet or pc
                       PATH_COUNT + 1           if hit
                       PATH_COUNT - 1           if eval and BG_SEEN and PATH_COUNT > 0
                       PATH_COUNT               otherwise
    BEST_ERLE'       = sf                       if pc
                       max(sf, BEST_ERLE - 1)   if eval
                       BEST_ERLE                otherwise
    FOREGROUND_ERLE' = sf
    BACKGROUND_ERLE' = sb
    PATH_HOLD'       = 64 if pc, else max(PATH_HOLD - 1, 0)

A path change needs a foreground that has stopped cancelling, with sf below
12.04 dB, and not one that merely trails a background tracking far-end speech
better. A frame that is evaluated with both levels and misses lowers the count
by one, and any near-end frame clears it. BEST_ERLE decays by 1 L per evaluated
frame (3 dB in 128 frames), so a converged foreground keeps its reference well
past the 100 ms that a declaration may take. After a declaration BEST_ERLE
restarts from the poor ERLE of the new path, and PATH_HOLD blocks hits for
64 frames, so the same change is declared once. A frame whose own receive-in is
below 512 is never evaluated, because through a weak receive-in the background
tracks part of the near-end speech and then looks better than the foreground.

The remaining fields::

    NEAR_PREVIOUS'      = near
    SEND_PREVIOUS'      = lz
    CANDIDATE_PREVIOUS' = FAR >= 512 and Z >= 512
    RECEIVE_PREVIOUS'   = X >= 512
    LOSS_PREVIOUS'      = min(max(a, 256), 2560)
    PROCESSED'          = 1

Sums and differences are exact. Frame levels are at most 2^18, so lg is at
most 4,611 and fits 13 bits. a, qf, qb, sf, sb, FOREGROUND_ERLE,
BACKGROUND_ERLE and BEST_ERLE lie between -4,611 and 4,611 and fit 14 bits
signed. 2 mp is at most 5,420, so the path-change comparisons need 15 bits
signed.

11.5 Outputs of a beat
----------------------

``dtd_fst`` forwards the beat's x and z levels and tone-disabled flag and adds
``far_level`` = FAR, ``near_end`` = near and ``path_change`` = pc. The state
bits of the frame are S = {PATH_HOLD' > 0, near}, bit 7 first.

slec_xfer ends a running hangover on ``path_change`` only when the channel's
PATH_HANG bit is set (section 7.1).

A class update for channel c is raised when pc is set or CLASS_PENDING is set.
It is pushed into the class FIFO if the FIFO has room in that cycle, and
CLASS_PENDING' = 0. Otherwise CLASS_PENDING' = 1 and the update is tried again
at the channel's next beat. A new call or a tail change clears CLASS_PENDING,
because the beat after it starts from the reset values. The FIFO holds
four updates and sends them in push order on ``cls_*`` with ``cls_urgent`` = 1
and ``cls_active`` = 1. Updates are therefore in channel order within a
COMMIT. slec_sched pops none of them before PROCESS, so the FIFO is empty at
the first beat of every COMMIT and takes the first four channels, in channel
order, whose beat raises an update. The others wait for their next beat, in
the next COMMIT in which the channel is enabled. Only a channel whose slot
was adapted in the PROCESS before its beat can declare a path change, so no
update waits in a build with four slots or fewer.

slec_sched takes the dtd class updates in PROCESS. An update sets the
channel's PATH_RESET flag besides the fields that section 8.4 lists. The next
apply beat of the channel clears the flag, and when the flag was set and the
channel holds a slot, the beat resets the slot as a new call does: the slot is
sent with ``slot_reset`` in the next slot stream and ``bgv_clr`` is pulsed for
it. When the flag was set, the beat also pulses ``parkv_clr`` for the channel
whether or not it holds a slot, because a channel that lost its slot in the
BOUNDARY of the declaration would otherwise warm-load the old path from its
park region at its next grant. The background model therefore restarts from
zero, with a zero pending step and L1 norm and a power sweep, in the PROCESS
of the period after the update was pushed, which is the period after the
declaration unless the update waited. It does not restart from the old path,
whose coefficients and IPNLMS gains would slow the new convergence. The reset
is made at the apply beat because the slot stream and the class updates both
start at ``seq_process_start``, and a reset in PROCESS or BOUNDARY would meet
a running sweep or a copy of the slot.

The record for slec_csr is prepared at the beat. When PENDING is clear, the
previous record was taken by its strobe, so DELIVERED takes REPORT_BITS if
REPORT_UPDATE was set, and the new record starts from a count of zero. PENDING
is still set only when the channel had a beat but no fg strobe in the PROCESS
that followed it. DELIVERED is then kept and the count is carried::

    DELIVERED'     = REPORT_BITS if (not PENDING and REPORT_UPDATE),
                     else DELIVERED
    REPORT_BITS'   = S
    REPORT_UPDATE' = (S != DELIVERED')
    REPORT_COUNT'  = min((REPORT_COUNT if PENDING, else 0) + near, 255)
    PENDING'       = 1

11.6 Reports in PROCESS
-----------------------

When ``fg_fst`` names channel c, the unit stores EF and reads the state word of
the channel. In the next cycle the record is taken when PENDING is set, and
PENDING is cleared. A record that carries a STATE update
(REPORT_UPDATE set) or a NEAR_FRAMES increment (REPORT_COUNT not zero) is
written into the report queue one cycle later. A record that carries neither
only clears PENDING. Records are never deferred or merged, and their updates
reach ``stat_*`` in strobe order.

An entry of the queue holds the channel, REPORT_BITS, REPORT_UPDATE and
REPORT_COUNT. A write has priority over a read in its cycle. A read moves the
oldest entry into an output register, which offers the STATE update first and
then the NEAR_FRAMES update. The next read is issued in the cycle in which the
last update of the register is taken, so the following record is offered two
cycles later. The updates are listed below.

===================== ===============================================
stat_id               stat_value
===================== ===============================================
SLEC_STAT_STATE       REPORT_BITS in bits 7 and 6, every other bit 0
SLEC_STAT_NEAR_FRAMES REPORT_COUNT, added to ST_NEAR_FRAMES by slec_csr
===================== ===============================================

A strobe gives at most one record and a channel has at most one strobe in a
PROCESS, so one PROCESS writes at most NUM_CHANNELS entries. The queue holds
NUM_CHANNELS + 4 entries and therefore cannot overflow as long as it is empty
when PROCESS starts. slec_csr takes an update from each of its six sources at
least once in every 2 x 6 cycles, and a record has at most two updates, so the
queue is empty at most 24 x NUM_CHANNELS cycles after PROCESS ends. The period
must leave that time before the first beat of the next COMMIT, which holds
when::

    FRAME_CYCLES >= COMMIT + PROCESS + 24 x NUM_CHANNELS

At 512 channels and 1,024 taps a COMMIT with no lost period takes at most
2,084 cycles (4 x 512 + 36) without APB accesses to the frame counts
(interface specification, section 5.3), and PROCESS about 264,200 cycles (512
channel-frames at the rate of section 5.4), so the minimum is about 278,600
cycles. The reset value of 450,000 cycles meets it.
The checker asserts that no entry is written into a full queue and that the
queue is empty at every beat.

ST_STATE bit 6 is the near-end decision of the channel's last processed
frame, and bit 7 is set from the frame of a declaration through the 63 frames
that follow it. A channel that is disabled keeps its last reported bits until
it is enabled again, which is a new call.

11.7 Structure and timing
-------------------------

The detector fields and the reporting fields of a channel share one state word
of 267 bits, of which the reporting fields take the low 13. Beats skip
disabled channels, so a read and a write of one cycle can meet in any bank.
The word is therefore kept in two full-depth single-port RAMs with a one-bit
table per channel that records which RAM holds the newest copy. A write goes
to the RAM that is not being read in that cycle, and the table is updated.
The configuration, EF, EB and the report queue live in single-port RAMs of
their own, and MARK, BG_SEEN, PENDING and the table are flip-flops.

The beat pipeline is listed below. The cycle of ``tone_fst_valid`` is 0.

===== ==========================================================================
Cycle Work
===== ==========================================================================
0     Reads of state, configuration, EF and EB. MARK and BG_SEEN are read
      and cleared
1     Reset of a marked channel, first two levels of the FAR maximum and the
      ERL minimum, margins, leading-one positions of Z, EF and EB
2     FAR, ERL, the far-end test and mh, BEST_ERLE - 2 mp, BEST_ERLE - 1,
      BACKGROUND_ERLE - FOREGROUND_ERLE, normalization of Z, EF and EB
3     Leading-one position of FAR, lg of Z, EF and EB, ERL - mh, gaps of
      FOREGROUND_ERLE to both BEST_ERLE thresholds, background lead less 2 mp
4     Near-end limit in terms of lz, qf, qb and qb - qf, normalization of FAR
5     Steps of FOREGROUND_ERLE and BACKGROUND_ERLE, the 12 dB tests of qf and
      qb, the test of qb - qf against 2 mp, lg of FAR
6     Near-end comparison against lf, a clipped for LOSS_PREVIOUS, sf and sb,
      path-change comparisons
7     Decisions, block updates and new state
8     ``dtd_fst`` valid, state written back, class push
===== ==========================================================================

The path-change comparisons of cycle 6 do not add the step to the smoothed
value first. Each is made as a gap formed in cycles 2 to 4 plus the steps of
cycle 5, so it takes one three-input 16-bit add and its sign test rather than
two adds in a row.

A strobe from fg reads the state word in its own cycle, the record is taken in
the next cycle and written into the queue in the cycle after. Strobes of
consecutive cycles each write one entry, and reads of the queue wait until
the writes stop.

11.8 Register reset values
--------------------------

The CH_DETECT fields take the reset values listed below.

============ ======= ===========================================================
Field        Reset   Reason
============ ======= ===========================================================
NEAR_MARGIN  12      3 dB, so that near-end speech at the receive-in level is
                     declared on paths of 12 dB ERL and more
NEAR_HOLD    32      32 ms covers the gaps between syllables
PATH_MARGIN  24      6 dB. The test uses twice the margin, 12 dB, for both the
                     fall of the foreground ERLE and the lead of the
                     background, because in double talk the background
                     tracks part of the near-end speech and leads the
                     foreground by up to about 12 dB
NEAR_GATE    1       The transfer conditions alone let the first syllable of
                     break-in speech through at 1,024 taps, which costs ERLE.
                     Gating on the detector removes that loss, and the
                     drop rule of section 7.4 removes the loss from speech
                     that starts below the echo at 256 taps
============ ======= ===========================================================

NEAR_GATE is used by slec_xfer only. On the model at 256 taps
(``test_double_talk_256_taps``), double talk costs 2.58 dB of ERLE with
NEAR_GATE set and 10.32 dB with it clear.

12. Residual echo suppression
=============================

12.1 Operation
--------------

slec_nlp sits on the cancelled-frame stream between slec_fg and slec_egress.
It replaces the samples of a frame by comfort noise or silence while the far
end talks, no near-end speech is declared and the residual echo is well below
the far-end level. Every frame leaves in the order it arrived, with every
field unchanged except ``cf_data`` and ``cf_bypass``.

The unit keeps three single-port RAMs of one word per channel. They are
split by writer so that no pass needs a read-modify-write outside PROCESS,
and are listed below.

============ ======================== =========================================
RAM          Written by               Contents
============ ======================== =========================================
Config       Apply broadcast, init    NLP, CNG, NLP_MARGIN, ATTACK, RELEASE,
                                      TAIL
Snapshot     dtd_fst beat, init       far_level, receive-in activity,
                                      near_end, tone_disabled of the current
                                      period
State        Frame pipeline, new-call Noise estimate, generator, suppression
             reset, init              counters
============ ======================== =========================================

During COMMIT the apply broadcast writes the config word of every channel,
and a beat with ``apply_new_call`` or ``apply_tail_change`` also writes the
reset image of the channel's state word. Each dtd_fst beat writes the
snapshot word of its channel. During PROCESS each accepted frame reads all
three words of its channel, is processed by the rule of section 12.4 and
writes the state word back. The snapshot of a frame is therefore the dtd_fst
beat of the same period.

12.2 Ports
----------

The ports besides ``clk`` and ``rst_n`` are listed below. CH is the width of
a channel number.

======================= ====== ==== =========================================
Port                    Width  Dir  Description
======================= ====== ==== =========================================
init_valid              1      in   Initialization stream (section 4.1)
init_index              CH     in   Channel to initialize
apply_valid             1      in   Apply broadcast (section 4.4)
apply_channel           CH     in   Channel of the apply beat
apply_cfg               157    in   Configuration fields (``SLEC_CFG_*``)
apply_new_call          1      in   The channel starts a new call
apply_tail_change       1      in   The channel's tail changes
dtd_fst_valid           1      in   Frame-state beat from slec_dtd
dtd_fst_channel         CH     in   Channel of the beat
dtd_fst_x_level         19     in   Receive-in frame level
dtd_fst_z_level         19     in   Send-in frame level (not used)
dtd_fst_tone_disabled   1      in   The frame is tone-disabled
dtd_fst_far_level       19     in   Far-end reference level
dtd_fst_near_end        1      in   Near-end speech declared
dtd_fst_path_change     1      in   Echo path change (not used)
fg_cf_*                        in   Cancelled frame from slec_fg
                                    (section 4.8), ``fg_cf_ready`` out
cf_*                           out  Cancelled frame to slec_egress
                                    (section 4.8), ``cf_ready`` in
fg_done                 1      in   End of PROCESS pulse from slec_fg
nlp_done                1      out  End of PROCESS pulse to slec_sched
                                    (section 12.8)
stat_valid              1      out  Statistics update (section 4.10)
stat_ready              1      in   Statistics update accepted
stat_channel            CH     out  Channel of the update
stat_id                 3      out  ``SLEC_STAT_STATE``, ``SLEC_STAT_NOISE``
                                    or ``SLEC_STAT_NEAR_CLIPPED``
stat_value              32     out  Value of the update
======================= ====== ==== =========================================

The parameters are NUM_CHANNELS, CH_W and CNG_EN. With CNG_EN = 0 the
generator and its state field are not built, and suppressed frames carry
zero samples. The noise estimate is built in both cases because it feeds
ST_NOISE.

12.3 State
----------

The fields of each channel are listed below. The initialization stream
writes the reset values into all three RAMs. A new-call or tail-change apply
beat writes the reset values of the state word only.

============ ===== ================ ============================================
Field        Bits  Reset            Meaning
============ ===== ================ ============================================
NLP, CNG     1, 1  0, 0             CH_CTRL bits of the last apply beat
MARGIN       8     0                NLP_MARGIN of the last apply beat
ATTACK       4     0                ATTACK of the last apply beat
RELEASE      8     0                RELEASE of the last apply beat
TAIL         5     0                CH_CTRL.TAIL of the last apply beat
FL           19    0                ``dtd_fst_far_level`` of the last beat
XA           1     0                ``dtd_fst_x_level`` >= 512 at the last
                                    beat
NE           1     0                ``dtd_fst_near_end`` of the last beat
TD           1     0                ``dtd_fst_tone_disabled`` of the last beat
NOISE        23    0                Noise estimate, frame level with four
                                    fraction bits
SEED         32    0x5EED0000 + c   Generator state (CNG_EN = 1 only)
SUP          1     0                Suppressing
CNT          8     0                Attack count, or hangover frames left
                                    while SUP is set
HOLD         8     0                Frames the far end stays active without
                                    a new receive-in frame at the level
REF          19    0                Far level of the last far-active frame
FIRST        1     1                No frame processed since the reset
============ ===== ================ ============================================

The config and snapshot reset values are never used by a frame, because a
channel is processed only in a period for which the apply broadcast and the
detector have both written it.

12.4 Frame rule
---------------

A frame of channel c with samples e(0) to e(7) (``cf_data``, sample 0 in bits
15:0) is processed as below. All values are integers, ``>>`` on a signed
value is an arithmetic shift, and primed names are the values written back::

    far   = XA or HOLD > 0
    HOLD' = TAIL << 3 if XA, else max(HOLD - 1, 0)

    el  = abs(e(0)) + ... + abs(e(7))
    e16 = el << 4
    if NE:                            NOISE' = NOISE
    elif NOISE = 0:                   NOISE' = e16
    elif far and e16 > NOISE << 1:    NOISE' = NOISE
    elif e16 > NOISE:                 NOISE' = NOISE + ((e16 - NOISE) >> 6)
    else:                             NOISE' = NOISE - ((NOISE - e16) >> 4)

    ref  = FL if far else REF
    REF' = ref
    ok   = el * MARGIN < ref << 4
    run  = NLP and not cf_bypass and not cf_mute and not TD

    if not run or not ok:
        SUP' = 0, CNT' = 0
    elif far and not NE:
        if SUP:                 SUP' = 1, CNT' = RELEASE
        elif CNT + 1 > ATTACK:  SUP' = 1, CNT' = RELEASE
        else:                   SUP' = 0, CNT' = CNT + 1
    elif SUP and CNT > 0:
        SUP' = 1, CNT' = CNT - 1
    else:
        SUP' = 0, CNT' = 0

    FIRST' = 0

The far end is active at a receive-in frame level of 512, an average
absolute sample of 64, the same threshold that slec_xfer uses for an
interval. HOLD keeps it active for TAIL x 8 frames after the last such frame,
which covers the echo of that frame over the whole tail, and the hangover
adds RELEASE frames after that. Suppression therefore ends at most
TAIL x 8 + RELEASE frames after the last active receive-in frame, whatever
the detector's far-end reference FL does. FL, the largest frame level of the
last 128 to 160 frames, still sets the level test while the far end is
active, because it bounds every echo frame within the tail.

The noise estimate follows el, the level of the cancelled frame, in every frame
without a declared near end. While the far end is active, a frame above twice
the estimate (6 dB) is left out, because it carries residual echo of far-end
speech. Frames of Gaussian noise exceed twice the estimate in only a few
percent of cases, so a far end that is active all the time with line noise on
receive-in, whose residual lies below the send-in noise, leaves the estimate
and its bias nearly as in quiet frames. A zero estimate means that no frame has
been measured since the reset, and the next frame without a declared near end
sets it. Once set, the estimate never returns to zero, because a fall leaves at
least one unit.

The margin is MARGIN / 16 as a ratio of levels, so the reset value 64
suppresses only a residual at least 12 dB below the far-end reference. With
MARGIN = 0 the level test passes whenever ref is not zero.

ATTACK frames must meet the full condition (far, no near end, ok) before
suppression starts, so the first suppressed frame is frame ATTACK + 1 of a
run. Once suppressing, a frame that is ok but has no far-end activity or a
declared near end is still suppressed for up to RELEASE frames after the last
frame that met the full condition. A frame that fails the level test is never
suppressed and ends the hangover at once. This is what passes the first frame
of near-end speech, because its e is far above the residual. During the
hangover the level test uses REF, the far level of the last far-active frame.

The frame leaves with the fields below. A frame that is not suppressed keeps
its samples.

===================================== =======================================
Case                                  Output
===================================== =======================================
run and SUP'                          ``cf_data`` = comfort noise n(k) when
                                      CNG_EN = 1 and CNG is set, else zero
TD and not ``cf_mute``                ``cf_bypass`` = 1, samples unchanged
otherwise                             Unchanged
===================================== =======================================

Every frame updates NOISE and SEED, including frames that are bypassed,
muted, tone-disabled or have NLP clear, so ST_NOISE keeps tracking.

12.5 Comfort noise
------------------

The generator is a 32-bit Fibonacci LFSR with the recurrence
b(n) = b(n-32) xor b(n-22) xor b(n-2) xor b(n-1), whose characteristic
polynomial is the reciprocal of the primitive x^32 + x^22 + x^2 + x + 1. One
step is::

    b    = SEED[31] ^ SEED[21] ^ SEED[1] ^ SEED[0]
    SEED = ((SEED << 1) | b) & 0xFFFFFFFF

Every frame advances SEED by exactly 64 steps and yields the bits b(0) to
b(63) in the order they were made. Sample k takes bits b(8k) to b(8k+7), with
b(8k) as the most significant bit of r(k). The noise sample is::

    u(k) = 2 r(k) + 1 - 256                     odd, -255 to 255
    amp  = min((NOISE * 163) >> 10, 65535)
    n(k) = (u(k) * amp) >> 11                   -8160 to 8159

amp uses NOISE as read, before the update of section 12.4, so that the gain
can be formed while the frame level is still being summed. The comfort noise
therefore follows the estimate one frame late, which is immaterial at its
time constants of 16 and 64 frames.

The noise is white. The send-in noise that reaches the NLP has already passed
the telephone band filtering of the network and the DC-blocking filter, and a
shaping filter would cost a per-channel state of several words. The power
match needed at the send-out port does not depend on the spectrum.

The gain constant 163 includes the bias of the estimator. For Gaussian noise
the estimator settles at about 0.68 of eight times the standard deviation,
rather than the mean level of 0.80, because it falls four times faster than
it rises. The factor (163 / 2^10) x 2^-11 x 16 x 147.8 then gives a comfort
noise whose RMS value matches the send-in noise within 0.2 dB for white and
for 300 to 3,400 Hz noise. 147.8 is the RMS value of u(k). amp saturates at
a noise level of about -17 dBm0, well above any line noise.

The seed of channel c is 0x5EED0000 + c, never zero, and is loaded at every
reset of the state word. Two channels therefore run shifted copies of one
sequence.

12.6 Statistics
---------------

A frame produces up to three statistics updates, in the order below. They
keep the order of the frames.

================ ============================ ================================
Update           Sent when                    Value
================ ============================ ================================
STATE            SUP' differs from SUP, or    SUP' << 16 (bit 16 of ST_STATE)
                 FIRST is set
NEAR_CLIPPED     run and SUP' and NE          1, added to the count
NOISE            NOISE' >> 4 differs from     NOISE' >> 4
                 NOISE >> 4, or FIRST is set
================ ============================ ================================

FIRST makes the first frame after a reset report both values, because csr
still holds the values of the previous call.

12.7 Timing
-----------

An accepted frame waits in an input register until its three reads can be
issued. The reads are issued in one cycle, and the state word is written back
five cycles later. A read is not issued in a cycle with a write to any of the
three RAMs, so ``fg_cf_ready`` returns one cycle after each issue and the unit
takes at most one frame every two cycles. Two frames of one channel must be
at least six cycles apart, because the second would read the state before
the first has written it. This always holds, because slec_fg sends each
channel once per period and PROCESS ends only after the write-back of every
frame (section 12.8).

The stream waits in the cases listed below.

============================================ ================================
Case                                         Effect
============================================ ================================
``apply_valid``, ``dtd_fst_valid`` or        The read waits, the write wins
``init_valid`` high
Write-back of an earlier frame               The read waits one cycle
State reset waiting in its queue             The read waits until the queue
                                             is empty
Output queue full, or four frames hold       The read waits
statistics entries
============================================ ================================

A state reset from an apply beat is written only when no frame is in flight,
so it always lands after the write-back of an earlier frame of the channel.
It waits in a queue of eight entries, which cannot fill because no read is
issued while a reset waits. The output queue holds four frames, counted from
the issue, and the statistics queue holds the updates of four frames. With
every output ready, a frame accepted in cycle t is issued in cycle t + 1 and
is offered on ``cf_*`` in cycle t + 7.

12.8 End of PROCESS
-------------------

slec_top routes the done pulse of slec_fg through the unit, and the
sequencer takes ``nlp_done`` in place of ``fg_done`` in ``process_done``.
PROCESS therefore ends only when no frame of the period is left in the NLP.

The unit is empty when the input register holds no frame and the output
queue holds no entry. An entry is counted from its issue until slec_egress
takes it, and it is offered only after its state word has been written back,
so an empty unit has finished every frame it accepted. ``nlp_done`` is high
for one cycle, in the first cycle in which the unit is empty after an
``fg_done`` pulse in an earlier cycle. The delays are listed below.

============================================ ================================
Case                                         ``nlp_done``
============================================ ================================
Unit empty in cycle t + 1 (``fg_done`` in t) Cycle t + 1
Last frame taken by slec_egress in cycle u,  Cycle u + 1
after ``fg_done``
============================================ ================================

Every ``fg_done`` is answered by exactly one ``nlp_done``. A second
``fg_done`` must not arrive before that answer, which holds because slec_fg
pulses once per PROCESS and the next PROCESS starts only after it.

While ``cf_ready`` is low the unit takes at most five frames, four counted in
the output queue and one in the input register, and then holds
``fg_cf_ready`` low, which stalls slec_fg. In both cases PROCESS cannot end.
slec_egress takes four frames before it drops ``cf_ready``, so PROCESS can end
during a send-out stall with four frames waiting there, and a stall holds a
tick only when more frames wait. The held tick is handled as an overrun
(section 5.4 of the Stint-LEC Interface Specification). A frame that waits in
the unit is never reached by the config, snapshot or state-reset writes of the
next COMMIT.

The unit orders a snapshot write and a frame read of the same channel only by
the cycle in which they happen. A ``dtd_fst`` write wins over a read in the
same cycle, and a read issued in any later cycle returns the new word. The
unit does not hold a frame back until the snapshot of its period has
arrived. The snapshot that a frame reads is the one of its own period for
two reasons:

* COMMIT ends only after slec_tone and slec_dtd have delivered their last
  beat, so every ``dtd_fst`` write of a period comes before the first frame
  of that period.
* PROCESS ends only at ``nlp_done``, so every frame of a period has read its
  words before the next COMMIT writes them.

The config word from the apply broadcast and the state resets of a new call
or tail change follow the same order.

13. Tone disabler
=================

13.1 Operation
--------------

slec_tone looks for a single tone at the frequency of TONE_FREQ on receive-in
and on send-in of every channel, and tone-disables a channel that carries the
tone for long enough, with phase reversals when the channel's REVERSAL bit is
set. A tone-disabled channel is passed through as in bypass with the NLP off,
takes no transfers and requests no slot. The state ends after both streams
have stayed quiet for the time in TONE_RELEASE.

The unit sits in the frame-state chain between slec_ingress and slec_dtd. It
takes the ``ingress_fst`` beats of the FRAME history pass, one enabled channel
a cycle in channel order with no backpressure, and forwards each beat on
``tone_fst`` three cycles later with the channel's tone-disabled state added.
Every channel is analysed in every period, and nothing waits for the unit.

Each beat carries the eight filtered samples of each stream. Both streams are
correlated with a reference tone whose phase is common to all channels,
because every channel shares the sample clock. The correlations are summed
over blocks of four frames, and at the end of each block four tests are
made per stream:

* in-band level against a threshold (LEVEL),
* in-band level against total level (PURITY),
* the phase of the block against the block two blocks back (reversal),
* the phase of the block against the last block (steady).

A reversal counts only when the tone was steady two block ends earlier, so a
tone off frequency, whose phase turns on every block, is never taken for a
reversing one. A channel is tone-disabled at the end of a block in which
either stream has held the tone for MIN_TIME blocks and, with REVERSAL set,
has shown a reversal during the tone.

With ``TONE_EN = 0`` the module is wiring only: ``tone_fst`` repeats
``ingress_fst`` in the same cycle with ``tone_fst_disabled`` at 0, and the
class and statistics ports are idle. The register fields of the unit and
their reset values are those of section 6.9 of the Stint-LEC Interface
Specification.

13.2 Ports
----------

The ports besides ``clk`` and ``rst_n`` are listed below. CH is the width of
a channel number.

===================== ====== ==== ============================================
Port                  Width  Dir  Description
===================== ====== ==== ============================================
init_valid            1      in   Initialization stream (section 4.1)
init_index            CH     in   Channel to initialize
apply_valid           1      in   Apply broadcast (section 4.4)
apply_channel         CH     in   Channel of the apply beat
apply_cfg             157    in   Configuration fields (``SLEC_CFG_*``)
apply_new_call        1      in   The channel starts a new call
apply_tail_change     1      in   The channel's tail changes
tone_frequency        32     in   TONE_FREQ register
tone_release          32     in   TONE_RELEASE register
seq_lost              1      in   Pulse, a period was lost (section 4.2)
ingress_fst_valid     1      in   Frame of one channel
ingress_fst_channel   CH     in   Channel of the frame
ingress_fst_x_level   19     in   Sum of the eight values of abs(x)
ingress_fst_z_level   19     in   Sum of the eight values of abs(z)
ingress_fst_x_data    128    in   Filtered receive-in, sample 0 in bits 15:0
ingress_fst_z_data    128    in   Filtered send-in, sample 0 in bits 15:0
tone_fst_valid        1      out  Frame of one channel
tone_fst_channel      CH     out  Channel, forwarded
tone_fst_x_level      19     out  x level, forwarded
tone_fst_z_level      19     out  z level, forwarded
tone_fst_disabled     1      out  The channel is tone-disabled in this frame
cls_valid             1      out  Class update
cls_ready             1      in   Class update accepted
cls_channel           CH     out  Channel of the update
cls_urgent            1      out  Always 0
cls_active            1      out  0 when tone-disabled, 1 on release
stat_valid            1      out  State update
stat_ready            1      in   State update accepted
stat_channel          CH     out  Channel of the update
stat_id               3      out  Always ``SLEC_STAT_STATE``
stat_value            32     out  ST_STATE image, bits 17 and 18 set as
                                  listed in section 13.8, every other bit 0
===================== ====== ==== ============================================

The parameters are NUM_CHANNELS, CH_W (the width CH) and TONE_EN. The apply
broadcast and the ``ingress_fst`` beats never overlap, because the sequencer
runs the apply pass before the history pass, and the bound checker asserts
it. The output ports hold their payload stable while valid is high and not
accepted.

13.3 Reference
--------------

TONE_FREQ[15:0] is the phase step of the reference per sample in units of
2^-16 of a turn, so the frequency is TONE_FREQ x 8,000 / 65,536 Hz and
software programs round(f x 8.192). The reset value 17,203 gives 2,099.98 Hz.
Bits 31:16 are reserved and ignored.

The unit keeps a pass phase P (16 bits), a pass step F (16 bits), a frame
position J (2 bits) and the release settings RL and RT of section 13.7, with
reset values 0, 0, 3, 0 and 0. A pass opens at the first
``apply_valid`` cycle after reset and at the first ``apply_valid`` cycle after
any ``ingress_fst`` beat. When a pass opens, in this order::

    P  = (P + 8 F) mod 2^16
    F  = tone_frequency[15:0]
    J  = (J + 1) mod 4
    RL = tone_release[15:0]
    RT = tone_release[25:16]

Every beat up to the next opening belongs to this pass and uses its P, F and
J. A pass therefore opens once in every COMMIT that follows a FRAME pass with
at least one enabled channel, whatever the number of apply passes in the
COMMIT. A block ends with the frame of a pass with J = 3.

A lost period carries no beat but takes one frame of time, so every
``seq_lost`` pulse advances the phase by one frame::

    P  = (P + 8 F) mod 2^16

F is the step held at the pulse. A pulse in the cycle of a pass opening is
applied first, with the old F, so P then advances by 16 F in that cycle. A
pulse in any later cycle acts on the next pass. J, the block sums and every
per-channel field are left as they are, so a block that spans a lost period
holds four frames of signal taken over five frames of time.

Sample k (0 to 7) of a frame is correlated with the coefficients::

    i(k)  = ((P + k F) mod 2^16) >> 8
    c(k)  = T(i(k))
    s(k)  = T((i(k) + 192) mod 256)

where T(i) = round(127 cos(2 pi i / 256)). No entry lies within 0.001 of a
rounding tie. T(i) for i = 0 to 64 is listed below by rows of 13 entries, and
the rest follows from T(128 - i) = -T(i) and T(256 - i) = T(i).

=== =======================================================================
i   T(i) to T(i + 12)
=== =======================================================================
0   127 127 127 127 126 126 126 125 125 124 123 122 122
13  121 120 118 117 116 115 113 112 111 109 107 106 104
26  102 100 98  96  94  92  90  88  85  83  81  78  76
39  73  71  68  65  63  60  57  54  51  49  46  43  40
52  37  34  31  28  25  22  19  16  12  9   6   3   0
=== =======================================================================

The coefficients depend only on P and F, so they are formed once per pass and
shared by both streams and every channel. Because the lost periods are counted
into P, the reference stays in phase with the signal across an overrun. A write
to TONE_FREQ or TONE_RELEASE takes effect at the next pass opening, and after a
new frequency the detector settles within three blocks.

13.4 Frame correlation
----------------------

For each stream, with v(k) the signed 16-bit samples of the frame and lv the
frame level from ``ingress_fst`` (19 bits)::

    I  = sum over k of v(k) c(k)              exact, 26 bits signed
    Q  = sum over k of v(k) s(k)              exact, 26 bits signed
    fI = (I + 1024) >> 11                     15 bits signed
    fQ = (Q + 1024) >> 11                     15 bits signed
    AI = AI + fI,  AQ = AQ + fQ               17 bits signed
    LA = LA + lv                              21 bits unsigned

``>>`` is an arithmetic shift. None of the sums can overflow, so there is no
saturation. The 32 products use 16 x 8 bit signed multipliers, the only
multipliers of the unit besides the two of the purity test.

13.5 Block tests
----------------

At the end of a block (J = 3), after the frame of the pass has been added,
each stream is tested with its block sums (AI, AQ, LA) and the two previous
blocks (S1I, S1Q and L1 for the last, S2I and S2Q for the one before). The
magnitude of a pair is::

    mag(a, b) = max(|a|, |b|) + (min(|a|, |b|) >> 1)

The tests are::

    M      = mag(AI + S1I, AQ + S1Q)
    L8     = LA + L1
    inband = (M >= 8 LEVEL) and (4096 M >= PURITY L8)
    rev    = (mag(AI + S2I, AQ + S2Q) < mag(AI - S2I, AQ - S2Q))
             and (mag(AI, AQ) >= 4 LEVEL) and (mag(S2I, S2Q) >= 4 LEVEL)
    steady = mag(AI + S1I, AQ + S1Q) > 4 mag(AI - S1I, AQ - S1Q)

Then S2 = S1, S1 = A, L1 = LA, and A and LA are cleared.

The in-band test uses two blocks (64 samples). A steady tone of peak amplitude
a at the reference frequency gives M of about 2a and L8 of about 40.7a, so a
pure tone passes the purity test for PURITY up to about 200. The reset PURITY
of 128 admits a tone within 21 Hz of TONE_FREQ and rejects a tone 70 Hz or
more away, speech and noise. M >= 8 LEVEL sets the lowest tone at about
4 LEVEL peak, which is -36 dBm0 for the reset LEVEL of 90.

The reversal test compares blocks two apart (8 ms), so a reversal that falls
inside a block is still seen between two whole blocks. It declares a
reversal when the phase difference exceeds about 90 degrees. A tone 21 Hz off
the reference drifts 60 degrees in 8 ms, which the test never takes for a
reversal, and a reversal of 180 +/- 25 degrees on a tone within 15 Hz of the
reference is always seen.

The steady test passes when two consecutive blocks differ by less than about
28 degrees. With the error of ``mag`` (up to 12 %) included, a tone more than
22 Hz off the reference never passes it, and a tone less than 29 Hz off
never passes the reversal test. No steady tone therefore passes both, while a
tone within 15 Hz drifts at most 22 degrees in a block and passes the steady
test before its reversal.

13.6 Stream state
-----------------

Each stream keeps PRESENT (1 bit), MISS (2 bits), DUR (8 bits, blocks),
SEEN (1 bit), HOLD (2 bits), STEADY1 (1 bit) and STEADY2 (1 bit), all reset
to 0. At the end of a block, in this order::

    was = PRESENT
    if inband:                        PRESENT = 1, MISS = 0
    else if PRESENT and MISS < 2:     MISS = MISS + 1
    else:                             PRESENT = 0, MISS = 0
    DUR = 0                    if not PRESENT
          1                    if PRESENT and not was
          min(DUR + 1, 255)    otherwise
    if PRESENT and rev and STEADY2 and HOLD = 0:
                                      SEEN = 1, HOLD = 3
    else if HOLD > 0:                 HOLD = HOLD - 1
    if not PRESENT:                   SEEN = 0, HOLD = 0
    STEADY2 = STEADY1, STEADY1 = steady
    qualify = PRESENT and DUR >= MIN_TIME and (SEEN or not REVERSAL)

MISS lets the tone survive the one or two failing blocks around a reversal.
HOLD makes one reversal count once, since it can pass the test in up to three
consecutive blocks. STEADY2 is the steady test of the block end two before
this one, which compared two blocks that both lie before a reversal first
seen now. STEADY1 and STEADY2 shift at every block end, whether or not the
tone is present.

13.7 Channel state and release
------------------------------

The channel keeps DIS (1 bit) and QUIET (10 bits), reset to 0. TONE_RELEASE
holds the release level RL in bits 15:0 (a frame level, reset 1,800, about a
-36 dBm0 sine) and the release time RT in bits 25:16 (frames, reset 250).
Bits 31:26 are reserved. Every frame of the channel is processed in this
order:

1. ``tone_fst_disabled`` is sent as DIS as stored before this frame, or as 0
   when a reset is pending or the channel's TONE bit is clear.
2. Release, while DIS is set: a frame with both levels below RL increments
   QUIET, and DIS and QUIET are cleared when the incremented count reaches
   RT. Any other frame clears QUIET. RT = 0 releases at the first quiet
   frame.
3. Correlation and, at a block end, the stream tests and updates.
4. Detection, at a block end: DIS = 1 and QUIET = 0 when DIS is clear and
   either stream qualifies.

A detection made from frame p therefore disables the channel from frame
p + 1. The answer tone at 2,100 Hz with reversals every 450 ms at -31 dBm0 or
above is detected 2 to 10 ms after its first reversal, about 455 ms after it
starts, and released RT frames after it ends.

A new call or a tail change in the apply broadcast resets every field of
sections 13.4 to 13.7 before the channel's next beat. A channel whose TONE
bit is clear is held at the reset values and sends ``tone_fst_disabled`` as
0. In both cases the class and state updates of section 13.8 still report
the change.

13.8 Class and state updates
----------------------------

Each channel keeps three reported bits: SD (DIS as last accepted by the class
FIFO), SP (tone present) and SX (DIS as last accepted by the state FIFO). A
new call does not reset them, so a channel that was disabled reports its
release. At the end of the processing of each frame, with TP = PRESENT(x)
or PRESENT(z):

* If DIS differs from SD, an update (channel, urgent 0, active = not DIS) is
  offered to the class FIFO, and SD = DIS if it is accepted.
* If TP differs from SP or DIS from SX, an update (channel, SLEC_STAT_STATE,
  value with bit 17 = TP and bit 18 = DIS) is offered to the state FIFO, and
  SP = TP and SX = DIS if it is accepted.

Both FIFOs hold four entries and accept an offer whenever fewer than four
entries are held at the start of the cycle. An offer that finds its FIFO
full is dropped and made again at the channel's next beat, so every change
is reported within a period after room appears, updates of one channel stay
in order, and a channel whose value returned before it could be reported
sends nothing. csr raises the TONE event when bit 18 of a STATE update sets
its stored bit.

13.9 Storage and pipeline
-------------------------

The per-channel fields are listed below with their widths.

================================== ===== ======================================
Fields                             Bits  Kept in
================================== ===== ======================================
AI, AQ, S1I, S1Q, S2I, S2Q per     102   State RAM
stream (17 bits each)
LA, L1 per stream (21 bits each)   42    State RAM
PRESENT, MISS, DUR, SEEN, HOLD,    16    State RAM
STEADY1, STEADY2 per stream
DIS, QUIET                         11    State RAM
TONE, LEVEL, PURITY, REVERSAL,     26    Configuration RAM
MIN_TIME
Reset pending                      1     Flops
SD, SP, SX                         3     Flops
================================== ===== ======================================

The state is 331 bits, held as a control word of 43 bits (DIS, QUIET and the
stream fields) and a sums word of 288 bits. The control word is read at a beat
and written back 12 cycles later, and the sums word is written 2 cycles after
its own read. Because the beat stream can skip channels and pause, a split by
channel parity with a fixed read-to-write distance can still meet a read in the
bank being written. Both words are therefore kept in two copies, each a
single-port RAM of NUM_CHANNELS words. A pass reads one copy and writes the
other, and the copies change roles when the next pass opens. The initialization
stream writes the reset state into copy 0, which the first pass reads. A
channel that misses a pass is disabled and returns only with a new call, so its
stale copy is never used. The reset-pending bit is set by an apply beat with
``apply_new_call`` or ``apply_tail_change`` and cleared by the channel's beat,
and the reported bits must outlive the stale copy, so both stay in flops. The
configuration RAM is written by every apply beat and by the initialization
stream (TONE clear) and read at each beat.

The unit has 32 multipliers of 16 x 8 bits for the correlation and two of
22 x 8 bits for the purity test. The pipeline stages are listed below,
counted from the cycle in which the beat is on the input ports.

===== ==========================================================================
Stage Work
===== ==========================================================================
0     Beat on the input ports
1     Beat registered, configuration and control RAMs read, products
2     RAM data, ``tone_fst`` registered, adder tree level 1
3     ``tone_fst`` on the ports, control with reset applied, release,
      adder tree level 2
4     Adder tree level 3
5     Sums RAM read, rounding of I and Q
6     Block sums A and LA
7     Sums written, pair sums and L8
8     Absolute values, PURITY x L8
9     Larger and smaller parts
10    Magnitudes
11    Comparisons
12    Stream state and detection
13    Control word written, updates offered to the FIFOs
===== ==========================================================================

13.10 Timing in the frame
-------------------------

The unit works only on the beats of the FRAME history pass, which carries at
most NUM_CHANNELS beats, one a cycle. Its own work ends 13 cycles after the
last beat, and its ``tone_fst`` stream is the input stream delayed by three
cycles, so it adds three cycles to the chain and none to the foreground or
background budget. The next apply pass must not start before the work of the
last beat has ended, which the bound checker asserts. At 512 channels the pass
takes 517 cycles, or up to 1,029 while its LATE and MISSING events wait for
csr, and it is the last of the three passes of COMMIT (section 4.2). Class and
state updates drain at the rate of their consumers, four at a time at most per
FIFO, and a channel that could not be reported is retried one period later.

14. Error correction
====================

14.1 Placement
--------------

The code, the stored layout and the rules seen at the registers are those of
the Stint-LEC Interface Specification, section 11. The encoder
(``slec_ecc_enc``) and decoder (``slec_ecc_dec``) are shared modules with a
``CODES`` parameter that handles one 32-bit group per codeword side by side.

Every write port of slec_mem encodes its data before its request register, so
an accepted write still drives its macro in the next cycle, as an accepted
read does. Arbitration, the bank rule of the background engine and the order
of a readback behind a write are unchanged. One decoder stage is registered
on the registered read data of each memory, so every requester of a memory
sees the same corrected word, and the fixed read latency of every port is 5
cycles (``SLEC_FG_RD_LAT`` and ``SLEC_BG_RD_LAT``). Where a write's data comes
from a read of the same engine, the extra stage sits in that engine's
pipeline, and slec_bg keeps an odd read-to-write distance at the port (15
cycles, section 6.11).

14.2 Ports
----------

The ports added to the units are listed below. The readback, injection and
log ports connect slec_csr and slec_mem, and the frame-report flag connects
slec_bg and slec_xfer.

========================= ====== ==== ========================================
Port                      Width  Dir  Meaning
========================= ====== ==== ========================================
``bg_hist_rsp_error``     1      mem  With ``bg_hist_rsp_valid``: the word was
                                 out  uncorrectable and reads as zero
``bg_coef_rd_rsp_error``  1      mem  With ``bg_coef_rd_rsp_valid``: the same
                                 out  for a background or warm read
``bg_bgv_set_tail``       5      mem  With ``bg_bgv_set_valid``: the slot's
                                 in   TAIL, whose words are now valid
``rb_rsp_error``          1      mem  With ``rb_rsp_valid``: the element's word
                                 out  was uncorrectable
``ecc_scrub_words``       10     mem  ECC_SCRUB, level
                                 in
``ecc_clear_valid``,      1, 4   mem  Pulse: clear the log of each memory
``ecc_clear_mask``               in   whose bit is set
``inject_valid``          1      mem  Level from the START write until
                                 in   ``inject_done``
``inject_mem``,           2, 9,  mem  The copy taken at START, stable while
``inject_index``,         8, 9,  in   ``inject_valid`` is high
``inject_word``,          1, 9,
``inject_first``,         1
``inject_first_en``,
``inject_second``,
``inject_second_en``
``inject_done``           1      mem  Pulse: the injection write has landed
                                 out
``ecc_count``             128    mem  ECC_COUNT of memory m in bits
                                 out  32m+31:32m, register layout
``ecc_capture``           128    mem  ECC_CAPTURE of memory m in bits
                                 out  32m+31:32m, register layout
``ecc_corrected``,        1, 1   mem  Pulses: a corrected or an uncorrectable
``ecc_uncorrectable``            out  read was logged
``fst_error`` (bg),       1      bg   With the EB strobe: the slot-frame read
``bg_fst_error`` (xfer)          out  an uncorrectable background, warm or
                                      window history word, so the interval is
                                      spoiled
========================= ====== ==== ========================================

slec_csr holds ``inject_valid`` and BUSY from the START write until
``inject_done``, and a reset clears both. It reads ECC_COUNT and ECC_CAPTURE
straight from ``ecc_count`` and ``ecc_capture``.

14.3 Encoder and decoder
------------------------

The encoder ``slec_ecc_enc`` and the decoder ``slec_ecc_dec`` are purely
combinational and handle ``CODES`` codewords side by side, with no logic
shared between codewords. Codeword g takes data bits 32g+31:32g and stored
bits 39g+38:39g in the layout of the Stint-LEC Interface Specification,
section 11.1. The check matrix is built during elaboration by a constant
function from the rule of that section, and each module holds its own copy
of the function. slec_mem registers the decoder outputs in the read stage of
section 14.1.

The ports of the encoder are listed below.

========== ========== ==== ===================================================
Port       Width      Dir  Meaning
========== ========== ==== ===================================================
``data``   32 x CODES in   Data group g in bits 32g+31:32g
``stored`` 39 x CODES out  Codeword g in bits 39g+38:39g, check bit j in bit
                           39g+32+j
========== ========== ==== ===================================================

The ports of the decoder are listed below.

================= ========== ==== ============================================
Port              Width      Dir  Meaning
================= ========== ==== ============================================
``stored``        39 x CODES in   Codeword g in bits 39g+38:39g
``data``          32 x CODES out  Data group g with a single data-bit error
                                  corrected. Not defined for an uncorrectable
                                  codeword, whose word slec_mem returns as zero
``corrected``     CODES      out  Bit g: the syndrome of codeword g equals a
                                  column of the matrix
``uncorrectable`` CODES      out  Bit g: the syndrome is neither zero nor a
                                  column
``syndrome``      7 x CODES  out  Syndrome of codeword g in bits 7g+6:7g
================= ========== ==== ============================================

Each check bit is an XOR tree of at most 15 data bits (rows of 15, 15, 14,
14, 14, 12 and 12 bits for c0 to c6). The decoder adds the stored check bit
to the same tree, compares the 7-bit syndrome with all 39 columns in
parallel and inverts the data bit whose column matches. Each flag is an OR of
the 39 compares, so the flags are the deepest outputs. The mapped figures at
CODES = 12 are listed below. They were taken with Yosys (slang front end) and
ABC on the ASAP7 RVT slow-corner libraries and timed by OpenSTA with ideal
wires and 2 fF on every output.

============== ============= ============ =========== ========================
Module         Gate levels   Cells        Area        Longest path
============== ============= ============ =========== ========================
slec_ecc_enc   5             871          114 um2     215 ps
slec_ecc_dec   16            2,210        243 um2     757 ps (to
                                                      ``uncorrectable``)
============== ============= ============ =========== ========================

Gate levels are counted on a mapping to two-input gates. The decoder path
leaves 1.46 ns of the 2.22 ns clock for the read data register, the output
register and the wires. The tests and the proof of the codec are listed in
the Stint-LEC Verification Plan, section 8.

14.4 Registers
--------------

The error correction registers are held in ``slec_csr_ecc``, a submodule of
slec_csr beside the other global registers. It belongs to the part of slec_csr
that is timed by synthesis alone (section 10.5), so the 256 log inputs do not
reach a laid-out top. slec_csr_events gains only the two log pulses, which set
IRQ_STATUS bits 12 and 13 as any other event sets its bit.

A register access is decided at the end of its decode cycle, and PREADY
follows in the next cycle. The timing of the new registers against that
decision is listed below.

=============================== ========================================----------------

Every write of slec_mem stores an encoded word, and every read of valid data
is decoded once, in one registered stage per memory. The write paths are
listed below. All of them keep the cycle in which their write reaches the
memory.

=================== ============================================= =============
Write               Encoded from                                  Stage
=================== ============================================= =============
History commit      ``hist_wr_data``, before the request register 1
Background write    ``bg_coef_wr_data``, before the request       1
                    register
Park write          Data bits of the encoded background word of   2
                    stage 1, rounded
TRANSFER            Decoded background word, rounded              5
Scrub write-back    Decoded word of the scrub read                5 after the
                                                                  read
Injection           Raw stored word with the named bits inverted  4 after the
                    (not encoded)                                 read
=================== ============================================= =============

There are five decoders (foreground, park, history and the two background
banks). Each access that reads a memory carries a tag from stage 1 to stage 4
(read, valid, index, word or lag), and the decoder registers in stage 5 the
corrected data, the flags of each codeword and their syndromes, and three word
flags. Every flag is ANDed with the validity of the read, so a word that was
never written cannot reach the log or a port. The word flags are listed
below.

========= ================================================================
Flag      Meaning
========= ================================================================
good      Valid read, no codeword uncorrectable. A port returns the data
          only with it, and zero otherwise.
error     Valid read, some codeword uncorrectable. Sets the error flag of
          the response.
fixed     Valid read, some codeword corrected and none uncorrectable
========= ================================================================

The readback, the copy engine and the scrubber share the decoders with the
engines, and each takes stage 5 only for a read of its own.

The error log (``slec_mem_log``) takes the five lanes in stage 5 and updates
its registers in the same edge, so ECC_COUNT and ECC_CAPTURE change one cycle
after the response of the read. The two background lanes can both report in
one cycle (an engine or copy read of one bank and a readback of the other).
Both reads count, and the lower bank takes the capture. A clear of a memory
wins over a read logged in the same cycle. ``ecc_corrected`` and
``ecc_uncorrectable`` are registered pulses of the same edge.

The scrubber and the injection share one sequencer (``slec_mem_scrub``). It
has the lowest priority on every memory and starts in the first cycle of
IDLE, detected as IDLE after any other phase. The register of the last phase
resets to IDLE, so the IDLE in which the unit leaves reset makes no visits
and takes no injection, and the pointer is still zero at the first IDLE after
a BOUNDARY. SCRUB_WORDS is sampled in that first cycle. An injection pending
then is done first. Its cycles after the first cycle of IDLE are listed
below, without readback waits.

====== ======================================================================
Cycle  Action
====== ======================================================================
1      Address set up (for history the word of the lag and the region base)
2      History address added
3      Raw read of the stored word
6      Stored word returned, named bits inverted into the write register
7      Write
8      ``inject_done``, first visit
====== ======================================================================

Each visit looks up FG-valid, park-valid and TAIL of its channel, reads the
valid words of the foreground and park memories in one cycle, and writes a
fixed word back in the cycle after its decoded word arrives. The cycles of a
visit are listed below. With the injection, one IDLE takes at most
7 x SCRUB_WORDS + 9 cycles plus readback waits, within the bound of the
specification. A visit is started only in IDLE, and one started in the last
cycle of IDLE ends at most 7 cycles into COMMIT, where no other requester
writes the foreground or park memory.

=============================== ======
Visit                           Cycles
=============================== ======
No valid word                   2
Valid words, none fixed         6
Valid words, one or two fixed   7
=============================== ======

``hist_wr_ready`` is low from the first cycle of an injection into history
until its write, so a commit that follows a short IDLE waits for at most 7
cycles and lands after the injection. The head cannot move in that time.

The unit checks of the error correction are listed below.

================= ============================================================
Item              Check
================= ============================================================
Bound checker     A scrub write-back keeps the decoded word of its read,
                  carries fresh check bits and meets no other write of the
                  word. Injection writes are told apart by the scrubber's
                  own injection strobe, and every write of a memory has an
                  owner. Scrubber and injection access a memory
                  only in IDLE or COMMIT and only where no other requester
                  asks. The history commit never meets an open injection. A
                  foreground read in the cycle after a write of its address
                  returns the written word. The bank rule holds at the
                  macros.
Copy formal run   The source of every TRANSFER word, as BG-valid and the
                  slot tail at its acceptance, through the five stages, and a
                  written word non-zero exactly when it was read and decoded
                  without an uncorrectable error. The witness reaches nine
                  commands owed.
Unit model        Each stored word is kept with the stored bits inverted by
                  injection and is decoded by a Hsiao code written from the
                  specification, so data, error flags, counts, captures and
                  pulses are predicted.
Unit testbench    Every error pattern (one data bit, one check bit, two bits
                  in one codeword, one bit in each of two codewords, one
                  position named twice) in every memory, read on every port
                  and by a TRANSFER. Errors in invalid data. Scrub passes over
                  all addresses with wrap and a SCRUB_WORDS of zero. A history
                  injection in a one-cycle IDLE against the commit that
                  follows. Readback around the last write of a transfer.
================= ============================================================
