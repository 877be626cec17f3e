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

The park memory gives every channel a region of its own that holds its
evicted background model (rounded to Q1.15), so adaptation progress survives
an eviction whether or not the channel's foreground is valid.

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
seq_hist_kind         2    FRAME, LOST (history only) or SILENT (zeros)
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
``hist_done`` (ingress), ``process_done`` (AND of fg and bg), and
``boundary_done`` (AND of xfer, sched allocation and the copy engine). A
COMMIT runs its steps in order: for a lost period kept, an apply pass and a
LOST history pass; then one SILENT history pass per further lost period; then
an apply pass and a FRAME history pass for the period to process.

4.3 Reception pass (csr to ingress)
-----------------------------------

At every tick csr reads the shadow of each channel in order and sends
``rxcfg_valid``, ``rxcfg_channel``, ``rxcfg_enable``, ``rxcfg_law``,
``rxcfg_hpf`` and ``rxcfg_new_call``, with ``rxcfg_last`` on the last channel.
It records the same fields as the tags of ``seq_rx_rin_bank``. Ingress clears
the channel's present bits in its new fill banks, stores the tags, zeroes the
filter state on a new call, and keeps TREADY low until it has handled
``rxcfg_last``.

4.4 Apply broadcast (csr to every unit)
---------------------------------------

In each apply pass csr sends one channel per cycle with no backpressure:
``apply_valid``, ``apply_channel``, ``apply_cfg`` (``SLEC_CFG_W`` bits laid
out as the ``SLEC_CFG_*`` positions), ``apply_new_call``,
``apply_tail_change`` and ``apply_last``. ENABLE, LAW and the new-call flag
come from the reception tags of ``seq_apply_rin_bank``; every other field comes
from the shadow. Each unit keeps its own copy of the fields it uses.

4.5 History commit (ingress to mem)
-----------------------------------

Ingress writes one word per channel in channel order with ``hist_wr_valid``,
``hist_wr_ready``, ``hist_wr_channel`` and ``hist_wr_data`` (128 bits), then
pulses ``hist_advance`` after the last write is accepted. mem writes at
``(head + 1) mod 129``, increments the fill count of enabled channels
(saturating at 129) and advances the head on ``hist_advance``. A new call or a
tail change in the apply broadcast clears the fill count before the channel's
write of the same step.

4.6 Send-in read ports (ingress to engines)
-------------------------------------------

Ingress serves two request ports, ``fg_sin_*`` and ``bg_sin_*``, from the send-in
bank ``seq_process_sin_bank``. A request carries a channel. The response, in
request order, carries ``z`` (filtered, 128 bits), ``raw`` (as received,
128 bits, foreground port only) and the frame flags. The foreground port has
priority.

4.7 Foreground memory ports (fg to mem)
---------------------------------------

The foreground engine has three request ports with a fixed latency of
``SLEC_FG_RD_LAT`` cycles and no backpressure: ``fg_fgv_req`` (channel, returns
FG-valid), ``fg_coef_req`` (channel, word 0 to 63, returns 256 bits) and
``fg_hist_req`` (channel, lag 0 to 128, returns 128 bits). mem serves them
ahead of every other requester.

4.8 Cancelled frames (fg to egress)
-----------------------------------

``cf_valid``, ``cf_ready``, ``cf_channel``, ``cf_data`` (e, 128 bits),
``cf_raw`` (128 bits), ``cf_flags``, ``cf_law``, ``cf_bypass`` and ``cf_mute``.
A frame is one transfer. Low ``cf_ready`` stalls the foreground engine.

4.9 Frame statistics
--------------------

``fst_valid``, ``fst_channel``, ``fst_source`` and ``fst_level`` carry the
level of one frame: X and Z from ingress during the FRAME history pass, EF from
fg and EB from bg during PROCESS. There is no backpressure. Each source has its
own port into slec_xfer.

4.10 Events and statistics
--------------------------

Ingress sends frame events to csr on ``ev_valid``, ``ev_ready``,
``ev_channel``, ``ev_stream`` and ``ev_code``. Other units send statistics on
``stat_valid``, ``stat_ready``, ``stat_channel``, ``stat_id`` and
``stat_value`` (32 bits); a value replaces the register, except SLOT_TIME and
XFER_COUNT, which are incremented by it.

4.11 Readback
-------------

csr sends ``rb_req_valid``, ``rb_req_ready``, ``rb_req_kind``,
``rb_req_index`` and ``rb_req_element`` to mem, which returns
``rb_rsp_valid`` and ``rb_rsp_data`` (24 bits, sign-extended by csr). mem
serves readback after every engine.

4.12 Slots, copies and classes
------------------------------

These interfaces connect the adaptation units and are listed below.

=============== ============= ==============================================
Interface       From, to      Fields
=============== ============= ==============================================
slot stream     sched, bg     slot, channel, reset flag, last; valid/ready,
                              sent at PROCESS start in slot order
grant, release  sched, xfer   channel, slot
copy command    xfer, sched,  kind (TRANSFER, PARK, WARM), channel, slot,
                mem           tail; valid/ready, queued, done per command
class update    csr, xfer,    channel, urgent reason, activity
                dtd, tone,
                sched
bg memory       bg, mem       coefficient read (slot, word), coefficient
                              write (slot, word, 384 bits), set BG-valid,
                              history read (channel, lag)
=============== ============= ==============================================
