# Stint-LEC

Stint-LEC is a 512-channel network line echo canceller IP in Verilog-2005. Every
channel has a 128 ms tail (1,024 taps at 8 kHz), a foreground model that
cancels and a background model that adapts in one of 256 shared adaptation
slots. A background model reaches the foreground only through the two-model
transfer rule of Ochiai, Araseki and Ogihara ("Echo Canceler with Two Echo Path
Models", IEEE Trans. Commun., June 1977), so double talk never corrupts the
model that cancels. Every model and history word is stored with SECDED check
bits, read through a decoder, logged when it holds an error and walked by a
patrol scrubber. The block runs from one 450 MHz clock in the ASAP7 flow.

## Block diagram

```
 receive-in, send-in            frame beats
 (AXI4-Stream) ──► slec_ingress ───────────► slec_tone ──► slec_dtd ──┬──► slec_xfer
                   G.711, HPF        │                  levels,      │    conditions,
                   3 banks           │ history           near end,   │    hangover, D
                                     ▼                   path change ▼        │
                                  slec_mem ◄── copy engine ─────────────── slec_sched
                                  FG, park,                               slots, phases,
                                  history, BG                             frame_tick
                                   │      │
                            coef.  ▼      ▼  coef., history
                              slec_fg    slec_bg
                              16 MACs    NLMS, IPNLMS
                                 │
          cancelled frames       ▼
 send-out ◄── slec_egress ◄── slec_nlp (suppression, comfort noise)

 APB4, irq ◄─► slec_csr (configuration, statistics, events, readback)
```

## Features

| Feature | State |
| --- | --- |
| 512 channels, 1,024-tap tails, 256 adaptation slots (parameters) | Built |
| A-law, mu-law and 16-bit linear per channel, DC-blocking filter | Built |
| Late, missing, duplicate, malformed and out-of-range frames | Built |
| Bypass, mute, send-out in channel order with backpressure | Built |
| Overrun with three banks per stream, history kept aligned on a lost period | Built |
| APB4 registers, shadowed configuration, statistics, interrupts, event FIFO, readback | Built |
| Foreground convolution, 16 lanes, 48-bit accumulators | Built |
| Background NLMS and IPNLMS with weighted normalization, 16 lanes | Built |
| Two-model transfer control with hangover, ERL and ERLE | Built |
| Slot scheduler with classes, group reservations and caps; parks and warm loads made by the background engine in PROCESS; QUANTUM kept at or above the transfer span (D + 1) x M/8 of every enabled channel by the register block; a slot granted between quantum ends ranked as waiting at the next one, so that its call can win a whole quantum | Built |
| Near-end speech and echo path change detection (slec_dtd), slot reset on a path change, background ERLE drop gate on transfers | Built |
| Residual echo suppression with comfort noise (slec_nlp) | Built |
| Single-tone disabler with phase-reversal detection (slec_tone) | Built |
| Reset registered in every unit, one cycle after `rst_n` (interface specification, section 8) | Built |
| Error correction (release 1.1): Hsiao (39,32) SECDED on the foreground, park, history and background memories, per-memory error log with interrupts, patrol scrubber, error injection | Built |

## Release state

This tree is release 1.1, which holds release 1.0 and the first item of the
later work, error correction on the model and history memories. Every feature
is built and `.ci/run` passes. The register block refuses a QUANTUM below the
transfer span of an enabled channel (Stint-LEC Interface Specification,
section 7.2), because with a shorter quantum a call could never transfer when
urgent calls outnumber the slots. A slot granted between quantum ends ranks
at the next quantum end as if its channel were still waiting, so release
timing of other calls cannot keep an urgent call from a whole quantum while
the conditions of the two-quanta bound hold (Stint-LEC Microarchitecture,
section 8.15). make synth runs to its report on this RTL.
Of the layout tops that error correction changed, slec_csr_events,
slec_bg_step and slec_xfer were laid out again and route without violations
or negative slack. slec_mem has no routed layout after two attempts: at
56,819 cells it is past the split size and outgrows the machine in detailed
routing (Stint-LEC Known Issues, section 1.4). slec_sched was laid out again
on the scheduler change and routes without violations or negative slack. The
transfer rule and the reception fix change only parts that are timed by
synthesis alone. The Known
Issues list no data corruption or hang. They list every target that is
missed, every weakness found, and the sign-off limits that remain: the
slec_mem layout, the parts of five units that are timed by synthesis alone
and the flop-to-fakeram hold of the full-size netlists before layout.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verible format check of rtl/ and dv/checkers/, then Verilator -Wall and slang on the default build and the build without tone disabler, comfort noise and proportionate update |
| `make test` | Unit and top-level cocotb tests on Verilator |
| `make elab` | Yosys elaboration checks (latches, loops, undriven and multiply driven nets) |
| `make coverage` | Line and branch coverage of rtl/ per unit and the cover points of the verification plan, merged from the `make test` builds, with the exclusions in `dv/coverage_exclusions.txt` |
| `make mutants` | The committed mutant table of deliberate test bugs, each fault applied to a copy of rtl/ |
| `make formal` | SymbiYosys proofs of the slot allocation, the copy engine and the SECDED codec |
| `make synth` | Full-size synthesis and two-corner timing through the OpenROAD flow (outside CI) |
| `make pnr` | Layout of each unit at 16 channels and 256 taps, routed timing at WC and BC with the reset paths, and the gate-level reset check (outside CI) |
| `.ci/run` | Installs the Python packages and runs lint, elab, test, coverage, mutants and formal, with lint, elab, formal and mutants beside the tests on six cores or more and after them below |

The test command is `make test`. Tests need Verilator 5.052 and Python 3.11
with the packages in `dv/requirements.txt`.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| rtl/ | One folder per unit with its .f list, `rtl/slec.f` for the whole block, `rtl/include/slec_defs.vh` |
| include/ | `slec_regs.h`, the C register header |
| dv/ | Reference model, testbench components, tests, bound checkers, mutants |
| doc/ | Interface specification, microarchitecture, design review findings, verification plan, known issues |
| syn/ | Elaboration script, synthesis configuration and constraints |

## Measured results

The figures below were measured on this repository's tests with every unit
at the top level. Each names the command that measured it. Runs marked slow
are left out of CI and are started with `python3 -m pytest -m slow` on the
test named, or with `SLEC_SLOW=1` for the model runs. Every slow figure
below was measured on this RTL and block model, and every slow run passes.
Misses and their reasons are listed in the Stint-LEC Known Issues.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Foreground cycles per channel-frame, 1,024 taps, 8 channels, with error correction | 560 | NLMS: 515.8 worst frame, 372.9 average, 518.5 worst with copy traffic spread, 526.1 with a quantum end's copies charged to its frame; IPNLMS: 526.1 charged. A quantum end with four transfers and four grants (32-channel build, 8 calls): 549.8 charged with NLMS and with IPNLMS | slow `dv/tests/top_adapt/test_top_adapt.py` (`test_adapt_capacity_fg_charged`, `test_adapt_capacity_ipnlms`, `test_adapt_quantum_end_nlms`, `test_adapt_quantum_end_ipnlms`) |
| Foreground cycles per channel-frame, engine alone | 560 | 515.9 | `make test` (`dv/tests/fg`) |
| Background cycles per slot-frame, 1,024 taps, 8 channels, with error correction | 1,100 | NLMS: 1,003.0 worst frame, 922.0 average, 1,008.6 worst with copy traffic spread, 1,003.0 charged; IPNLMS: 1,019.0 worst, 936.9 average, 1,025.1 spread, 1,019.0 charged. Quantum end with four transfers and four grants: 985.8 (NLMS) and 1,001.8 (IPNLMS) charged | the slow runs of the foreground row |
| Full load at full size: 512 channels, 1,024 taps, 256 slots held, quantum end with every foreground valid | 315,000 of 450,000 cycles | QUANTUM 16: 269,232 cycles after the tick at the quantum end with 512 valid foregrounds and 288 copies (32 transfers, 256 CLEARs); none of the 47 periods ended later, and all 24,064 send-out frames matched the model. Echo paths of 10 to 20 dB ERL. The run takes about 2.4 h on one core and under 0.5 GB of memory | slow `dv/tests/top_adapt/test_top_adapt.py::test_adapt_full_load` |
| Foreground ERLE after 2 s, bit-exact model, 1,024 taps, bulk delay up to 100 ms | 30 dB | 31.3 to 49.9 dB over 42 paths | `dv/tests/adapt/test_adapt_convergence.py` with `SLEC_SLOW=1` (the CI paths and the slow sweeps) |
| Model ERLE against the double-precision model, 1,024 taps | within 1 dB | foreground 0.00 to 0.79 dB below at the same transfer frames and background within 0.07 dB over 42 paths; up to 2.0 dB apart when each model makes its own transfer decisions (known issue) | the same run, and `test_convergence_random_paths_own_transfers` for the last figure |
| RTL foreground ERLE after 0.5 s, 64 taps | 30 dB | 41.65 dB | slow `dv/tests/top_adapt/test_top_adapt.py::test_adapt_converge` |
| RTL send-out at 1,024 taps with a 100 ms bulk delay against the bit-exact model | every frame | all 1,220 send-out frames of 600 periods matched, with transfers | slow `dv/tests/top_adapt/test_top_adapt.py::test_adapt_long_delay` |
| ERLE loss in double talk, 256 taps, transfer rule alone | 3 dB | 0.26 dB, no false transfer in 132 double-talk intervals | `make test` (`dv/tests/adapt`) |
| ERLE loss in double talk, 1,024 taps, transfer rule alone | 3 dB, 0.1 % false transfers | 0.05 dB, 1 false transfer in 1,790 double-talk intervals (0.056 %) | slow `dv/tests/adapt/test_adapt_double_talk.py::test_double_talk_full_tail` |
| ERLE loss in double talk with the detector and NEAR_GATE set (reset value), model | 3 dB, 0.1 % | 256 taps 2.58 dB worst, no false transfer in 2,369 double-talk intervals; 1,024 taps 0.94 dB, none in 1,420. With NEAR_GATE clear, 10.32 dB and 1 false transfer at 256 taps (known issue). Path changes in 2 of 7,480 and 2 of 4,488 speech intervals | slow `dv/tests/top_near/test_near_model.py` (`test_double_talk_256_taps`, `test_double_talk_1024_taps[True]`) |
| Path change detection on a converged channel, model, 64 taps | 100 ms | 27 to 60 ms, the change to louder echo included, one declaration per change, none during the first convergence | `dv/tests/top_near/test_near_model.py` |
| RTL ERLE 0.5 s after a path change inside a hangover, 64 taps | 30 dB | 42.5 dB, declared 37 ms after the change | slow `dv/tests/top_near/test_top_near.py::test_near_path_recovery_in_hangover` |
| Comfort noise against send-in noise after 1 s | within 2 dB | model +0.02 to +0.79 dB, and -0.99 to -0.47 dB with -48 dBm0 noise on receive-in; RTL unit -0.45 to +0.38 dB over 12 channels, -0.32 to +0.18 dB with receive-in noise; RTL top level with receive-in noise +0.03 dB | `dv/tests/top_nlp/test_nlp_model.py` with `SLEC_SLOW=1` (`test_comfort_noise_level`, slow `test_comfort_noise_line_noise`), `dv/tests/nlp`, slow `dv/tests/top_nlp/test_top_nlp.py::test_nlp_far_end_full` |
| Suppression hold after the far end stops | one tail plus RELEASE (interface specification, section 6.8) | exactly one tail plus RELEASE, 40 frames at 64 taps (model and RTL) | `dv/tests/top_nlp` (`test_nlp_far_end`), `dv/tests/model` |
| Answer tone with reversals, disabling time | section 6.9 of the interface specification | model 3 to 7 ms after the first reversal (28 cases); RTL unit 6 ms, 4 to 6 ms next to a lost period; steady tones 25 to 70 Hz off TONE_FREQ never disabled | `dv/tests/model/test_tone.py`, `dv/tests/tone` |
| Transfer evaluation pass at 512 channels | | 525 cycles | `make test` (`dv/tests/xfer`) |
| Block at full size, all eleven units, assembled from the unit netlists | | 844,536 cells, of which 579 are fakeram macros | `make synth` in syn/ (Stint-LEC Microarchitecture, section 10.3) |
| Worst setup slack at 450 MHz, block at full size, WC and BC | 0 ps | +587.8 and +1,292.6 ps | same run |
| Worst hold slack, block at full size, WC and BC | 0 ps | +47.3 and -2.3 ps on paths from a flop straight to a fakeram pin, before layout (known issue) | same run |
| Every unit alone at full size, worst setup slack WC | 0 ps | +440.0 ps (slec_csr) to +1,187.6 ps (slec_egress), and BC hold -2.3 ps on flop-to-fakeram paths of slec_mem and slec_dtd (known issue); per-unit figures in the Stint-LEC Microarchitecture, section 10.3 | `make synth` in syn/, the same run as the block |
| Layouts at 16 channels and 256 taps, routed, WC and BC: 16 tops (slec_mem, slec_xfer, slec_sched, slec_egress, slec_dtd, slec_nlp, slec_ingress_rx, slec_fg_mac, slec_bg_lane, slec_bg_step, slec_bg_sum, slec_tone_corr, slec_tone_stream, slec_csr_cfg, slec_csr_stats, slec_csr_events) | 0 DRC, 0 ps setup and hold | Release 1.0: all 16 routed with 0 DRC violations and no unrouted net. With error correction: slec_csr_events, slec_bg_step and slec_xfer laid out again, 0 DRC, worst setup +63.5 ps (slec_bg_step, WC), worst hold +32.1 ps (slec_bg_step, BC); slec_mem not routed after two attempts (known issue). With the scheduler change: slec_sched laid out again, 0 DRC, setup +501.5 and +792.9 ps, hold +40.5 and +36.4 ps (WC, BC). The other eleven tops are unchanged. Per-top figures in the Stint-LEC Microarchitecture, section 10.6 | `make layouts PNR_TOPS="<tops>" PNR_CORES=<n>`, then `make pnr_report`, in syn/ |
| Gate-level block netlist at 8 channels and 64 taps, Icarus | control outputs known after reset from X; send-out against the model; injections into invalid data never counted and never unknown | all three passed on this RTL, on a hierarchical netlist of 469,037 cells, in 1,011 s for the three in one run (frames 362 s and invalid data 411 s in the test). Neither traffic run reaches a transfer | slow `dv/tests/gate` (`test_gate_reset_from_x`, `test_gate_top`, `test_gate_ecc_invalid`), `make -C syn gate` |
| Coverage of rtl/, lines and branches, every unit at the top level | 90 % | 99.7 % and 99.5 %, and 47 of 47 cover points of the Stint-LEC Verification Plan hit | `make coverage` |
| Ownership of slots at 8 channels and 4 slots, and the copy engine (TRANSFER and CLEAR) with the park-valid rules of the channel flags at 2 channels and 2 slots, by k-induction | proof | proved (unbounded) | `make formal` |
| Reservations after the first quantum end, BOUNDARY bound | bounded proofs | passed at depths 98 and 180 (Stint-LEC Microarchitecture, section 8.14) | `make formal` |
| SECDED codec at one codeword: every single error corrected, every double error detected | proof | proved, and run exhaustively in simulation (64,042 codewords) | `make formal`, `make test` (`dv/tests/ecc`) |
| Error correction against the block model: corrected and uncorrectable errors in every memory, invalid regions, scrubber, injection, resets, random injections | every frame and log register | 15 tests passed, 305 s of CPU; 2 slow random runs of 600 periods passed (371 and 352 injections) | `make test` (`dv/tests/top_ecc`), slow `dv/tests/top_ecc/test_top_ecc.py::test_ecc_random_long` |
| Every call transfers under the transfer rule, 8 channels, 4 slots, after the refused settings are made legal and when its slot is granted between quantum ends | every enabled call | QUANTUM 256 with MSEL 3 and D 3, 8 calls: first transfers in periods 252 to 255 and 568 to 571; QUANTUM 64, 8 calls: 76 to 79 and 202 to 217; QUANTUM 64, 4 calls: 61 to 79; QUANTUM 64, an echo call granted its slot between quantum ends among seven urgent calls without echo: 128; every refusal and send-out frame as the model gives | `make test` (`dv/tests/top_quantum_rule`) |
| Urgent channel served within two quanta | any request pattern | holds in simulation under the conditions of the Stint-LEC Microarchitecture, section 8.11; restarts after a change of GROUP_RESERVE or of a group, or a disable, because no allocation can keep it there (known issue); not proved | `dv/tests/sched`, `dv/tests/top_release_stress`, concurrent assertion `a_urgent_two_quanta` |

CI time: `.ci/run` on a clean clone with an empty HOME, run under taskset on 2 cores, took 60 min (make test 48 min, then lint, elab, coverage, formal and mutants) and passed, 557 passed and 0 failed. make test passed 552 tests and reported 3 strict expected failures, the lowest-ERL near-end test (Stint-LEC Known Issues, section 1.2), which are counted in neither figure. Coverage was 99.7 % of lines and 99.5 % of branches with 47 of 47 cover points hit, and formal passed 8 of 8 tasks. Of the 44 mutants 42 are killed and 2 are waived (Stint-LEC Verification Plan, section 11).
