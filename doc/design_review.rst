Design review record
====================

The architecture was reviewed before design work by working concrete cases through it: operations that meet on one buffer, full queues, errors and resets in mid-operation, and the performance budgets. Each row gives a case that failed on the architecture as first drawn, its severity, the change made, and the test or run that covers it. Top-level tests are run by ``make test-top``, unit tests by their own targets. Rows 14 to 18 come from the review of the changes that wired in the deformable path and moved the accumulator read, rows 19 to 24 from the review of the sampler timing change, none of whose cases was an RTL fault, rows 25 to 29 from the review of attention sampling, rows 30 to 33 from the review of ROI alignment, rows 34 to 37 from the review of codebook weights, rows 38 to 42 from the review of scratchpad ECC, and rows 43 to 46 from the review of two clients with layer-level preemption.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 1
     - The target layer's 36 weight blocks per output-channel group need two chunks, both accumulating into C0. With plain FREE/READY tokens the second chunk either finds C0 READY and the POST stores a partial sum, or the tile deadlocks. Several offset-mode POSTs filling O and several chunks reading one A buffer fail the same way.
     - high
     - Every instruction carries a role for each buffer: first writer, writer, last writer, reader or last reader. Only the first writer needs FREE, only the last writer sets READY, only the last reader frees.
     - ``conv_two_chunks`` (36 blocks in two chunks), the scoreboard checker ``kb_cmd_sched_chk``, ``make model`` (``scoreboard.m``), ``deform_groups`` with 2 and 4 offset groups
   * - 2
     - A deformable tile whose first sample misses: the walker runs far ahead and would load blocks 1 and 2 into the shadow registers before pass 1 reaches the array, so pass 1 multiplies with block 2's weights.
     - high
     - The weight feeder follows the array: a block is loaded only after the swap credit of the previous one, and the next pass's start step leaves the queue only when its block is in the shadow registers.
     - The sequencer checker ``kb_tile_seq_chk`` compares every copied block with the pass's own block in every top-level test, ``deform_first_sample_miss``
   * - 3
     - A 63-pixel tile with a miss at pixel 62: the idle cycle that the walker inserts between passes is absorbed by the sample queue, pixels 62 and 0 (both even) enter the array back to back, and the write of 62 meets the read of 0 on one single-port bank. A one-pixel pass reads a stale sum.
     - high
     - The parity rule is enforced where steps leave the queue, after which the pipeline has a fixed latency: a step with the parity of the previous cycle's step waits one cycle.
     - ``conv_edge_tiles`` (odd pass lengths, one-pixel passes), ``make test-accum``, the hazard assertions of ``kb_gather_chk``, ``kb_acc_hazard_chk`` and ``kb_accum_chk``, ``deform_memory_offsets`` (odd edge tiles under misses). The rule itself was replaced by the one of row 14
   * - 4
     - Chunks of 32 + 4 blocks in the target layer: the 4-block chunk computes in 512 cycles while the next 16 KiB chunk loads in about 1,224, and the array stalls about 1,836 cycles per tile.
     - high
     - Chunks are split evenly into ceil(n / 32) chunks of equal size (18 + 18 here), each computing in 2,304 cycles and loading in about 780.
     - ``conv_two_chunks``, the chunk-shape assertions of ``kb_cmd_walker_chk``, and ``perf_conv`` in ``make test-top-long`` (98.0% utilization on the 64-to-64-channel 3 x 3 layer, 7 cycles of weight-wait stalls in ``PERF_STALL_WEIGHT``)
   * - 5
     - An INT4 standard 3 x 3 layer passes every step through the 16-channel interpolator, so the array does 512 instead of 1,024 MACs per cycle.
     - medium
     - Integer samples without a mask take a 256-bit bypass of equal latency around the blend.
     - ``conv_int4``, ``conv_int4_extremes`` and ``matmul_int4`` check the results, and ``perf_int4`` in ``make test-top-long`` measures 32 input channels per step and 96.0% of 1,024 MACs per cycle
   * - 6
     - A deformable INT4 step with fractional position needs eight corner reads from four single-port banks in one cycle, and splitting it into two half steps of one pixel would break the parity rule.
     - medium
     - Two 16-channel samples fill a staging register in consecutive cycles and the array fires every other cycle. Deformable INT4 layers run at 512 MACs per cycle.
     - ``deform_int4``, ``deform_int4_extremes``
   * - 7
     - An AXI error on a gather line in mid-layer: the data is dropped, but the slot never completes, so the COMPUTE never ends and A0, C0 and A1 stay in use. After the error is cleared the next LOAD into A0 waits forever.
     - high
     - After the drain, an AXI error clears the engines, queues, gather slots, sample queue and scoreboard as an abort does. The head stays at the failed descriptor.
     - ``axi_error_input_load``, ``axi_error_weight_load``, ``axi_error_parameter_load``, ``axi_error_descriptor_fetch`` and ``axi_error_store``, each followed by a new ring, the abort tests, and ``deform_line_error`` (an error on a gather line)
   * - 8
     - The target layer at 5% misses with one gather pass per output-channel group needs about 20 line reads in flight against 16 IDs, and reaches only about 63.5%.
     - high
     - In the deformable phase, output-channel groups run in pairs in C0 and C1, the second group replaying the first group's samples from a one-pass replay RAM, so each line is fetched once per pair.
     - ``perf_deformable_misses`` in ``make test-top-long``: 65.8% to 66.2% utilization over five seeds (median 66.1%), 11.7 reads in flight on average on the lowest seed and 16 at the peak
   * - 9
     - Kernel 7 with dilation 4 on a 16 x 8 tile needs a 40 x 32 window, so at most three channel groups fit a buffer, and layers with 112 or more input channels could not run.
     - high
     - Input channels are split into slices of as many groups as fit, ping-ponged between A0 and A1 and accumulated into one C buffer.
     - ``conv_k7_d4_slices``, ``matmul_k2048``
   * - 10
     - MAC stage 2 with an adder tree, its own carry-propagate add and then the accumulate needs about 2.45 ns of the 2.5 ns cycle before wiring.
     - medium
     - Stage 1 ends in carry-save form, and stage 2 merges it with the old sum in one 3:2 row and one 32-bit add.
     - ``make synth``. The timing report of the whole design still shows negative slack (see the known issues)
   * - 11
     - With offsets from memory, the offset LOAD of tile t + 1 waits in a single LOAD queue until tile t's deformable phase ends and blocks tile t + 1's weight loads.
     - medium
     - LOAD queues are split by destination class, and the offset load is emitted after the tile's first weight-chunk load.
     - ``deform_memory_offsets``, ``perf_deformable_misses`` (80 cycles of weight-wait stalls in a layer of 222,753 cycles)
   * - 12
     - A nonzero input zero point in a deformable layer: software folds the zero point into the bias, but a masked or partly outside sample scales it, so no bias corrects it (zero point -128, mask 0.5, real value 100 gives 114 instead of 50).
     - high
     - A deformable layer's input must have zero point 0, and a deformable descriptor with a nonzero pad value is rejected (ErrDeformPad).
     - ``decode_errors`` (case "deformable pad value")
   * - 13
     - A deformable layer on an interleaved 64-channel input (pixel stride 64): a window miss fetches a 32-byte line taken to be two adjacent pixels of one group, but its second half is the next group of the same pixel.
     - high
     - A deformable input must have a 16-byte pixel stride and 16-byte aligned base, row and group strides, and other descriptors are rejected (ErrDeformLayout).
     - ``decode_errors`` (cases "deformable pixel stride" and "deformable in_base")
   * - 14
     - The whole design in synthesis: the accumulator macro's read data passes the bank mux, the first-pass mux, the 3:2 row and the 32-bit add into the write data of four macros, all within MAC stage 2, and misses 2.5 ns by 552 ps with an ideal clock.
     - high
     - The read is issued when the step enters the array's input register and the old sum is registered at the end of stage 1, so stage 2 starts from registers. The write follows the read by two cycles. Banks are chosen by pixel bit 1, so consecutive pixels run at one step per cycle, and by bit 0 in deformable INT4 layers, whose steps arrive every other cycle. At the queue output a step waits while the step two cycles ahead uses its bank or a step one or two cycles ahead names its pixel.
     - ``make test-accum`` (passes of 1, 2, 3, 4, 5, 16 and 63 pixels, back-to-back passes, wrap, post-processor reads of the other buffer), the bank and pending-write assertions of ``kb_accum_chk``, ``make synth`` (the accumulator's path meets 2.5 ns)
   * - 15
     - A deformable layer with two offset groups: offset channels 27 to 31 (group 1's first taps) belong to output-channel group 0 and the rest of group 1 to group 1, so two POSTs would write parts of one 16-byte word of the offset buffer, and the ASAP7 single-port macros have no write mask. A sample also needs its tap's offsets and its mask, which lie in different words of the record, in one cycle.
     - high
     - Records take 64 bytes, the fourth word a copy of the third, in two memories split by word parity, so every sample reads one word from each. Each memory has 32-bit lanes. An offset-mode POST drains both accumulator buffers when there are two or four offset groups, so only one word per pixel is shared between POSTs, split on a 4-byte boundary.
     - ``deform_groups`` and ``deform_fused_offsets`` with 2 and 4 offset groups, ``make test-agen``, ``make test-vpu``
   * - 16
     - The target layer in pairs: each output-channel group has 36 blocks, split into two chunks of 18, and a pair's chunk holds both groups' blocks, 36 blocks or 18 KiB, in a 16 KiB weight bank.
     - high
     - A pair's chunk holds at most 16 blocks of each group. The blocks of one group are split evenly into ceil(n / 16) chunks, three chunks of 12 + 12 blocks in the target layer, each computing in 3,072 cycles.
     - ``deform_groups``, ``perf_deformable`` in ``make test-top-long``, the chunk assertion of ``kb_tile_seq_chk``
   * - 17
     - An offset-mode POST over both accumulator buffers with two offset groups: channel 31 (record 1, bytes 8 and 9) comes from buffer C0 and channel 32 (bytes 10 and 11) from C1, so both fall into one 4-byte lane. If the drain took one buffer or one channel group after the other, the second write would overwrite the first's bytes.
     - medium
     - An offset-mode POST drains pixel by pixel, every channel group of both buffers for one pixel, assembles the pixel's records and writes each word once.
     - ``make test-vpu`` (offset mode with 1, 2 and 4 groups, byte by byte), ``deform_fused_offsets``, ``offset_output``
   * - 18
     - Bank selection by pixel bit 0 applied to a whole deformable INT4 layer would also slow its fused offset convolution, which runs at one step per cycle, to two steps in three cycles, and a drain that read such a buffer with the bit-1 map would return the wrong pixels.
     - medium
     - ``acc_map_low`` is set per step, only in the deformable phase. The accumulator keeps the map of each buffer from its first write and uses it for the post-processor's reads.
     - ``make test-accum-map-low``, ``deform_int4``
   * - 19
     - The feeder was said to report ready "while its last two rows are still being read". With the copy taken at the clock edge that loads the output register, a pass start popped in the cycle that reads row 14 would copy row 15 of the old block (a 15-pixel matrix-multiply tile), and ready cleared from a registered claim would let a second one-pixel pass start claim the same block.
     - medium
     - None in the RTL. The copy is at the end of cycle P + 3, one edge later, so a pop in the cycle that reads row 14 copies one edge after row 15 is written, and the pop itself clears ready at the next edge. The weight feeder paragraph of the microarchitecture states both and the 16-cycle spacing of pass starts.
     - ``kb_tile_seq_chk`` in every top-level test: 16 rows written before every copy, ready low after every claim, one claim per load, and the copied block compared with the pass's own. Cover ``c_claim_before_last_write`` (claims in the cycle of a row read). ``make test-seq``, ``make test-top``
   * - 20
     - The output-register forward of a replay word (live step popped in P - 1) and the same-pixel hazard check one cycle back cannot be reached, because pass starts are at least 16 cycles apart, and "only one- and two-pixel passes meet these cases" is wrong for INT8 one-pixel passes. The far register is reached only by a one-pixel INT4 pass and by a two-pixel INT8 pass whose pixel 1 leaves late.
     - medium
     - None in the RTL. The select stays and is reached by the interpolator's unit testbench, which keeps its branches covered. The sampler timing section names the two far-register cases and the spacing. New covers ``c_replay_forward_far`` in ``kb_interp_chk`` and ``c_pixel_wait_one_back`` in ``kb_acc_hazard_chk``, and the new test ``deform_short_passes`` with one-pixel INT4 and two-pixel INT8 passes.
     - ``deform_short_passes`` reaches ``c_replay_forward_far`` (5 times). In ``make test-top``, ``c_replay_forward`` and ``c_pixel_wait_one_back`` are not hit, and ``make test-interp`` and ``make test-accum`` reach them. No cover isolates the two-cycle same-pixel wait
   * - 21
     - Two line-table operations in one cycle: (a) a miss shares line X in the cycle in which X's last beat is written, and the beat's broadcast misses the new slot, so the miss would block the head. (b) The head miss releases the last reference to X while a miss in allocation shares it, and X could be refilled before the new miss pops.
     - low
     - None in the RTL. The flag at allocation is X's complete bit ORed with a match on the completing beat, and a merge and a release of one entry in one cycle cancel in its user count, so the share wins. The sampler timing section states both. New cover ``c_merge_with_last_beat`` in ``kb_gather_miss_chk``.
     - The assertion ``a_slot_line_flag`` of ``kb_gather_miss_chk`` (every slot's flag equals its line's state in every cycle) and its user-count assertions in every top-level test. ``c_merge_with_last_beat`` is hit by ``make test-gather`` (13 times) and ``make test-top`` (4 times), and ``gather.model_cases`` of ``make test-gather`` reaches a merge with a release 8 times
   * - 22
     - The drain was said to rely on the three-cycle latency without saying what it waits for. A drain that waited for an empty queue or a completed COMPUTE would hang on a two-line miss whose second row was never requested, on a line read whose data was discarded or failed, or on a pass start whose weight chunk was cut off. Whether the DMA takes an offered line request after ``cmd_all_abort`` was open.
     - low
     - None in the RTL. The drain ends after three consecutive cycles in which the DMA is idle and no handshake occurs, and the clear removes queued steps, slots, lines and the offered request. The DMA takes no line request from the cycle after ``cmd_all_abort`` rises and never presents one it took. The sampler timing section states this, and that every step needing no slot still enters and pops.
     - ``deform_abort_lines`` (abort with line reads outstanding, no AR later than two cycles after the abort write), ``deform_line_error`` (SLVERR on a gather line), ``abort_reads_outstanding``, ``reg_perf_drain``, the assertions ``a_no_alloc_in_drain`` and ``a_no_request_in_drain`` of ``kb_gather_miss_chk``, ``make test-gather`` (``gather.abort_outstanding``, ``gather.clear_after_responses``). No directed test aborts one cycle after a two-line miss or while a pass start waits for a cut-off chunk
   * - 23
     - No counter rule a reference model could check: the stall reason of a pass-start miss at the head, the cycles of stage_low steps in a deformable INT4 layer, what ``PERF_MAC`` counts for a zero odd step or a depthwise step, ``STATUS.BUSY`` during the drain, and the steps popped just before the clear.
     - medium
     - None in the RTL. The interface specification's section "Performance" already gives the counted cycles (busy, no drain), the stall priority (empty, miss, weight, hazard) and ``PERF_MAC`` as steps counted by the cycle of their pop. The microarchitecture names that section and adds that a stage_low step counts neither a stall nor a step, that every step counts one whatever its mode, and that the shortest drain outlasts the four cycles from a counted pop to the array.
     - ``reg_perf_stalls``, ``reg_perf_stalls_deformable`` and ``reg_perf_drain`` (steps and stalls against the counted cycles, counters still during a drain), ``make test-top``
   * - 24
     - The masking of a zero-weight corner was not described: the line RAM or scratchpad returns an undefined word for an out-of-image corner, and 0 x X is X in simulation. Whether the zero odd step of an INT4 layer with an odd group count is tagged ``replay_write`` was open, and stage_low was described both as a staging register and as the low half of the output register.
     - low
     - None in the RTL. The interpolator already zeroes the word with the weight in P + 1, and the walker tags every live step of a pair ``replay_write``, the zero odd step included. The text now says both and describes stage_low once, as the low half of the output register.
     - The assertions ``a_outside_corner_zero`` (weight and word zero) and ``a_replay_written`` (every replay read finds a written word) of ``kb_interp_chk`` in every top-level test, ``deform_short_passes`` (INT4, three input-channel groups, a pair), ``deform_int4``, ``deform_corner_cases``, ``make test-interp``
   * - 25
     - The encoder layer in tiles of 48 queries with one token O for the whole offset buffer: the record load of tile t + 1 waits for the last offset read of tile t, so each tile takes about 768 sampling and 460 load cycles (62.5%). With the buffer's two memories split by word parity a DMA write also steals a sampling cycle, and records stored query by query need 48 separate reads a tile.
     - high
     - In attention sampling the offset buffer is two halves with tokens O0 and O1, alternating by tile, each half one of the buffer's two memories, so the DMA writes one while the address generator reads the other. Records are stored head by head, contiguous over the queries, so a tile's records load in one run, and the address generator streams a record at most one word per cycle.
     - ``perf_attention`` in ``make test-top-long``: 94.6% to 94.7% of one point sample per cycle over five seeds at a latency of 200 (target 80%). No step is lost to a record load inside a channel group, and the only stretches without a step, about 860 cycles each, come at the start of a channel group. The lowest seed has 19,881 cycles in ``PERF_STALL_EMPTY``, none in the other stall counters, ``PERF_READS_PEAK`` 12 and 3.40 reads in flight on average. The offset buffer's bound checker asserts that the DMA and the address generator never use one half in one cycle
   * - 26
     - A point at an integer position (a zero offset on its own level) meets the exact pass-through of samples with zero fractions and no mask: it adds v instead of v x a / 256 (127 instead of about 8 for a = 16) and bypasses the reducer. A point wholly outside its level turned into a pad step would emit the pad word.
     - high
     - Every point of an attention layer takes the blend with its corner weights scaled by a. There is no pass-through and no pad step, and a point wholly outside its level adds 0.
     - ``attention_shapes`` (zero offsets on every level, a point exactly on a pixel and a last point wholly outside its level, in layers of every L, P and D), ``attn_integer_positions``, ``attn_edge_points``, and the sampler monitor on every reduced value in every top-level test
   * - 27
     - A value map stored interleaved (pixel stride C = 256, group stride 16): a line read at x0 = 5 holds groups g and g + 1 of pixel 5, which are blended as pixels 5 and 6, and a window load becomes 1,360 single-beat reads.
     - medium
     - Levels are channel-group planar, with pixel stride 16 and base, row stride and group stride multiples of 16. ``ErrAttnLayout`` refuses any other level.
     - ``attention_decode_errors`` (a misaligned base, row stride and group stride, a zero width and height, and each reserved field of a used level entry), ``attention_axi_error_miss_line``, ``attn_window_misses`` and ``perf_attention_misses`` (line reads of planar levels)
   * - 28
     - Two descriptors of one encoder layer split by bands of rows, without a fence: the second's level table, read with its descriptor while the first still samples, replaces the first's window, and a point of the first reads rows of the wrong band.
     - medium
     - The level table travels in COMPUTE order. The tile sequencer holds the table of the COMPUTE that it walks and sends each step its level's fields.
     - ``attention_bands_no_fence`` and ``attn_back_to_back`` (two band descriptors on the same value maps, each with its own window, no fence), against the model
   * - 29
     - Area: the sampler units had about 440 um2 left under their 15% share. A reducer of 16 sums of 25 bits (about 230 um2) and a level table held in the sampler (about 230 um2) exceed it before any multiply or select is added.
     - medium
     - The level table and the reference multiply sit in the tile sequencer, which already sends per-step geometry to the address generator. The reducer was synthesized alone before the rest was built.
     - ``make synth``, area by unit with the share of the address generator, gather buffer and interpolator
   * - 30
     - A legal ROI-alignment descriptor has kernel, stride, dilation and ``tile_w`` 0, because they are fields of other modes. The opcode-range rule stops at 4, and the kernel, stride, dilation and tile-shape rules exempt only attention sampling, so every ROI layer would be refused.
     - medium
     - Every existing rule is read again for opcode 5: the opcode range ends at 5, the kernel, stride, dilation and tile-fit rules exempt ROI alignment, and the tile-shape rule checks ``tile_h`` x ``out_w`` for it. The decode checker's list of codes follows.
     - ``roi_decode_errors`` (a legal layer and layers at the limits run after the faulty cases), ``roi_model_rules`` (one case per field against the model's validity function)
   * - 31
     - A text-line tile with w_r = 20 of ``out_w`` = 32: the gather and interpolator checkers require every query of a COMPUTE to have the point count of its first query. The first bin past w_r is one step, not four, so the assertions fire on every tile of the throughput layer.
     - medium
     - Every step carries an ROI tag and the point count of its bin (s^2 up to w_r, 1 past it), and every checker that counts points per query takes the count from the step.
     - ``perf_roi_align`` and ``roi_accuracy`` with assertions on and w_r below ``out_w``, ``roi_widths`` (w_r of 0, 1, 3, ``out_w`` - 1 and ``out_w`` in one layer)
   * - 32
     - A 40 x 8 box at 10 degrees loaded group by group (736 steps and 763 beats a pair): pair k + 1 loads into the buffer of pair k - 1, so its load starts only when pair k - 1 has finished sampling, and about 216 cycles are idle at every second pair change (858 cycles a pair against a bound of 763).
     - medium
     - When the windows of all channel groups of an ROI fit one activation buffer, one LOAD brings them all, each group at its own scratchpad base, and the ROIs alternate between A0 and A1, so the memory latency is paid once per ROI. Larger windows still load group by group.
     - ``perf_roi_align`` on five seeds, with the idle cycles at each ROI and pair change reported, ``roi_channels`` (both kinds of load in one layer)
   * - 33
     - A record with P0 = (-16,300, 40) on a 160 x 96 map and an empty window: the position in 1/64 pixel, -1,043,200, wraps in the sampler's 20-bit position field to x = 84, and the bin averages map data where the specification gives zero.
     - medium
     - After the border rule, the tile sequencer replaces any coordinate more than two pixels outside the map by one that is exactly two pixels outside, where every corner is outside the map.
     - ``roi_outside`` (this record, and ROIs far outside on every side with steps of the largest magnitude), ``roi_borders``
   * - 34
     - The 16 x 512 x 1,024 matrix multiply with 4-bit indices: with two W buffers a chunk's load starts only when the chunk two before it has been fed to the array, and its 200 cycles of latency and 512 beats cannot fit into the chunk's 512 cycles of compute. A chunk takes about 700 cycles and the layer about 69%, so the 80% first planned for 4-bit indices is out of reach.
     - high
     - Two W tokens are kept, for area and an unchanged scoreboard. The 4-bit target is 65%, and the interface specification's section "Performance" states the bound. The 2-bit target stays at 85%, where the array is the bound. Half-bank tokens are named as the way past the 4-bit bound.
     - ``perf_codebook`` in ``make test-top-long``, reporting the utilization of the INT8, 4-bit and 2-bit layers and their weight-stall cycles
   * - 35
     - A deformable layer with 4-bit main weights, or a codebook layer followed without a fence by a layer with another codebook or with plain or INT4 weights: the feeder pops its queue entry at the last bank read of a COMPUTE, but rows 14 and 15 of that word (rows 12 to 15 with 2-bit indices) are expanded after it, with the codebook or width of the next COMPUTE.
     - high
     - The width travels with each read into the lookup stage, and each COMPUTE's codebook waits in a slot of its own (two slots, one per queue entry) that is released only when the COMPUTE's last row has been written, so no row takes its fields from the head of the queue. The slot costs fewer flops than carrying the codebook with every read.
     - ``cb_deform`` and ``cb_back_to_back`` (back-to-back layers with different codebooks, plain and INT4 weights, no fence) against the model, and the feeder assertion of ``kb_tile_seq_chk`` that checks every row written into the shadow registers against the codebook and width of its own COMPUTE
   * - 36
     - Any layer of 16-pixel passes: the register after the bank read makes row 15 land on the copy's clock edge, so every pass waits a cycle (about 1,024 cycles in the target matrix multiply, which takes the 2-bit figure down to about 85.5%), and plain layers wait too where their rows share the register.
     - medium
     - The first read of a block issues one cycle earlier, in the cycle after the claiming pop at the earliest, in every mode, since the rows of every mode pass the register. Ready still rises 16 cycles after the claiming pop, and the copy-latency assertion follows the new timing.
     - ``cb_pass16`` (no cycle in ``PERF_STALL_WEIGHT`` in INT8, INT4, 4-bit and 2-bit layers of 16-pixel passes), and the feeder's copy-latency assertion in ``kb_tile_seq_chk``
   * - 37
     - The shipped validity tests expect ``ErrReserved`` for a convolution with word 31 = 0x80000000, an ROI layer with word 30 nonzero, an attention layer with word 31 = 1 and a convolution with bit 24 of ``ctrl`` set. New codes for these bits, or a field at bits 25:24, would change their results.
     - medium
     - The field is placed at bits 26:25. Bit 24, bits 31:8 of word 31 and every bit of words 30 and 31 in a plain layer stay reserved and give ``ErrReserved`` in its place. New codes, right after it, cover only field value 3, a codebook with INT4 weights, a codebook in attention sampling or ROI alignment, and a codebook base that is not a multiple of 16.
     - The shipped validity tests, unchanged, and ``cb_validity`` (each new code)
   * - 38
     - Every performance test starts a fresh block, rings the doorbell a few tens of cycles after reset and measures from the first descriptor fetch. If the fetch went ahead and only the layer's start waited for the 1,024-cycle scratchpad initialization, the measured window would grow by about 1,000 cycles, and the 2-bit matrix multiply of ``perf_codebook`` would fall from 88.9% to about 84.3%, below its 85% target.
     - high
     - No descriptor is fetched while ``STATUS.ECC_INIT`` is set, and a doorbell during the initialization is accepted and held. The measured window therefore opens after the initialization.
     - Every test of ``make test-top-long`` at its target with its cycle count unchanged, ``ecc_init_doorbell`` (a doorbell during initialization, the first fetch after ``ECC_INIT`` clears, both scratchpads read as zero), ``ecc_reset_during_init``
   * - 39
     - The safety start-up test arms an injection right after reset. An initialization write, which goes to every bank at once, takes it, the test layer's loads overwrite that word, no error is seen, and software concludes that the decoders are broken.
     - medium
     - Only DMA writes take an injection, so an injection armed during initialization waits for the first load. The interface specification gives the outcome of an arm written in the cycle of a DMA write: that write takes only an injection already pending, and the first DMA write in a later cycle takes the new one.
     - ``ecc_inject_during_init``, ``ecc_inject_dma_cycle``, ``ecc_inject_act`` and ``ecc_inject_wgt`` (one and two bits), ``ecc_inject_abort``
   * - 40
     - One flipped bit in a weight word of a depthwise layer. The feeder reads the word in 16 row slots a pass, codebook layers in 8 or 4, replay passes not at all, and hits keep reading during a drain, so the number of corrected reads follows the read schedule and a model written from the specification cannot predict it.
     - medium
     - The sticky corrected-error bit of each scratchpad is exact. The count of corrected codeword reads is specified as timing-dependent, like the performance counters, and is checked against bounds: zero without an upset, at least one when a corrupted word is read. With one corrupted word the location is exact.
     - ``ecc_single_conv``, ``ecc_single_depthwise``, ``ecc_single_deform``, ``ecc_single_matmul``, ``ecc_single_int4``, ``ecc_single_codebook``, ``ecc_single_attention`` and ``ecc_single_roi`` (single-bit upsets in data and check bits of both scratchpads, outputs exact against the model, sticky bits and locations exact, counts within their bounds)
   * - 41
     - An abort or AXI error in mid-tile. Hits keep reading the scratchpad until the clear, and an uncorrectable word read in the last cycle of the drain is flagged after ``INT_STATUS.ABORTED`` is set. It starts a second drain and halts the idle block at random.
     - medium
     - Every scratchpad read carries the command processor's drain signal from the cycle of its issue. A read issued during a drain is checked and reported in the ECC registers and on the fault outputs, but never records an error code, starts a drain or halts the block. The concurrency table of the interface specification states the rule.
     - ``ecc_drain_reads`` (an abort and an AXI error whose drains read words with double-bit errors, each followed by a new ring that runs), ``ecc_drain_reads_wgt`` (the same with weight words), ``ecc_ue_axi_same_cycle``
   * - 42
     - An upset in the sample queue, which holds the bank addresses of each hit for hundreds of cycles, makes the hit read another, correctly encoded word. The result is a silent wrong value that the scratchpad ECC cannot see, and the first list of unprotected memories left the queue out.
     - medium
     - The interface specification lists every memory without a code, RAM or flops, the sample queue among them, with its bits, the effect of an upset and the life of its data. Protecting them is not part of the scratchpad ECC.
     - A check run with ``make synth`` that compares the specification's list with the RAM-wrapper instances of the synthesis report
   * - 43
     - Client 0 clears ``ENABLE`` during tile 3 of a layer, so that the block stops after it as single-client software expects, and client 1, of high priority, rings at tile 5, so the layer is cut. If a client without ``ENABLE`` had no work, the layer would never resume: ``RING_HEAD`` and ``DONE`` would never come, ``BUSY`` would stay set and every ring write of client 0 would be refused.
     - high
     - A client has work when it is neither halted nor aborting and either holds a context or is enabled with a ring that holds a descriptor. ``ENABLE`` only stops new descriptors, so a started layer, cut or not, completes, and a client with a context resumes while disabled.
     - ``preempt_enable_cleared`` (``ENABLE`` cleared during a layer that is then cut; the layer resumes, completes once and raises ``DONE``)
   * - 44
     - Client 0 runs layer N with layer N + 1, a codebook layer, in decode and its codebook read outstanding, and client 1, idle, writes ``RING_BASE_LO``. If the accepted write reset the shared ring state, it would clear fetch, decode and the scheduler's head, and N + 1 would be lost and counted done.
     - high
     - A client's ring write resets only that client's head, tail and fetch index. A context keeps a client busy, so the write is refused while a cut layer is held. The shared fetch, decode and in-flight state is reset only by the switch clear and by drains.
     - ``client_ring_write_idle`` (ring writes of the idle client while the other runs with prefetched descriptors and codebook, level-table and ROI record reads outstanding, both rings bit-exact)
   * - 45
     - A cut between ROI 6 and ROI 7: ROI 7's window load was emitted before ROI 6's COMPUTEs, completes during the wait for idle and is freed by the switch clear. If the resume started at ROI 7 with no window load of its own (only ROI 0 gets one), its COMPUTE would wait forever, and so would every later switch. An attention layer resumed at group 3, tile 5 fails the same way, and level-table and codebook entries are sent only at a layer start.
     - high
     - A resume is a layer start from the saved position: the descriptor is fetched and checked again, the level-table and codebook entries are sent again, the saved unit's own windows (and the ROI records from the saved ROI on) are loaded, and the walk goes on with fresh tokens. Loads emitted ahead for the next unit complete during the wait and the clear discards their data.
     - ``preempt_attention`` (cuts at a channel-group change and within a group), ``preempt_roi``, ``preempt_codebook``, ``preempt_deform_fused``, each resumed and bit-exact against the model
   * - 46
     - The error target asked for every row of the two-client error table with the other client's ring completing unaffected, and that table has a reset row. A reset clears both rings and both contexts, so such a test cannot pass.
     - medium
     - Reset is tested on its own, in mid-traffic with both clients busy and one of them holding a context, with both rings started again after it.
     - ``preempt_reset_mid_traffic`` (reset with a context held, an access in the first cycle after the reset, both rings run again)

Decisions recorded with the review
----------------------------------

Utilization counts the multiply-accumulates that a layer needs on real channels, including its fused offset-prediction convolution, because that convolution runs on the same array as part of the deformable layer. Padding lanes do not count. The deformable convolution's own share is reported beside it.

The AXI side is reset together with the block, so no response to a request issued before a reset can arrive after it. The interface specification states this as an integration rule.
