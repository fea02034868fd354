# Kobe-NPU

Kobe-NPU is a convolution accelerator IP for the text-detection and text-recognition networks of a car SoC. It has one 16 x 32 INT8 MAC array (1,024 MACs with INT4 weights), a modulated deformable-convolution and attention sampler, 168 KiB of on-chip SRAM with error-correcting codes on its two scratchpads, an APB4 register port, a 128-bit AXI4 manager port and a descriptor-driven command processor that serves two software clients with layer-level preemption. It targets ASAP7 at 400 MHz with one clock and one reset.

```
 APB4 ──► kb_host_if ──► kb_cmd_proc ──────── LOAD, STORE ────────────┐
              ▲ irq[1:0]     │ COMPUTE        │ POST                   ▼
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
- modulated deformable convolution, 3 x 3, with or without mask, one, two or four offset groups, with offsets from memory or predicted by the fused offset convolution on the same array; window misses are fetched as 32-byte lines by the gather buffer's 32 slots, and output-channel groups run in pairs that share each sample through a replay RAM;
- convolutions that write Q10.6 offsets and sigmoid masks in the offset-record format, for a later deformable layer;
- multi-scale deformable attention sampling: 1 to 4 feature levels, 1 to 4 points per level and 1 to 16 heads of 16, 32, 48 or 64 channels, with reference points and attention records read from memory, each level's window held on chip and points outside it fetched as lines, the points of a query summed before one rounding and the result requantized as in a depthwise layer;
- rotated region-of-interest alignment for text-line crops (RoIAlign of rotated boxes with the common frameworks' border rule): 1 to 1,024 ROIs per layer on one map of 16 to 256 channels, each described by an affine record in memory, out_w up to 128 and out_h up to 32 bins of s x s samples (s = 1, 2 or 4), with each ROI's window held on chip and samples outside it fetched as lines;
- INT8 and INT4 weights, and codebook weights with 4-bit or 2-bit indices into a per-layer table of 16 signed bytes, expanded on their way into the array, in convolution, depthwise, deformable and matrix-multiply layers;
- requantization with bias, multiplier, rounding shift, zero point, ReLU and clip, and max pooling over 1 x 2, 2 x 1 and 2 x 2;
- single-error-correcting, double-error-detecting codes on both scratchpads, with initialization after reset, corrected and uncorrectable error reporting, fault outputs and error injection;
- two clients, each with its own descriptor ring, client registers, error state and interrupt line, served one at a time by priority, alternating layer by layer at equal priority, with layer-level preemption at output-tile, query-tile and ROI boundaries and a saved context from which the cut layer resumes;
- a descriptor ring with doorbell, prefetch, fence and completion interrupt, every validity rule with its error code, AXI error recovery and abort, and performance counters that split the array's idle cycles by cause.

## Release 1.0

Release 1.0 contains every feature above but attention sampling and ROI alignment in one design, `rtl/kb_top.f`, with its specification, microarchitecture, review record, test plan, reference model and testbench. On the released revision, `make ci` was run on a clean clone (lint, tests on both simulators, elaboration, coverage, formal proofs and mutants) and `make synth` on the whole design. On revisions shortly before it, which differ in the command processor, the DMA, the host interface and the gather buffer's checkers, the following were run: the performance tests of `make test-top-long` on five seeds each and its long random regression (test by test from its binary, not as one target), `make pnr-<unit>` with the routed-netlist proof of every unit, and `make netlist-sim` and `make netlist-xstart` on the synthesized netlist. The layout of the whole block, a proof of the whole `kb_top` netlist, a simulation of a routed netlist and the protocol models were not run for the release.

The release misses one target. Synthesis of the whole design at 2.5 ns ends at -87.8 ps with an ideal clock, in the miss engine's line request address, the interpolator's corner weights and two command-processor paths. `doc/known_issues.rst` lists it with the open weaknesses. None of them is a missing feature, a known data corruption or a known hang.

## Attention sampling

Attention sampling is the first feature after release 1.0. Its descriptors, level tables, validity rules, arithmetic and rates are in `doc/interface.rst`, and its units in `doc/microarchitecture.rst`. Every attention test of the test plan passes bit for bit against the reference model on both simulators, with the sampler monitor checking every reduced value.

The current revision rounds each query's reference position to the nearest 1/64 pixel instead of truncating it, checks the level table as its beats arrive instead of buffering it in the fetch unit, and lets the walker offer the next channel group's window loads between tiles. The last change shortens the idle stretch at a channel-group change of the encoder layer from 864 to 576 array cycles (medians over five seeds), not to the few cycles that the plan expects, which `doc/known_issues.rst` lists with its cause.

## ROI alignment

ROI alignment (opcode 5) is the second feature after release 1.0 and is complete on the current revision. Its descriptor, ROI records, validity and record rules, the record error with its `ERR_ROI` register, the arithmetic with every rounding and the rate of the mode are in `doc/interface.rst`, and its units in `doc/microarchitecture.rst`. The command processor reads the records two ahead through its own read path and checks each on arrival, the walker loads an ROI's windows of every channel group in one load when they fit one activation buffer, and the tile sequencer forms the sample positions by exact additions, with no multiply per sample. The sampler, the array with unit weights, the post-processor and the store are those of attention sampling.

Every ROI test of the test plan passes bit for bit against the reference model on both simulators, with the sampler monitor checking every bin. On the current RTL, `make synth` was run on the whole design, `make pnr-<unit>` with the routed-netlist proof on every unit whose netlist changed, `make netlist-sim` with an ROI test and `make netlist-xstart` on the synthesized netlist, and the performance and long random tests of `make test-top-long` in parallel pieces of its binary with the target's arguments.

## Codebook weights

Codebook (palettized) weights are the third feature after release 1.0 and are complete on the current revision. A layer stores each weight as a 4-bit or 2-bit index into a codebook of 16 signed bytes, so a weight block takes 256 or 128 bytes of memory and of its scratchpad bank instead of 512. The descriptor field, the codebook base, the memory layout of blocks and depthwise weights, the four new validity codes and the rate are in `doc/interface.rst`, and the units in `doc/microarchitecture.rst`. The command processor reads the codebook with its descriptor and sends it to the tile sequencer through the COMPUTE queue, the walker loads the compressed chunks, and the weight feeder reads its bank every cycle, every second or every fourth cycle and expands one row per cycle through 32 lookup lanes, so the array, the accumulator and the post-processor run an INT8 layer. The fused offset convolution of a deformable layer keeps plain INT8 weights.

Every codebook test of the test plan passes bit for bit against the reference model on both simulators, and the memory model checks that the weight reads of every codebook layer equal the compressed size of the chunks it loads. The decoded weights of codebook convolution and matrix-multiply layers also pass through onnxruntime's QLinearConv and QLinearMatMul within 1 LSB of the model in `make test-refmodel`. On the current RTL, `make synth` was run on the whole design, `make pnr-<unit>` with the routed-netlist proof on `kb_cmd_proc` and `kb_tile_seq` (the only units whose RTL changed), `make netlist-sim` with a codebook test and `make netlist-xstart` on the synthesized netlist, and, of `make test-top-long`, `perf_codebook`, `perf_deformable_codebook`, the 40 seeds of `random_rings_long` and one seed of `perf_deformable` (89.6%) as single tests of its binary. The other performance and accuracy figures below were measured on the previous revision, whose weight feeder issued the first read of a block one cycle later, and were not measured again.

## Scratchpad ECC

ECC on the scratchpads is the fourth feature after release 1.0 and is complete on the current revision. Every 64 data bits of the activation and weight scratchpads carry eight check bits of a Hsiao (72, 64) code, held in check arrays of their own beside each bank (fakeram_512x8 for activations, fakeram7_256x32 for weights, 36 macros). Each scratchpad encodes its own write data through one shared write path, which also holds the initialization and the injection. The weight scratchpad corrects a word in the cycle after its read. The activation scratchpad decodes per bank pair and registers the corrected words, because laid out alone it could not deliver them at its outputs in the read cycle, so its hits reach the interpolator one cycle later than the plan's read path and every fixed latency behind the sample queue moved with them. No rate or target moved. After reset both scratchpads write the all-zero codeword into every word in 1,024 cycles, during which APB accesses and doorbells are accepted and no descriptor is fetched. A corrected error sets a sticky bit, records the first location and a count, raises an interrupt bit and pulses `ecc_ce_o`. An uncorrectable error pulses `ecc_ue_o` and stops the ring as an AXI read error does, with code 0x23 or 0x24, except for reads issued during an abort or error drain, which are reported only. A register injects one or two inverted bits into the next DMA write of either scratchpad. The code, the registers, the rules for errors that meet in one cycle and the list of every unprotected memory are in `doc/interface.rst`, and the units in `doc/microarchitecture.rst`.

Every ECC test of the test plan passes against the reference model on both simulators (the second simulator runs 18 of them in CI and all of them in `make test-top-alt-full`): single-bit upsets placed by the testbench into loaded words of both scratchpads, data and check bits, in every mode with the outputs bit-exact, uncorrectable words in either scratchpad halting with their code and location and no byte of the tile written with its strobe on, errors meeting an AXI error in the same cycle, drains that read bad words, injection through the register, initialization with a doorbell and a reset during it. The random regression places single-bit upsets in every ring and a double-bit upset in some. The ECC tests ran on both simulators on revision a65aef7. On revision 5d0c43a, which adds the shared write path and the registered activation read, and 3400392, which registers the ROI generator's shifted steps, the following were run: the top-level tests of group `ci` on Verilator on both revisions (`test-top` 131 passed, `test-sampler` 34 passed, with 100.0000% of 4,918,512 channel samples within 1 LSB), the unit tests of the gather buffer (both simulators), the sequencer, the host interface and the library, the proofs of the ECC code, the weight feeder, the miss engine, the scoreboard and the ROI generator, `make lint`, `make elab`, `make synth`, `make pnr-<unit>` with the routed-netlist proof on the six units whose RTL changed, and each performance test of `make test-top-long` on one seed as a single test of the top-level model. On the second simulator, 25 of the top-level tests listed for it (every listed ECC test, `conv_smoke`, `deform_corner_cases`, `bounds_deformable`, `reg_perf_counters`, `abort_compute`, `deform_abort_lines`, `roi_borders` and `attn_edge_points`) passed at 3400392. `make netlist-xstart` and `make netlist-sim` (its six tests, `ecc_inject_act` among them) passed on the synthesized netlist of 3400392. The rest of the second simulator's list, `make coverage` and `make mutants` as a whole were not run on these revisions.

The performance figures below that give `PERF_CYCLES` or `PERF_STALL_EMPTY` were taken before scratchpad ECC. On the current revision both are 1,010 higher in every performance test, because the tests ring the doorbell while the scratchpads initialize and the specification counts those busy cycles. Every window from the first descriptor fetch to the interrupt, and so every utilization, is unchanged (`make test-top-long`, single tests of its binary on both revisions).

## Two clients

Two clients with layer-level preemption is the fifth feature after release 1.0. Client 0 keeps the registers of release 1.0, and client 1 has its own copy of the client registers (`CTRL`, `STATUS`, `INT_STATUS`, `INT_ENABLE`, the ring registers and the error registers) at the same offsets plus 0x800, with its own line of `irq_o[1:0]`. The global registers, the performance counters, ECC and `CLIENT_CTRL` (a priority bit per client and a preemption enable) exist once, in client 0's half. One client at a time owns the command processor. A client of higher priority goes first, clients of equal priority alternate one layer each, and with one client busy the block runs exactly as before, with the same cycle counts. When preemption is enabled, a client of higher priority takes the block at the next unit boundary that the walker reaches: an output tile in convolution, depthwise, deformable and matrix-multiply layers, a query tile of one channel group in attention sampling, and an ROI in ROI alignment. The block then waits until every emitted instruction has completed and no AXI transaction is outstanding, clears its queues, scoreboard, walker, fetch and decode, and passes the block on. The cut layer's position stays in its client's context (`STATUS.PREEMPTED`), and the layer resumes from that unit as a layer start: the descriptor is fetched, decoded and checked again, the level-table and codebook entries are sent again and the saved unit's own windows are loaded. Errors, aborts and ring writes act on their own client only. The registers, the rules of ownership, the cut, the context and the resume, the outcome of every event and every pair of requests that can meet are in `doc/interface.rst` (section Two clients), and the arbiter (`kb_cmd_client`), the walker's cut and resume and the host interface's client module (`kb_host_client`) in `doc/microarchitecture.rst`. The command-processor scheduler, walker and decoder were split along their seams on the way (`kb_cmd_board`, `kb_cmd_drain`, `kb_cmd_walk_emit`, `kb_cmd_decode_level`).

The reference model runs each client's ring alone, and every top-level test of two clients compares each client's memory image, registers and interrupt with it bit for bit and checks that every output byte is written exactly once per layer: cuts at random points in every mode (INT8, INT4, depthwise, deformable with fused and memory offsets, offset output, matrix multiply, codebook, attention at a channel-group change and within a group, ROI), equal priorities alternating, both doorbells in one cycle, doorbells in the last unit and at a prefetched layer's start, priority changes with a saved context, ring writes of the idle client with reads of the other outstanding, `ENABLE` cleared on a cut layer, every error class of the running client around a cut and during a wait for idle, aborts of the running, preempted and idle client and in the cycles around a cut, a switch and a resume, a reset in mid-traffic with a saved context, the requests of the specification's concurrency table that meet in a wait for idle, a switch between clients of equal priority while a descriptor is prefetched, an abort that meets a completing load, an abort of the owner in a wait for idle while its next descriptor arrives, and a random regression of two clients. The arbiter has a proof of its own (`formal-cmd_client`). The preemption latency meets its target. The resume cost misses its target by up to 177 cycles at the two cuts that resume an interior tile, after a second design that serves a starting tile's window before a second weight chunk took 576 cycles off every resume; `doc/known_issues.rst` lists the miss with its breakdown.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Tests | 1,245 tests: unit tests on Verilator and the second simulator, the reference-model and sampler checks, the 226 top-level tests of group `ci` on Verilator (192 in `test-top`, the 34 of group `sampler` in `test-sampler`) and the 80 of them listed for the second simulator, among them 59 top-level tests of two clients. Both runs of `.ci/run` on revision 01cafda passed all 1,245. The current tests differ from that revision's only in two checks moved into shared helpers (b7b1f15), after which the 71 tests of group `ci` that call them passed again on Verilator | no unknown failure | `make test` |
| MAC utilization, deformable 3 x 3 layer 64 to 64 channels with mask and fused offsets within 4 pixels, 64 x 32, memory latency 200 | 89.6% on each of five seeds of data, offsets and masks, so minimum and median 89.6% (the deformable convolution's own share 63.0%). On a random memory of each seed (latencies of about 120 to 280 cycles, backpressure), minimum 88.9%, median 89.3% | at least 75% on every seed | `make test-top-long` (`perf_deformable`) |
| The same layer with 5.00% of samples outside the window (offsets from memory, so no offset convolution counts) | Minimum 65.9%, maximum 66.0% over five seeds, the same with and without scratchpad ECC. On a random memory of each seed, 69.5% to 71.5% (previous revision) | at least 65% on every seed | `make test-top-long` (`perf_deformable_misses`) |
| Sampler accuracy at the top level, values leaving the interpolator in deformable layers | 100.0000% of 4,918,512 channel samples within 1 LSB of double precision, none beyond 2 LSB, largest error 0.549 LSB | 99% within 1 LSB, none beyond 2 | `make test-sampler` |
| Sampler accuracy of each of the ten seeds of the two deformable target layers | 100.0000% within 1 LSB on every seed, none beyond 2 LSB, largest error 0.552 LSB | 99% within 1 LSB, none beyond 2, on every seed | `make test-top-long` |
| Random regression | Seeds 1, 2, 5 and 10 in CI, and the 40 long seeds 1000 to 1039, whose rings draw attention, ROI and codebook layers beside the other modes, with injected AXI errors and aborts, single-bit scratchpad upsets in every ring and a double-bit upset in the first weight word of some (15 of the long seeds). Every seed passes on the current revision (the long seeds as four pieces of ten seeds of the test's binary) | every seed passes | `make test`, `make test-top-long` (`random_rings_long`) |
| MAC utilization, 3 x 3 convolution 64 to 64 channels on 64 x 32, memory latency 200 | 98.0% | | `make test-top-long` (`perf_conv`) |
| The same layer with INT4 weights | 96.0% of 1,024 MACs per cycle, 32 input channels per step | | `make test-top-long` (`perf_int4`) |
| MAC utilization, matrix multiply 128 x 512 x 128, memory latency 200 | 60.6%, the sample queue empty in 10,602 of 27,042 cycles while input slices load | | `make test-top-long` (`perf_matmul`) |
| Six fenced 1 x 1 and matrix-multiply layers on 8 to 32 pixels | 1,704 cycles per layer, 24.5% utilization, the same with and without scratchpad ECC (1,660 and 25.1% were reported for an earlier revision) | | `make test-top-long` (`perf_head_chain`) |
| Point samples per cycle of attention sampling, encoder layer of levels 32 x 32, 16 x 16, 8 x 8 and 4 x 4, 8 heads of 32 channels, 4 points per level, 1,360 queries at their pixel centres, offsets within 4 level pixels, softmax weights, all levels resident, memory latency 200 | 95.4% on each of five seeds (94.6% before the group-change fix). Lowest seed: `PERF_CYCLES` 364,951, `PERF_MAC` 21,760, stalls empty 16,791, miss 0, weight 0, hazard 0. Reads in flight 3.51 on average. At each channel-group change 540 to 576 array cycles without a step (864 before) | at least 80% on every seed | `make test-top-long` (`perf_attention`) |
| The same layer in bands with windows smaller than the levels, about 32% of points outside their window | 18.7% to 18.8% over five seeds, `PERF_STALL_MISS` 708,633 of 918,861 cycles on the lowest seed, 15.0 of 16 read IDs in use on average (a known weakness) | | `make test-top-long` (`perf_attention_misses`) |
| Accuracy of attention sampling, reduced values against double-precision grid sampling at the specified positions | 100% within 1 LSB, none beyond 2 LSB, largest error 0.65 LSB, on every seed of the encoder layer and of the layer with misses, and on the attention tests of `make test-sampler` | 99% within 1 LSB, none beyond 2, on every seed | `make test-top-long`, `make test-sampler` |
| ROI alignment, text-line layer: 160 x 96 map of 64 channels, 48 ROIs of 8 x 32 bins, s = 2, tile_h 4, boxes 24 to 64 pixels long and 6 to 10 high within 20 degrees, w_r half the box length, windows the box's bounding rectangle widened by one pixel, memory latency 200 | Cycles from the first descriptor fetch to the interrupt are 1.092 to 1.146 times the sum over (ROI, group) pairs of max(point steps, AXI read beats), median 1.117, over five seeds. Highest-ratio seed: `PERF_CYCLES` 221,413 (bound 193,252), `PERF_MAC` 49,152, stalls empty 61,750, miss 0, weight 111, hazard 0, reads in flight 9.68 on average, 12 at the peak. Idle array cycles 409 to 683 on average at an ROI change and 102 to 185 at a channel-group change of a window loaded group by group (0 where one load brings every group) | at most 1.25 on every seed | `make test-top-long` (`perf_roi_align`) |
| Accuracy of ROI alignment, bins against a double-precision model of rotated RoIAlign at the specified positions | 100.0000% of the 786,432 bin values of every seed of the text-line layer within 1 LSB, none beyond 2 LSB, largest error 0.67 LSB; 100% on the layer with misses, empty windows and every border case of `make test-sampler` (largest 0.61 LSB). At the unrounded record positions, 99.94% to 99.99% within 1 LSB, with up to 403 values beyond 2 LSB (a known weakness) | 99% within 1 LSB, none beyond 2, on every seed | `make test-top-long`, `make test-sampler` |
| Standard-cell and macro area | 57,468 µm² of standard cells (418,698 cells), 96,286 µm² of SRAM and register-file macros (128 macros), on revision fcb7156, whose RTL is the current one. Two clients add 302.5 µm² of standard cells and no macro: `u_cmd_proc` +206.9 and `u_host_if` +80.3 against 148c380, and the glue of `kb_top` +15.3 against 3400392, whose RTL differs from the current one only in the files of two clients (`syn/README.rst`). Scratchpad ECC, with the registered activation read, adds 1,141 µm² of standard cells and 6,880 µm² of macros to the block before it (revision 3400392) | two clients at most 1,500 µm² of standard cells and no macro; ECC at most 2,000 µm² and 7,000 µm² of macros | `make synth` |
| Share of address generator, gather buffer and interpolator in the standard-cell area | 12.6% of 57,468 µm² | at most 15%, and `make synth` fails above it | `make synth` |
| Worst setup slack at 2.5 ns, slow corner | +26.8 ps with an ideal clock and +183 ps by the synthesis layout estimate, on revision fcb7156, at the interpolator's `lower_q2`, whose RTL did not change (+76.2 ps at the same endpoint on revision 404b989); `u_cmd_proc` has 138.5 ps to spare. On revision 0ae1b99, before the scheduler's window-first rule, the same target gave +24.4 ps on a path from the APB address through the arbiter's abort and ring-reset pulses to the walker's start. The first revision of two clients missed by 58.8 ps at the ROI record fetch's address, which was mended in the RTL (`syn/README.rst`) | 0 or more | `make synth` |
| Layout, unit by unit | `kb_cmd_proc` and `kb_host_if`, which two clients changed, routed with every net routed, no router violation and no negative slack (setup 569.4 and 515.0 ps at WC, hold 9.5 and 10.7 ps at BC), `kb_cmd_proc` on revision fcb7156 and `kb_host_if` on 0ae1b99, whose RTL of that unit is the current one, and their routed netlists were proved equal to their RTL. `kb_act_spad`, `kb_wgt_spad`, `kb_gather` and `kb_tile_seq`, which the registered activation read changed, passed the same checks at revisions 5d0c43a and 3400392, whose RTL of those units equals the current one (setup 353.7, 359.1, 558.1 and 542.1 ps at WC, hold 18.8, 24.5, 10.1 and 14.1 ps at BC). The other six units keep their clean results of the previous revisions (`syn/README.rst`). The smallest hold margin is 0.6 ps (`kb_accum`, BC) | every unit clean | `make pnr-<unit>`, `make eq-<unit>` |
| Synthesized netlist | `conv_smoke`, `deform_corner_cases`, `attn_edge_points`, `roi_borders`, `cb_padding`, `ecc_inject_act` and `preempt_conv_int8` (a layer of client 0 cut four times by client 1 and resumed) pass on the `kb_top` netlist of revision fcb7156, whose RTL is the current one, against the reference model. From unknown values, every control output, both bits of `irq_o`, `ecc_ce_o` and `ecc_ue_o` among them, is known after reset and the first APB reads of both clients' halves and `CLIENT_CTRL` return the reset values, with `STATUS.ECC_INIT` set | | `make netlist-sim`, `make netlist-xstart` |
| Line and branch coverage of the design | 99.8% of 3,892 line points and 99.6% of 2,442 branch points over the design, merged over the Verilator runs of `make test` on revision 01cafda, whose RTL is the current one and whose tests differ from the current ones only in two checks moved into shared helpers. Every unit is above 98%. The decoder, the fetch unit, the scheduler and its scoreboard are at 100% of lines and branches, and so are the files of two clients `kb_cmd_client.sv`, `kb_host_client.sv`, `kb_host_if.sv`, `kb_cmd_walker.sv`, `kb_cmd_walk_emit.sv`, `kb_cmd_roi.sv` and `kb_cmd_roi_fetch.sv` are at 100% of lines and branches, and the command files miss five branches, each listed with its reason in the test plan. Eight regions are excluded, each with its reason (elaboration-only functions, unreachable defaults, a folded case) | at least 90% of each | `make coverage` |
| Cover points of the test plan | 442 bins (247 cover properties in the checkers, 195 counted by the testbench at the ports), 436 hit on revision 01cafda, every cover point of attention sampling, ROI alignment and codebook weights among them, and both bins of the command processor's mends: a load completion in a cycle of a drain (`c_load_done_in_stop`) and a descriptor withdrawn from the decoder before a handshake (`c_valid_withdrawn`). Of two clients, the checkers count every reason of a switch, a cut and a resume in every tile mode, attention and ROI, errors and aborts in a wait for idle and around a cut, a switch and a resume, and the rows of the error table. Six are listed gaps with their reasons: the full line-request queue of each row pool, uncorrectable reads of both scratchpads in one cycle, an uncorrectable read and an ROI record error during a wait for idle, and a record error at the first ROI of a resumed layer | every bin hit or listed as a gap | `make coverage` |
| Formal proofs | 145 properties of eleven jobs proved, none bounded, among them the decoder's handshake (`formal-cmd_decode`, its ready high exactly in idle with no layer held, idle left only on a handshake, the check step only after one, every input free, by induction at depth 3), the scoreboard's drain (no load completion taken while the drain stops the scheduler, and no buffer leaving FILLING then but an offset half on its last writer's `o_ready`), and the client arbiter (`formal-cmd_client`, nine properties at a ring of eight entries and a 4-bit position: one owner, no instruction of one client while the other's work is in flight, a switch clear only at idle, a context taken at a cut and used once by the resumed start, the saved position given back, a client's ring reset touching no shared state, and a high-priority client with work granted within a bound, with the walker, drain and idle signals as free inputs that finish within three cycles), each also a concurrent assertion of `kb_cmd_client_chk`. The other jobs: the FIFO and RAM wrappers and the DMA read path by property-directed reachability, the accumulator hazard rule, the gather miss engine, the scoreboard and the ROI position generator by induction (depth 3 or 4), the weight feeder by induction (depth 2) at the shipped size, and the (72, 64) encoder and decoder for every data word in one step. The DMA read path (4 of 16 IDs), the miss engine (4 of 32 slots) and the position generator (8-bit coordinates) are proved at reduced sizes | | `make formal` |
| Mutants | 63 rows, 62 killed, 1 waived. M072 and M073 were drawn from the lines that the command processor's mends changed (the decoder's ready and the scheduler's masked activation completions), and killed by `test-cmd-decode` and `test-cmd-drain`. M065 to M071 were drawn from the lines of two clients (the arbiter's walker enable and head, client 1's `ENABLE` and ring base, the walker's attention cut, the attention walk's tile step and the tile resume position), each killed by a top-level or unit test of two clients. M044 to M053 come from ROI alignment, M054 to M057 from codebook weights, and M058, M059 and M061 to M064 from scratchpad ECC. M060 left the table when its line moved into the shared ECC write path. M050, which moves the far-coordinate compare of the border rule onto its boundary, is waived as equivalent, because at the boundary both versions return the same position | every mutant killed or waived, at most two waivers | `make mutants` |
| MAC utilization, matrix multiply of 16 rows by 512 inputs to 1,024 outputs, memory latency 200 | 73.2% with 4-bit indices (`PERF_STALL_WEIGHT` 248, 187 idle array cycles per chunk from fetch to interrupt), 88.9% with 2-bit indices (`PERF_STALL_WEIGHT` 8, 64 per chunk). With INT8 weights 45.5% (`PERF_CYCLES` 36,038), bound by its 32,768 weight beats | at least 65% with 4-bit and 85% with 2-bit indices | `make test-top-long` (`perf_codebook`) |
| The deformable target layer with 4-bit main weights (fused offset convolution in INT8) | 89.6% on each of five seeds (the deformable convolution's own share 63.0%). On a random memory of each seed 88.8% to 89.5% | at least 75% on every seed | `make test-top-long` (`perf_deformable_codebook`) |
| Weight waits in layers of 16-pixel passes, INT8, INT4, 4-bit and 2-bit | `PERF_STALL_WEIGHT` counts 8 cycles at the first pass of each layer, while its first block loads, and waits at COMPUTE starts whose chunk was still loading, and no cycle at any other pass, in all four modes | no wait for a block whose chunk is loaded | `make test` (`cb_pass16`) |
| Cycles of the deformable target layer from the first descriptor fetch to the interrupt, with and without scratchpad ECC | 234,004 on each of seeds 1 to 5 on both revisions. The layer with 5% misses takes 223,250 to 223,692 on seeds 1 to 5, the same on both. With the registered activation read (revision 5d0c43a, one seed) the target layer keeps 234,004 cycles and the layer with misses takes 30 cycles more than before it on the same seed (`doc/known_issues.rst`). With two clients built, the layer run alone by client 0 takes 234,004 cycles (revision 0ae1b99, seed 1, the uninterrupted run of `perf_preempt_latency`), and 233,428 (89.8%) on the current RTL, whose scheduler serves a starting tile's window before a second weight chunk (seed 1 of `perf_deformable` at the fixed latency) | the same count with ECC and with two clients | `make test-top-long` (`perf_deformable`, `perf_deformable_misses`, `perf_preempt_latency`) |
| Performance tests with one client on the current RTL, one seed each at the fixed latency of 200 cycles, as single tests of the long set's binary | The window-first rule of the scheduler shortens every layer start and changes no figure for the worse. Cycles from the first fetch to the interrupt, before and after the rule: `perf_conv` 150,496 and 149,920 (98.4%), `perf_int4` 76,769 and 76,208, `perf_matmul` 27,040 and 26,974 (60.7%), `perf_codebook` 36,035, 22,378 and 18,430 against 35,521, 22,077 and 18,174 (INT8 46.1%, 4-bit 74.2%, 2-bit 90.2%), `perf_deformable_misses` 222,746 and 222,670 (66.2%), `perf_roi_align` 202,814 both (ratio 1.126). On revision e0f9078, whose RTL is the current one, the decoder's handshake and the scheduler's rule for load completions in a drain left every count of these tests unchanged to the cycle, and so did they for `perf_deformable` (233,428, 89.8%), `perf_deformable_codebook` (233,428, 89.8% on its first seed), `perf_attention` (95.4% on its first seed), `perf_client_switch` and `perf_preempt_latency`. `perf_attention_misses`, `perf_head_chain`, the other seeds and the random-memory runs were not run again | every target of the rows above | `make test-top-long` (single tests) |
| Preemption latency: the deformable target layer (64 to 64 channels with mask, offsets within 4 pixels, memory latency 200) run by client 0 at normal priority, client 1 at high priority ringing at nine points, (2k + 1) / 18 of the layer | From the APB write of client 1's `RING_TAIL` to its first descriptor fetch request, worst 21,823 and mean 15,973 cycles on the current RTL (22,303 and 16,261 before the scheduler's window-first rule). The doorbell at 17/18 falls in the last tile, which is not cut | at most 32,000 cycles | `make test-top-long` (`perf_preempt_latency`) |
| Resume cost of a preempted layer, the same runs | 3,503 to 4,177 cycles per preemption over the eight cut runs, mean 3,746, on the current RTL (the layer's cycles, less the time from client 1's first fetch to client 0's next fetch, less its 233,428 uninterrupted cycles). The first design lost 4,079 to 4,753 (mean 4,322), and the scheduler's window-first rule took 576 cycles off every resume. Missed by the two cuts that resume an interior tile, a known issue | at most 4,000 cycles | `make test-top-long` (`perf_preempt_latency`) |
| Cost of a switch between clients of equal priority | 991 cycles per switch over seven switches of two rings of small layers that alternate (`perf_client_switch`). In `client_alternate` (three layers each, memory latency 200) 2,428 cycles per switch on the current RTL | | `make test-top-long` (`perf_client_switch`), `make test` (`client_alternate`) |
| Scratchpad ECC at the top level | Single-bit upsets in data and check bits of loaded words of both scratchpads in every mode (convolution with kernels 1 to 7, strides and dilations, depthwise 3 x 3 and 5 x 5, deformable with fused and memory offsets, matrix multiply, INT4, 4-bit and 2-bit codebooks, attention, ROI): outputs bit-exact, sticky bits and locations exact, counts within their bounds. Double-bit upsets in either scratchpad halt with code 0x23 or 0x24, index and location, with no byte of the tile written, and the ring completes after `ERR_CLR` | every case of the test plan passes | `make test` |
| Second simulator, every top-level test of group `ci` | 163 passed, 0 failed, on the revision before two clients. On the current work, the 80 tests listed for it run in `make test`, `ecc_ue_load_done` and `abort_load_done` passed on it in runs of their own, `client_switch_prefetched`, `client_abort_completing_load` and `client_abort_in_switch_wait` were not run on it, and the 19 directed and 17 concurrency tests of two clients passed on it in runs of their own (of the 20 error, abort, reset and random tests of two clients, only the 6 listed ones ran on it); `make test-top-alt-full` was not run as a whole on the current work | | `make test-top-alt-full`, `make test-top-alt` |
| Protocol models | no error in 177,717, 90,293 and 469,170 states, run on a revision whose gather and scoreboard protocols are those of the current one | | `make model` |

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

`make ci` runs `make lint` (Verilator -Wall and slang on the shipped build), `make test`, `make elab` (synthesis lint of the whole design for latches, loops and driver faults), `make coverage` (line, branch and cover-point coverage from the counts that `make test` left), `make formal` (the proofs of the test plan) and `make mutants`, and prints the wall and CPU time of each stage. `make test` runs the unit tests on Verilator and on the second simulator, every top-level test of group `ci` on Verilator, and on the second simulator the top-level tests listed in `dv/tests/alt_tests.txt`, which hold at least one test of every layer mode, weight format, error class, abort and reset case (the test plan lists them). All of them run with assertions on, the Verilator runs with line and cover-property counters, and `make test` ends in one `N passed, N failed` line. Outside CI, `make test-top-alt-full` runs every top-level test of group `ci` on the second simulator before a feature is closed, `make test-top-long` runs the performance tests and the long random regression, `make model` runs the protocol models, `make synth` synthesizes the design, `make pnr` and `make eq` lay out and prove the units, and `make netlist-sim` and `make netlist-xstart` simulate the synthesized netlist. The tools behind each step are listed in `tools/README.rst`.

`make test` builds the top-level Verilator model (`top-model`) once, before any test starts, and `test-top`, `test-sampler` (the group `sampler`, whose blended samples are checked against double precision) and the mutant runs of top-level tests all run its binary, so each top-level test runs once on Verilator. Its C++ is compiled at -O1, which simulates as fast as -O2 and compiles several times faster, and each generated file is compiled on its own, so that a mutant recompiles only the files that it changes. Unit testbenches are compiled at -O0, because their builds take far longer than their runs. Every top-level test runs in a process of its own, `NPROC` of them at a time on each simulator, and `NPROC` is the core count that `nproc` reports, which follows the CPU affinity of the run. `make mutants` takes the baseline of each named test from the logs of `make test` and runs each mutant against its one test, on a copy that starts from the objects of `make test`. `mk/README.rst` describes the build rules.

A run of `.ci/run` must end within 120 minutes on a machine that may have only two cores, and it is kept within 100 minutes. The table gives the stages of two runs on clean clones of revision 01cafda, whose RTL is the current one and whose tests differ from the current ones only in two checks moved into shared helpers, as root with `CI=true` and an empty home folder, on the project's eight-core machine. The two-core run was restricted with `taskset` to two cores and the six-core run to the other six, and both ran at the same time. In the first 18 minutes of `make test` other work also ran on the machine (load average up to 25). Both runs passed every stage with 1,245 tests, 145 proved properties and 62 killed and 1 waived of 63 mutants. CPU time is the user and system time of every process of a stage, from the two-core run. The first two columns are the two-core runs of the revision before two clients and of revision 404b989, the first with two clients.

| Stage | Before two clients, two cores | 404b989, two cores | Two cores | Six cores | CPU, two-core run |
|---|---|---|---|---|---|
| Installation (`.ci/run` before `make ci`) | 0.2 | 0.6 | 0.2 | 0.2 | |
| `make lint` | 0.2 | 0.3 | 0.2 | 0.2 | 0.2 |
| `make test` | 22.3 | 33.7 | 38.8 | 17.0 | 63.6 |
| `make elab` | under 0.1 | under 0.1 | under 0.1 | under 0.1 | under 0.1 |
| `make coverage` | under 0.1 | 0.1 | 0.1 | 0.1 | 0.1 |
| `make formal` | 2.7 | 4.4 | 3.6 | 2.7 | 5.0 |
| `make mutants` | 20.4 | 32.4 | 23.4 | 8.5 | 45.7 |
| Total, `.ci/run`, minutes | 45.9 | 71.3 | 66.4 | 28.7 | 114.6 |

`make test` runs each top-level test once on Verilator and only the listed ones on the second simulator (80 of the tests of group `ci`), and builds the unit testbenches at -O0, and `make mutants` does not run the named tests again before the mutants. The test plan gives the CPU time of each part. On a fresh machine the installation also fetches the Debian and Python packages, which the runs above found in place.
