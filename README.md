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
| Background NLMS and IPNLMS, transfer control, slot scheduler | See known issues |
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

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Foreground cycles per channel-frame at 1,024 taps | 560 | not yet measured | `make test` (fg unit test) |

## Known issues

| Item | Reason |
| --- | --- |
| Background engine, transfer control, slot allocation and copy engine are not in the top level | Still in design |
| Double-talk detector, NLP with comfort noise and tone disabler are not built | Later units |
| Coverage, formal and layout targets are not run | They join CI once every unit runs at the top level |
