# Stint-LEC

Stint-LEC is a 512-channel network line echo canceller IP in Verilog-2005. Every
channel has a 128 ms tail (1,024 taps at 8 kHz), a foreground model that
cancels and a background model that adapts in one of 256 shared adaptation
slots. A background model reaches the foreground only through the two-model
transfer rule of Ochiai, Araseki and Ogihara ("Echo Canceler with Two Echo Path
Models", IEEE Trans. Commun., June 1977), so double talk never corrupts the
model that cancels. The block runs from one 450 MHz clock in the ASAP7 flow.

## Block diagram

```
 receive-in  ──► ┌──────────────┐   history    ┌──────────┐
 (AXI4-Stream)   │ slec_ingress │ ───────────► │ slec_mem │ ◄── copy engine
 send-in     ──► │ G.711, HPF,  │              │ FG, park │
 (AXI4-Stream)   │ 3 banks      │              │ history  │
                 └──────┬───────┘              │ BG       │
                        │ send-in frames       └──┬────┬──┘
                        ▼                         │    │
                 ┌──────────────┐  coefficients   │    │   ┌──────────┐
                 │   slec_fg    │ ◄───────────────┘    └──►│ slec_bg  │
                 │ 16 MAC lanes │                          │ NLMS,    │
                 └──────┬───────┘                          │ IPNLMS   │
                        │ cancelled frames                 └────┬─────┘
                        ▼                                       │ levels
                 ┌──────────────┐                          ┌────▼─────┐
 send-out    ◄── │ slec_egress  │                          │slec_xfer │
 (AXI4-Stream)   └──────────────┘                          └────┬─────┘
                                                                │
 APB4, irq   ◄─► ┌──────────────┐  apply broadcast,        ┌────▼─────┐
                 │   slec_csr   │ ◄────────────────────────│slec_sched│ ──► frame_tick
                 └──────────────┘  statistics              └──────────┘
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
| Slot scheduler with classes, group reservations and caps, park and warm load | Built |
| Double-talk and path-change detection, NLP with comfort noise, tone disabler | Not built |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the default build and the build without tone disabler, comfort noise and proportionate update |
| `make test` | Unit and top-level cocotb tests on Verilator |
| `make elab` | Yosys elaboration checks (latches, loops, undriven and multiply driven nets) |
| `make mutants` | The committed mutant table, each fault applied to a copy of rtl/ |
| `.ci/run` | Installs the Python packages and runs lint, elab, test and mutants |

The test command is `make test`. Tests need Verilator 5.052 and Python 3.11
with the packages in `dv/requirements.txt`.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| rtl/ | One folder per unit with its .f list, `rtl/slec.f` for the whole block, `rtl/include/slec_defs.vh` |
| include/ | `slec_regs.h`, the C register header |
| dv/ | Reference model, testbench components, tests, bound checkers, mutants |
| doc/ | Interface specification, microarchitecture, design review findings |
| syn/ | Elaboration script, synthesis configuration and constraints |

## Measured results

The figures below were measured on this repository's tests. Each names the
command that measured it. Runs marked slow are left out of CI and are started
with `python3 -m pytest -m slow` on the folder named, or with `SLEC_SLOW=1` for
the model runs.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Foreground cycles per channel-frame, 1,024 taps, 8 channels | 560 | 515.5 worst frame, 398.4 average, 521.8 worst with amortized copy traffic | `make test` (slow run of `dv/tests/top_adapt`, capacity) |
| Foreground cycles per channel-frame, engine alone | 560 | 515.6 | `make test` (`dv/tests/fg`) |
| Background cycles per slot-frame, 1,024 taps | 1,100 | 1,045 worst frame, 965.7 average, 1,057.8 worst with amortized copy traffic; 1,107.8 when a quantum end's copies are all charged to its frame | `make test` (slow run of `dv/tests/top_adapt`, capacity) |
| Foreground ERLE after 2 s, bit-exact model, 1,024 taps, bulk delay up to 100 ms | 30 dB | 32.7 to 49.8 dB over 10 paths | `make test` (slow run of `dv/tests/adapt`) |
| Model ERLE against the double-precision model | within 1 dB | up to 3.0 dB apart (known issue) | `make test` (slow run of `dv/tests/adapt`) |
| RTL foreground ERLE after 0.5 s, 64 taps | 30 dB | 41.7 dB | `make test` (slow run of `dv/tests/top_adapt`) |
| RTL send-out at 1,024 taps with a 100 ms bulk delay against the bit-exact model | every frame | 1,332 frames matched over 600 periods, first transfer in period 254 | `make test` (slow run of `dv/tests/top_adapt`, long delay) |
| ERLE loss in double talk, 256 taps | 3 dB | 2.2 dB, no false transfer in 164 intervals | `make test` (`dv/tests/adapt`) |
| ERLE loss in double talk, 1,024 taps | 3 dB, 0.1 % false transfers | 3.74 dB, no false transfer in 939 intervals (known issue) | `make test` (slow run of `dv/tests/adapt`) |
| Transfer evaluation pass at 512 channels | | 525 cycles | `make test` (`dv/tests/xfer`) |
| Cells of the block at full size, synthesized before slec_bg, slec_xfer and the slot allocator joined it | | 201,499, of which 472 are fakeram macros | `make synth` |
| Worst setup slack at 450 MHz, block at full size, WC and BC | 0 ps | -4,827.7 and -658.5 ps, all on unbuffered macro nets of slec_mem (Stint-LEC Microarchitecture, section 10.4) | `make synth` |
| Worst hold slack, block at full size, WC and BC | 0 ps | 65.8 and 19.7 ps | `make synth` |
| Worst setup slack of every unit but slec_mem alone at WC, full size (slec_bg at 16 channels) | 0 ps | 428.9 ps or more | `make synth` |
| Worst setup slack of slec_mem alone at full size, WC | 0 ps | -13,362.0 ps on unbuffered macro nets | `make synth` |
| Largest units at 16 channels and 256 taps | about 60,000 cells per layout run | slec_bg 249,908 and slec_ingress 78,055 cells, both split for `make pnr` | `make synth` |

## Known issues

| Item | Reason |
| --- | --- |
| Bit-exact model and double-precision model differ by up to 3.0 dB of foreground ERLE at 1,024 taps | The two models transfer at different frames near the theta threshold, so their frozen foregrounds differ. Kept as an expected failure. |
| Background ERLE 1.1 dB below double precision on one 200-sample-delay path | Likely the filter product with the coefficient rounded to Q1.15. Kept as an expected failure on the slow run. |
| Double talk at 1,024 taps loses 3.74 dB, and 939 intervals do not resolve 0.1 % | One channel's foreground had already degraded without near end. Transfers during far-end speech can lower the foreground ERLE in both models, and the cause is not found. |
| ST_STATE bits 3 to 5 (foreground valid, park valid, hangover) read zero | No unit reports them to the register block. The top-level check runs as an expected failure. |
| Background cycles reach 1,107.8 in a quantum-end frame when all its copies are charged to it | The 1,100 budget holds with copy traffic amortized, as the architecture budgets it |
| QUANTUM must be at least M/8 frames | Activity reaches the scheduler only at interval ends, so a shorter quantum can let a channel fall idle |
| The hangover counts processed frames, so lost periods do not shorten it | Chosen for simplicity, documented in the microarchitecture |
| The register block takes events of different channels at one every two cycles | A single-port statistics RAM cannot do one read-modify-write a cycle. Ingress waits, and no event is lost. |
| Double-talk and path-change detection, NLP with comfort noise and the tone disabler are not built | Later units. The build options for them exist. |
| Four of the five bounded proofs of the slot allocation stop undecided before their depth (ownership at step 111 of 150, ownership with backpressure at 123 of 250, sharing at 231 of 300, both variants) | The state space at 8 channels and 4 slots is too large for abc bmc3 in 90 minutes. The BOUNDARY bound (depth 200) and the copy engine (depth 30) pass. An undecided proof counts as failed, so `make formal` fails. |
| The two-quanta urgent bound is shown by tests and a model search, not by a proof | See the row above |
| The top-level test of a transfer that qualifies in the frame its slot is evicted is not written | Covered by the transfer-control unit test and the model only |
| Coverage is not measured, make pnr has not been run | They join once every unit runs at the top level |
| Setup fails at 450 MHz in slec_mem before placement: -4,827.7 ps (WC) and -658.5 ps (BC) for the block, -13,362 ps for slec_mem alone | One cell drives the address and select nets of 112 to 132 macros, and no buffer tree exists before placement. A register stage per macro row inside the RAM tile is the planned fix, at one cycle more read latency. Not yet attempted. |
| The full-size block synthesis predates slec_bg, slec_xfer and the slot allocation in the top level, and slec_bg has no full-size run | The runs took longer than the machine allowed under load. `make synth` as committed exits with an error for the missing slec_bg results. |
| slec_bg is 249,908 cells at 16 channels and 256 taps | Well above the architecture's estimate for the whole block. Layout must split it into its lane and step parts, and the area of the lanes is not yet reviewed. |
| The reset timing exception is kept through layout, so the reset tree is never timed | Resets are unbuffered before placement. A post-placement reset timing check is still needed. |
| The invariant fault test reads the simulator's assertion lines from a log that Python also writes | It runs Python unbuffered. With buffered output a chunk could split an assertion line and a fault seemed not to fire. |
| A full CI run takes well over ten minutes on two cores | Many units compile their own Verilator models. Builds with equal sources and parameters are shared. |
