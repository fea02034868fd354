Known issues
============

This list holds every failing test, missed or unmeasured target, feature not yet built and known weakness, one line each with its reason. Work may land with entries here, but a release has none of the feature or data-corruption kind.

Failing tests
-------------

No check of ``make formal`` and no test of ``make test`` is known to fail, so ``dv/known_failures.txt`` lists no test. Of the tests of ``make test-top-long``, which CI does not run, ``perf_preempt_latency`` fails, because the resume cost of a preempted layer misses its target (see below).

Features not yet built
----------------------

Every feature of the requirements is built.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Proof of the RAM macros
     - The RAM wrappers' macro form has no proof, because the macro models are simulation models with unknown values. Its checker assertion runs in simulation.
   * - Proof sizes
     - The DMA read path is proved with 4 read IDs instead of 16 and the miss engine with 4 slots and 4 line entries per pool instead of 32 each (``make formal``). Their shipped sizes are not proved. The ROI position generator is proved on narrowed coordinates (8-bit coordinates and 14-bit sums) for walks of up to 4 bins a row and 8 bin rows a pair (``formal-tile_seq_roi``). At full width the same proof was not decided within 15 minutes, so the generator at full width is covered only in simulation, by the assertions ``a_roi_gen_*`` and ``a_roi_step_position`` of ``kb_tile_seq_roi_chk`` in ``test-seq`` and in every top-level ROI test.
   * - Layout of the whole block
     - The standard-cell count of ``kb_top`` is above 40,000, so ``make pnr`` lays out the units one by one and the glue of ``kb_top`` is timed only in synthesis. At revision 0ae1b99, with two clients and the mended ROI record fetch, ``kb_host_if`` and ``kb_cmd_proc`` passed ``make pnr-UNIT`` and ``make eq-UNIT`` with every net routed, no router violation and no negative setup or hold slack at WC and BC (Synthesis, layout and equivalence, section Layout by unit). The RTL of ``kb_act_spad``, ``kb_wgt_spad`` and ``kb_gather`` is that of 5d0c43a and the RTL of ``kb_tile_seq`` that of 3400392, where they passed the same checks, and the other units keep their results of earlier revisions. The worst path of ``make synth`` at 0ae1b99 runs from the APB decode through the glue and ``kb_cmd_proc`` to the attention walker's record head in one cycle, so no unit layout covers it and only synthesis times it, with 24.4 ps to spare. The smallest hold margin is 0.6 ps (``kb_accum``, BC). ``make pnr`` and ``make eq`` were not run as whole targets.
   * - Equivalence of the whole block
     - Each routed unit is proved equal to its RTL. The proof of the whole ``kb_top`` netlist ended without an answer after 30 minutes on an earlier revision, so the glue of ``kb_top`` and the reset synchronizer are covered by no proof.
   * - CI time
     - On revision 01cafda ``.ci/run`` took 66.4 minutes on two cores and 28.7 on six, run at the same time on clean clones, within the 100 minutes kept (README, Build and test). Later revisions change documents and move two checks of the tests into shared helpers.
   * - Resume cost of a preempted layer
     - The deformable target layer, cut by a client of higher priority at eight points spread over its tiles, must lose at most 4,000 cycles per preemption (``perf_preempt_latency`` in ``make test-top-long``). Two designs were measured. As first built (revision 0ae1b99) it lost 4,079 to 4,753 cycles (mean 4,322). A trace of the worst cut then showed the tile's second weight chunk sharing the read port with the resumed tile's window, which the first COMPUTE does not need, so the scheduler now holds a chunk's weight LOAD while the window of the COMPUTE at its head loads and that COMPUTE already has its weights. The cost fell to 3,503 to 4,177 cycles (mean 3,746), so the two cuts that resume an interior tile still miss by up to 177 cycles. At the worst cut the resume takes about 3,720 cycles from the descriptor fetch to the array's first step: 207 for the descriptor read, 422 in the decoder, 14 in the walker and 3,059 for the tile's window (2,240 beats), its first weight chunk (576 beats) and its parameters, and the wait for idle adds about 600 cycles after the array's last step (the post-processing, the last output group's writes and their responses), against 153 idle cycles of the array at an uninterrupted tile change. The specification requires each of these steps. The largest term that neither the specification nor the read port sets is the decoder's 422 cycles, which come from its serial multiplies and divides, one bit per cycle. The preemption latency of the same runs meets its target.
   * - Weight waits in layers of 16-pixel passes
     - The plan asks that layers of 16-pixel passes report no weight-stall cycles in any weight mode. ``cb_pass16`` measures, in INT8, INT4, 4-bit and 2-bit convolution and matrix-multiply layers, 8 cycles of ``PERF_STALL_WEIGHT`` at the first pass of each layer, while its first block loads, and 16 more in each convolution at COMPUTE starts whose chunk was still loading, and no cycle at any other pass. The register after the bank read therefore costs no pass a cycle (design review row 36), but the counter of such a layer is not zero, because no weight mode can hide the first block's load or a chunk that arrives late.
   * - Idle cycles at attention group changes
     - A channel-group change of an attention layer should cost only a few array cycles, because the next group's windows load into the other activation buffer while the current group samples. The walker now offers the next group's window loads between tiles instead of blocking on them, which brought the idle stretch at a change of the encoder layer of ``perf_attention`` from 792 to 900 cycles (median 864) down to 540 to 576 (median 576), and the rate from 94.6% to 95.4% (minimum over five seeds). The rest is DMA read-ID contention: the next group's window load of 64 bursts starts together with the next tile's record load and takes most of the read IDs, so the record, reference-point and parameter loads that the next tile needs wait behind it. A trial that gave record and parameter loads priority and held activation loads to 6 read IDs brought the stretch to 252 to 288 cycles on one seed, but it changes the DMA for every mode and was not adopted.
   * - Synthesized netlist in simulation
     - ``make netlist-sim`` runs only ``conv_smoke``, ``deform_corner_cases``, ``attn_edge_points``, ``roi_borders``, ``cb_padding``, ``ecc_inject_act`` and ``preempt_conv_int8`` on the synthesized netlist, and the monitor of the interpolator is not bound there, so the netlist runs are checked at the ports only. ``make netlist-xstart`` covers reset from unknown values and the first register reads. No other test was run on a netlist, and no routed netlist was simulated.
   * - Weakness
     - Reason
   * - Attention resume time
     - A resumed attention layer steps the tile unit three cycles for every tile of the saved group before the saved tile, because the tile unit has no start position. With the specification's largest query grid and one query a tile this can reach millions of cycles.
   * - Fixed pop-to-copy latency
     - The weight feeder and the accumulator's hazard rule rely on exactly four cycles from the sample queue's pop to the array's input register. The host interface relies on it as well, because it counts a step in ``PERF_MAC`` five cycles after its pop, when the array takes it, and the command processor's drain waits four quiet cycles so that no counted step is cleared before then. The sequencer's, gather buffer's and host interface's checkers assert the latency, so a change of that pipeline fails every test until all of them and the drain are updated.
   * - Short passes
     - The feeder loads a block in 16 cycles and holds one shadow block, so a pass takes at least 16 cycles. Passes shorter than 16 pixels, and deformable INT4 passes shorter than 8 pixels, wait for their weights. The walker does not yet split an edge remainder across the last two tiles to avoid them.
   * - Small fenced layers
     - A chain of six fenced 1 x 1 and matrix-multiply layers of 8 to 32 pixels reaches 24.5% utilization (``perf_head_chain`` in ``make test-top-long``, 25.1% on an earlier revision). Decode takes 309 cycles for the first layer and is hidden behind the previous layer for the others, but each fence exposes the weight and input loads, about 1,500 cycles per layer.
   * - Matrix multiply of 128 x 512 x 128
     - 60.6% utilization (``perf_matmul``). The sample queue is empty in 10,602 of 27,042 cycles (``PERF_STALL_EMPTY``), in gaps of 540 to 1,044 cycles while input is loaded: the 512-column input is split into two slices and reloaded for each output-channel group, and a one-row matrix uses only half of the scratchpad banks. This is a limit of the slice scheme for long rows.
   * - Short attention computes
     - The feeder forms a unit block for every attention COMPUTE and, as for other passes, needs 16 cycles to load it, so a COMPUTE of fewer than 16 point steps (``tile_w`` x L x P) waits for its weights.
   * - Attention layer boundaries
     - The tile sequencer keeps one level table and takes a layer's level entries only after the last point of the previous attention layer, or the last step of a previous ROI-alignment layer, whose map it holds in level 0, has left it, and an attention COMPUTE waits until the loop walk is idle and the reverse. Each layer change therefore costs the sequencer a few cycles, which the sample queue does not hide at the start of a layer.
   * - Early release in pairs
     - In a pair, the activation and offset buffers are freed after the replay pass of the last block, although the live pass is their last reader. This costs up to one pass per COMPUTE.
   * - Area of the command processor
     - The attention level table is now checked as its beats arrive, with no table buffer in the fetch unit, which took ``kb_cmd_proc`` from 5,960.0 to 5,412.4 µm² in ``make synth`` (the change alone, attention tests and ``perf_attention`` unchanged). ROI alignment adds the record fetch and the ROI walker, and ``kb_cmd_proc`` is 6,305.0 µm² with them. The walker still holds its own copy of the decoded level fields (about 700 flops), which could go if the decoder held the next attention layer's table until the walker has finished the current one, at the cost of a gap between back-to-back attention layers.
   * - Attention layers with many misses
     - The band layer of ``perf_attention_misses``, in which 27,050 to 27,330 of 86,016 points miss their windows, reaches 18.7% of one point sample per cycle on each of five seeds at a memory latency of 200 (``make test-top-one-perf_attention_misses``). Its line reads hold 15.0 of the 16 read IDs on average, and ``PERF_STALL_MISS`` counts 711,168 of 920,810 cycles on the lowest seed, so the read IDs bound the rate of such layers. The specification's rate table assumes every point inside its window.
   * - Attention accuracy at random reference points
     - The reference position ((rx x W + 512) >> 10) - 32 is rounded to the nearest 1/64 pixel, so a point can still sit up to 1/128 pixel from the exact grid position. On value maps of independent random bytes, where neighbouring pixels differ by up to 255, some of the sixteen small layers with random reference points (seed 1) in ``make test-refmodel`` have fewer than 99% of reduced values within 1 LSB of exact double-precision grid sampling (92.4% at worst, errors up to 3.5 LSB, against 74.9% and 7.9 LSB with the truncated position of the previous revision). Every layer is within 0.65 LSB of the double-precision model at the positions that the specification forms.
   * - ROI accuracy at unrounded positions
     - Against the double-precision model at the exact record positions, rather than at the 1/64-pixel positions that the specification forms, 99.94% to 99.99% of the bins of the five ``perf_roi_align`` seeds are within 1 LSB, with up to 403 values beyond 2 LSB (largest about 32 LSB). These are samples within 1/128 pixel of -1 or of the map size, which the rounding moves across the edge of the border rule. On the small ROI layers of random bytes in ``make test-refmodel`` the figure at unrounded positions falls to 95.7% (``roi_s4``, 41 values beyond 2 LSB, largest 7.5 LSB). At the specified positions every bin of every layer is within 1 LSB.
   * - ROI changes
     - The tile sequencer takes an ROI entry only when every step of the previous ROI has left it (about 3 cycles), and the next ROI's window load waits for the buffer that the ROI before the current one frees. ``perf_roi_align`` measures 409 to 683 idle array cycles on average at an ROI change and 102 to 185 at a channel-group change of a window loaded group by group. The layer meets its target with these.
   * - ROI border cover points
     - The checker of the ROI walk counts steps placed on each edge of the map, on both axes (``c_roi_border_low``, ``c_roi_border_high``, ``c_roi_border_low_y``, ``c_roi_border_high_y``), and at the far position below the low edge (``c_roi_far``, ``c_roi_far_y``), and it counts a position on an edge whether the border rule moved it there or not. The far position beyond the high edge and the border regions themselves are counted by the testbench's port cover bins of ROI layers, not inside the RTL.
   * - Model of an AXI error on a level table or codebook fetched ahead
     - The reference model records an AXI read error on a descriptor, its level table or its codebook when that descriptor comes to run. The block reads all three ahead and records the error against the oldest descriptor not yet completed, so tests put such errors only on the first descriptor of a ring.
   * - AXI error on a record read after a failing ROI record
     - The specification lets the block read the records of ROIs r + 1 and r + 2 after a failing record of ROI r, or not, and an AXI error on such a read is recorded instead of the record error only when it happens. The reference model cannot predict whether the read was made, so ``roi_record_axi_error_later`` observes the bus and tells the model whether the failing read was answered before the record error was raised.
   * - Codebook layers with 4-bit indices
     - With two W tokens a chunk's load starts only when the chunk two before it has been fed, so a 4-bit chunk whose compute is shorter than its memory latency and beats leaves the array idle between chunks. The 16 x 512 x 1,024 matrix multiply of ``perf_codebook`` reaches 73.2% (target 65%) with 187 idle array cycles per chunk. Half-bank weight tokens would let loads run further ahead, at the cost of a larger scoreboard and of DMA writes and feeder reads sharing each single-port bank, and are not built.
   * - Codebook held twice in the command processor
     - The decoded layer and the walker's copy of it each hold the 16-byte codebook, about 128 flops more than one copy. Sending the codebook entry before the walker takes the layer would remove the walker's copy, but it would hold the next layer's early loads whenever the COMPUTE queue is full.
   * - Uncorrectable errors of both scratchpads in one cycle
     - No test makes both scratchpads decode an uncorrectable word outside a drain in the same cycle, so the cover point ``kb_cmd_sched_chk.c_ecc_act_and_wgt`` is a listed gap. The code order of that case (0x23 before 0x24) is asserted in every cycle by the scheduler's checker, and ``ecc_ue_axi_same_cycle`` reaches the same cycle for an uncorrectable and an AXI error.
   * - Cover points of two clients
     - Three cover points of two clients are listed gaps, because no test of ``make test`` reaches them: an uncorrectable scratchpad read and an ROI record error during a wait for idle (``kb_cmd_client_chk.c_wait_error_ecc``, ``c_wait_error_roi_record``), and a record error at the first ROI of a resumed layer (``kb_cmd_roi_chk.c_resume_record_error``). They need a wait that lets the layer run on, after an equal-priority doorbell or with preemption off, or a cut placed just before the failing ROI. Every other bin of two clients is hit (test plan, Cover-point checks).
   * - Memories without ECC
     - Only the two scratchpads carry a code. The accumulator, offset buffer, sample queue, gather line RAM, replay RAM and the flop queues hold data without a check, and an upset there can give a wrong output with no report, as the interface specification's table of unprotected memories describes for each. A soft error in the sample queue's bank address makes a hit read another, correctly coded word.
   * - No scrubbing of the scratchpads
     - A corrected word is not written back, so it is corrected and counted again at every read until its next load, and a second upset in the same codeword before then becomes uncorrectable. Weights of a long layer stay in the weight scratchpad for the whole chunk.
   * - Check of the unprotected-memory table
     - The check that ``make synth`` runs compares the RAM-wrapper instances and their macro counts with the specification's table, not the bit counts that the table gives, and the table's flop arrays are not compared with the netlist.
   * - Injection tests and the model
     - For an injection through ``ECC_INJECT``, the reference model takes it that the layer that follows reads the word that took it. The injection tests keep that true with one-tile layers without padding, so a layer whose loads write words that it never reads is not covered by a model prediction.
   * - Activation scratchpad read latency
     - The activation scratchpad registers its corrected words, so a hit's corner words reach the interpolator two cycles after its pop instead of one, and the miss path reads the line RAM a cycle later to match. The rates and targets are unchanged, but every layer's last step reaches the array one cycle later. Each performance test was run on one seed at the fixed latency as a single test of the top-level model (``+seeds=1 +perf_memory=fixed``), at revision 5d0c43a and, for the ROI layer, at 3400392. ``perf_head_chain``, ``perf_matmul``, ``perf_counters``, ``perf_attention``, ``perf_deformable_misses`` and ``perf_roi_align`` were run again with the same arguments at 148c380, and the others are compared with the figures of the README. ``perf_attention_misses`` was not run. Every test that was run passes its target with the utilization or rate figure it had. The deformable target layer keeps its 234,004 cycles from the first descriptor fetch to the interrupt, and ``perf_conv``, ``perf_int4``, ``perf_codebook``, ``perf_deformable_codebook``, ``perf_head_chain``, ``perf_matmul`` and ``perf_counters`` keep their cycles. The layer with 5% misses takes 222,746 cycles instead of 222,716 (66.2% both), attention 364,821 instead of 364,820 and the ROI layer 202,814 instead of 202,836. The 30 cycles of the layer with misses are taken to be one cycle at each point where the next COMPUTE waits for the last accumulator write of the one before, which now comes a cycle later. This cause was inferred from the counts and was not traced. Two read paths that kept the latency, with the decoders per bank pair or per bank, missed setup at WC by 338.7 and 434.9 ps. Laid out alone, the unit could not deliver decoded words to its outputs in the read cycle within the port budget (``syn/README.rst``, Layout by unit).
   * - Window state copied in the scheduler
     - The scheduler holds a weight LOAD behind the window of the COMPUTE at its head, and for that it keeps its own copy of which activation buffers are filling, beside the scoreboard's tokens in ``kb_cmd_board``. ``kb_cmd_sched_chk`` asserts that the copy equals the tokens. An output of the scoreboard would serve in its place.
   * - Resume position of a tile layer
     - The walker does not check the position it resumes from. A position that is not the origin of one of the layer's tiles makes it step to the first tile at or past that origin, and an ``ox0`` within one tile of 4,096 can wrap the column count so that the steps do not end. Positions reach the walker only from its own cuts, through the client's context, so such a position needs a fault in the context register.
   * - Resume cost in large layers
     - A resume steps the tile's running sums one tile row and one tile column at a time, two cycles each, so a resume at tile column c of tile row r costs 2r + 2c + 2 cycles before its first tile. On an output of 4,095 x 4,095 pixels in tiles of 16 x 8, a resume near the layer's end costs about 1,500 cycles.
   * - Single-cycle races of two clients
     - The rows of the concurrent-request table that name one cycle of a switch are reached by sweeps, because the ports do not show that cycle. ``client_abort_around_switch`` aborts in each of the five cycles that end where a ``STATUS`` read first shows the cut or the resume, so one of them is the cycle of the cut or of the resume. The cycle in which the block passes to the other client is not visible, and the same test places its window at the new owner's first descriptor fetch, which may miss it. ``preempt_prefetch_start`` rings around the first input read of the prefetched layer, not in the cycle in which that layer starts. ``client_wait_cut_withdrawn`` leaves to timing whether the cut comes before the ``CLIENT_CTRL`` write, and on the seeds run the cut never came first, so a cut that has happened before its condition ceased is shown only by the priority change of ``preempt_priority_change``.
   * - Errors of the owner in a wait for idle
     - ``client_error_in_wait`` and ``preempt_error_wait_idle`` place an AXI write error of the owner inside a wait for idle, after a cut and in a switch between clients of equal priority, and ``preempt_error_descriptor`` an invalid descriptor that the owner decodes during one. No test places an AXI read error, an uncorrectable scratchpad read or an invalid level table, codebook or ROI record there.
   * - A write response in the first cycles of an abort
     - The Abort section of the interface specification keeps every descriptor that completed before the abort, but does not say whether a descriptor whose last write response arrives in the cycles right after the abort's write counts as completed. The command processor counts a store whose completion the DMA reports by the first cycle of the drain, and no later one. ``client_abort_completing_load`` and the random regression therefore read ``RING_HEAD`` from the block and check only that a layer written well before the abort lies behind it.
   * - Aim of the tests of a drain that meets a completing load
     - A drain meets a load's completion only when it starts in one or two particular cycles after the load's last read beat, which the ports do not show. ``abort_load_done`` and ``ecc_ue_load_done`` sweep the start of the drain over 14 cycles around each last beat, and ``client_abort_completing_load`` aims its abort 3 to 7 cycles after a weight load's last beat. A change of the DMA's or the drain's latency can move the meeting out of these windows without failing a test. The unit test ``test-cmd-drain`` places the meeting exactly in every case and does not depend on these latencies.
