# Kobe-NPU

Kobe-NPU is a convolution accelerator IP for the text-detection and text-recognition networks of a car SoC. It has one 16 x 32 INT8 MAC array (1,024 MACs with INT4 weights), 168 KiB of on-chip SRAM, an APB4 register port, a 128-bit AXI4 manager port and a descriptor-driven command processor. It targets ASAP7 at 400 MHz with one clock and one reset.

```
 APB4 ──► kb_host_if ──► kb_cmd_proc ──────── LOAD, STORE ────────────┐
              ▲ irq          │ COMPUTE        │ POST                   ▼
              │              ▼                ▼               AXI4 ◄──► kb_dma
              │         kb_tile_seq ─► kb_agen ─► kb_gather ◄─ line reads ┤
              │              │ weights              │ reads                │ writes
              │              ▼                      ▼                      ▼
              │         kb_wgt_spad ─► kb_mac_array ◄─ kb_interp   kb_act_spad, kb_wgt_spad
              │                          ▼
              │                       kb_accum ─► kb_vpu ─► store stream
              └─────────── status, errors, completion ◄──────────────────────
```

## Features

What runs end to end today, from descriptor fetch to the last write response, and is checked bit for bit against the reference model:

- standard convolution with kernels of 1 to 7 in each direction, stride 1 or 2, dilation 1 to 4, padding with a pad value, any channel count, unaligned tensors and strides, input-channel slices for large windows and weight chunks of equal size;
- depthwise convolution, 3 x 3 and 5 x 5;
- matrix multiply as a 1 x 1 convolution;
- INT8 and INT4 weights;
- requantization with bias, multiplier, rounding shift, zero point, ReLU and clip, and max pooling over 1 x 2, 2 x 1 and 2 x 2;
- a descriptor ring with doorbell, prefetch, fence and completion interrupt, every validity rule with its error code, AXI error recovery and abort.

Deformable convolution and offset output do not run yet: the descriptors are checked and then refused. The sampler's miss engine and deformable address generator exist as tested units but are not wired in. `doc/known_issues.rst` lists this and every other open point.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Tests | 317 passed, 12 failed, all 12 listed as known | no unknown failure | `make test` |
| MAC utilization, 3 x 3 convolution 64 to 64 channels on 64 x 32, memory latency 200 | 98.0% | | `make test-top-long` (`perf_conv`) |
| MAC utilization, matrix multiply 128 x 512 x 128, memory latency 200 | 60.6% | | `make test-top-long` (`perf_matmul`) |
| MAC utilization of the deformable target layer | not measured, deformable layers do not run | 75%, and 65% at 5% misses | `make test-top-long` |
| Interpolator accuracy against double precision | 100% of 582,160 channels within 1 LSB, largest error 0.544 LSB | 99% within 1 LSB, none beyond 2 | `make test-interp` |
| Standard-cell and macro area | 41,171 µm² of standard cells, 81,518 µm² of SRAM macros | | `make synth` |
| Share of address generator, gather buffer and interpolator in the standard-cell area | 7.0%, without the deformable parts, which are not wired in | at most 15% | `make synth` |
| Worst setup slack at 2.5 ns, slow corner | -552 ps with an ideal clock, -45 ps by the synthesis layout estimate (a known issue) | 0 or more | `make synth` |
| Layout, unit by unit | 11 of 12 units routed with no DRC violation and no negative slack at both corners and proved equal to their RTL; `kb_gather` fails with 117 router DRC violations at its regfile macros. Run on a revision before the last sequencer and DMA changes | every block clean | `make pnr-<unit>` and `make eq` (see `syn/README.rst`) |
| Mutants | 30 drawn, 28 killed, 2 waived as equivalent with their reasons | every mutant killed or waived, at most two waivers | `make mutants` |
| Protocol models | no error in 177,717, 90,293 and 469,170 states | | `make model` |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, descriptor encoding, validity rules, memory formats and arithmetic |
| `doc/microarchitecture.rst` | Units, instructions and tokens, pipeline, memories |
| `doc/protocol_models.rst` | Model-checked gather and scoreboard protocols |
| `doc/design_review.rst` | Review record of the architecture |
| `doc/known_issues.rst` | Failing tests, missed targets and features not yet built |
| `include/kb_regs.h` | Register and descriptor header for software |
| `tools/README.rst` | Tool versions and which tool runs each step |

## Build and test

CI runs `bash .ci/run`, which installs what the build needs and then runs the test command:

```
make ci
```

A clean clone passed it in 20 minutes on an 8-core machine, most of it in the mutant runs. `make ci` runs `make lint` (Verilator -Wall and slang on the shipped build), `make test` (unit and top-level tests with assertions on, ending in one `N passed, N failed` line), `make elab` (synthesis lint of the whole design for latches, loops and driver faults) and `make mutants`. Outside CI, `make model` runs the protocol models and `make synth` synthesizes the design. The tools behind each step are listed in `tools/README.rst`.
