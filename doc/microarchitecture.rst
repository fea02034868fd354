Kobe-NPU microarchitecture
==========================

Kobe-NPU runs every layer through one compute pipeline built around a 16 x 32 weight-stationary MAC array. A command processor turns each descriptor into a stream of instructions for four engines that run concurrently: the DMA read side (LOAD), the tile sequencer with the compute pipeline behind it (COMPUTE), the vector post-processor (POST) and the DMA write side (STORE). The engines share on-chip buffers, and the command processor orders them with a token per buffer.

.. code-block:: text

   APB ──► kb_host_if ──► kb_cmd_proc ─────────── LOAD, STORE ───────────────┐
               ▲  irq        │ COMPUTE           │ POST                       ▼
               │             ▼                   ▼                  AXI ◄──► kb_dma
               │        kb_tile_seq ──► kb_agen ──► kb_gather ◄── line reads ─┤
               │             │ weights                │ reads                 │ writes
               │             ▼                        ▼                       ▼
               │        kb_wgt_spad ──► kb_mac_array ◄── kb_interp    kb_act_spad, kb_wgt_spad,
               │                          │                            parameters, offsets
               │                          ▼
               │                       kb_accum ──► kb_vpu ──► store stream
               └──────────── status, errors, completion ◄─────────────────────

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Function
   * - ``kb_host_if``
     - APB4 registers in two halves, one ``kb_host_client`` per client (control, status, interrupt status and enable, ring pointers, error registers, interrupt line), and once the ID, ``CLIENT_CTRL``, performance counters, ECC status, locations, counts and injection register
   * - ``kb_cmd_proc``
     - Client arbiter with one context per client, descriptor fetch and decode, codebook read, ROI record fetch, layer walker, instruction queues, buffer scoreboard (``kb_cmd_board``), completion, fence, abort and error recovery (``kb_cmd_drain``), including uncorrectable scratchpad errors
   * - ``kb_dma``
     - AXI4 manager: descriptor, level-table, codebook and ROI record reads, 4-D box loads into the on-chip buffers, gather line reads, 4-D box stores from the store stream
   * - ``kb_act_spad``
     - Activation scratchpad, 128 KiB in eight single-port banks of 1024 x 128 bits, two buffers of four banks, with check arrays, ECC encoders and decoders, initialization and injection
   * - ``kb_wgt_spad``
     - Weight scratchpad, 32 KiB in two single-port banks of 512 x 256 bits, with check arrays, ECC encoders and decoders, initialization and injection
   * - ``kb_tile_seq``
     - Loop walker that emits one step per cycle, the level table of attention layers, the position generator of ROI alignment, and the weight feeder that expands codebook indices and loads the array's shadow registers
   * - ``kb_agen``
     - Sample position, in-image test, scratchpad addresses through the mapping function, window hit test and the offset buffer
   * - ``kb_gather``
     - In-order sample queue of 512 entries, accumulator hazard rule, scratchpad read stage, miss slots and line table
   * - ``kb_interp``
     - Two-stage bilinear interpolator, 16 channels per cycle, whose corner products are formed a cycle ahead at the pop, with a 256-bit bypass for integer samples, the replay RAM, the staging of deformable INT4 pairs and the point reducer of attention layers (``kb_interp_reduce``)
   * - ``kb_mac_array``
     - 16 x 32 array of 8 x 8 multipliers built from 8 x 4 halves, active and shadow weights, carry-save reduction
   * - ``kb_accum``
     - 32 KiB accumulator, two buffers of two banks, read-modify-write of one pixel per cycle
   * - ``kb_vpu``
     - Requantization in 16 lanes, pooling, sigmoid and offset conversion, the two parameter buffers

Host interface
--------------

Address bit 11 splits the register window into two halves of 2 KiB, one per client. Each half holds one instance of ``kb_host_client``, with the client's ``CTRL``, ``STATUS``, ``INT_STATUS``, ``INT_ENABLE``, ring, error registers and interrupt line at the same offsets. The global registers (``ID``, the performance counters, the ECC registers and ``CLIENT_CTRL``) answer only in client 0's half. An offset that no register of its half claims is refused with an error response and reads as zero.

The address is decoded in the setup phase. Each client returns a hit, a refusal and a read word that is zero unless the client is addressed, and ``kb_host_if`` ORs the words and registers the response, so the access phase has no wait state. Each client forms its write strobes from its own decode in the access phase.

Only client 0's instance has the ``ECC_CE`` interrupt bit (parameter ``EccInt``), and ``ECC_CLR`` stays a bit of client 0's ``CTRL``. Each client forms ``BUSY`` from its own command status, which includes a saved context, and from its own ``ENABLE``, tail and head. The performance counters count the cycles in which either client is busy and neither drains. ``CLIENT_CTRL`` goes to the command processor unchanged (``host_cmd_client_o``).

Instructions and tokens
-----------------------

The walker in the command processor splits a layer into output tiles of at most 128 pixels and emits, for each tile and output-channel group of 32 channels, a LOAD of the group's parameters, a LOAD of each input-channel slice's window, a LOAD of each weight chunk followed by a COMPUTE, and finally a POST and a STORE. A slice is as many 16-channel input groups as fit one 64 KiB activation buffer. Usually one slice covers all input channels, and then the window is loaded once per tile and shared by all output-channel groups. The weight blocks of one output-channel group and slice are split into ceil(n / 32) chunks of equal size, so that every chunk computes long enough to hide the load of the next one.

Every instruction is self-contained, so no engine reads the descriptor. LOADs go to three in-order queues by destination (activations, weights, parameters and offsets), which keeps a load that waits for its buffer from blocking a load of another class. COMPUTE, POST and STORE have one in-order queue each.

The buffers A0, A1 (activation), W0, W1 (weights), P0, P1 (parameters), C0, C1 (accumulator) and O0, O1 (the two halves of the offset buffer) each carry a token that is FREE, FILLING or READY. Each instruction names the role it plays for every buffer it touches: first writer, writer, last writer, reader or last reader. A queue head is dispatched only when its buffers allow it. A first writer needs FREE and sets FILLING, a later writer needs FILLING, and a reader needs READY. The last writer's completion sets READY and the last reader's completion sets FREE.

Completion is reported by the unit that touches the buffer last, as a pulse in instruction order. A LOAD completes when its last data has been written on chip, not when its last request was issued. A COMPUTE frees its A buffer when its last step has read the scratchpad, its W buffer when the feeder has read its last weight word, and sets its C buffer READY when its last step has been written to the accumulator. A POST frees its C and P buffers after its last reads.

A LOAD carries two role bits, first writer and last writer. Most LOADs are both. The window set of an attention channel group is one LOAD per level with a window, all into one activation buffer, and an attention tile's records and reference points are two LOADs into one offset half. Only the last writer's completion makes such a buffer READY, and the completions of the earlier writers change no token. The scheduler keeps the roles beside the LOAD in its queue, so the DMA never sees them.

A deformable tile takes O0 and O1 together: its offset LOAD or first offset-mode POST needs both FREE, its COMPUTEs need both READY, and its last offset read frees both with one event. An attention tile takes the half named by the COMPUTE's ``o_half``, and the halves alternate by tile across layers. An attention COMPUTE names no weight bank, and one whose layer has only empty windows names no activation buffer (``a_unused``). A level entry in the COMPUTE queue takes no token and expects no event.

A record LOAD and a first offset-mode POST can both wait for a half, from different queues. To keep them in program order, the walker holds a record LOAD while a first offset-mode POST waits in the POST queue, which is then always the older one, and such a POST yields to a record or offset LOAD at the head of its queue, which is then always the older one.

The weight queue also yields to the activation queue when the array waits for a window. A weight LOAD that is the first writer of its chunk is held while the A buffer of the COMPUTE at the head is FILLING, and a whole weight chunk has been dispatched since the last COMPUTE other than an entry. That COMPUTE then has its weights, and the memory read port serves the window that it waits for. This happens at the start of a layer and at a resume, where the two chunks of a fused deformable tile's offset convolution would otherwise share the port with the tile's window. The hold ends when the window's last LOAD completes or the COMPUTE is dispatched, and the held chunk then loads while the first one computes. A weight LOAD already offered to the DMA stays offered.

Cut and resume of tile layers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walker is built from three modules. ``kb_cmd_walker`` holds the loop nest over tiles, output-channel groups, slices and chunks, the buffer tokens and the attention and ROI loops. ``kb_cmd_tile`` keeps the tile's origin, window and bases as running sums, and ``kb_cmd_walk_emit`` forms the LOAD, COMPUTE, POST and STORE of the tile modes from the walker's registers.

In the tile modes (convolution, depthwise, deformable with either offset source, offset output, matrix multiply and codebook weights) a unit is one output tile with all its output-channel groups and, in a fused deformable layer, both phases. The walker samples the cut request in its next-tile state, the cycle after the tile's last STORE was taken. If the request is high and the layer has another tile, the tile's origin steps to the next tile as usual, and the walker enters its cut state instead of the next tile's size state. In the cut state, two cycles after the STORE handshake, ``walk_client_cut_o`` is high for one cycle with the next tile's position on ``walk_client_resume_o``, and the walker is idle from the next cycle. Nothing of the next tile has been emitted, so the clear that follows discards no load. A cut always follows a tile emitted since the start or resume, so a layer that is cut again and again still makes progress. A layer whose last tile is done ends normally, whatever the request.

The position (``kb_tile_resume_t``) is the next tile's origin in output pixels.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``ox0``
     - First output column of the tile
   * - 23:12
     - ``oy0``
     - First output row of the tile
   * - 31:24
     - ``reserved``
     - Zero

A start with a nonzero position steps the running sums of ``kb_cmd_tile`` to the saved tile before the first tile. A row step takes the adds of a step to a new row, the low halves in one cycle and the high halves in the next, and row steps repeat until the row reaches ``oy0``. One cycle then loads the row's output and offset bases, as the first tile of a row does, and column steps follow in the same way until the column reaches ``ox0``. A resume at tile column c and tile row r therefore costs 2r + 2c + 2 cycles before the tile's size state, and it needs no multiplier, only the 24-bit target and two 12-bit comparators. From there the layer runs as at any start: the codebook entry is sent again, the tile's window, parameters and weights are loaded, and the buffer tokens are those left by the clear. A start with position zero takes the path it took before, so a layer that is never cut keeps its cycle count.

The walker's checker asserts that a cut is requested, never falls in a start cycle, follows at least one STORE since the start and is followed by no instruction before the next start, and that the walker is idle in the cycle after it. For a tile layer it asserts that the cut comes two cycles after a STORE handshake with no instruction between, that the position is the origin of the tile after the last COMPUTE's tile, and that the first COMPUTE of a resumed layer has the saved origin. ``make test-cmd-cut`` runs every tile mode with cuts at every boundary and at random points, under random engine backpressure, and requires the instructions of the cut runs, joined and with their buffer tokens left out, to equal those of the uncut run.

Compute pipeline
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Stage
     - Unit
     - Operation
   * - Walk
     - ``kb_tile_seq``
     - For each weight block (tap first, then input block), one pass over the tile's pixels in raster order, one step per cycle, with pass-start, first-pass and completion tags
   * - Address
     - ``kb_agen``
     - Position, in-image test, window coordinates, bank and word of each corner
   * - Queue
     - ``kb_gather``
     - 512-entry in-order queue, so the walker can run ahead of the array by more than a memory latency
   * - Pop
     - ``kb_gather``
     - Accumulator hazard rule, line flags of the head's miss slot and weight readiness, all from registers, then fixed latency to the array
   * - Read
     - ``kb_gather``, ``kb_act_spad``
     - One, two or four scratchpad words in one cycle from distinct banks
   * - Blend
     - ``kb_interp``
     - Corner products in the pop cycle, then two stages from the corner words, or the bypass of equal latency
   * - Multiply
     - ``kb_mac_array``
     - Stage 1: products and carry-save reduction per column
   * - Accumulate
     - ``kb_mac_array``, ``kb_accum``
     - Stage 2: 3:2 merge with the old sum and one 32-bit add, written back
   * - Drain
     - ``kb_vpu``
     - Requantization of the other accumulator buffer, 16 channels per cycle

The weight feeder follows the array, not the walker. When a pass-start step leaves the sample queue it claims the block held in the shadow registers, and four cycles later, when that step enters the array, the shadow block becomes active. The pop clears the feeder's ready at the next clock edge, so a second pass start cannot claim the same block. The array copies the shadow block at the end of cycle P + 4, P being the cycle of the pop, when the step is in the array's input register. In every weight mode the bank's read data is registered before the codebook lookup (see `Codebook weights`_), so a row read in cycle c is written into the shadow registers at the end of cycle c + 2, and row r of a block whose first read issues in cycle F is written at the end of F + 2 + r whether a bank word holds one, two or four rows. A unit block reads nothing, but its rows take the same stages. The feeder issues the first read of the next block in P + 2 at the earliest, so row 0 is written at the copy's own clock edge and the copy still takes the old row. Ready rises in F + 14, 16 cycles after the claiming pop at the earliest, which for a plain block is the cycle that reads row 14. A pass start popped in that cycle has its copy one clock edge after row 15 is written. Pass starts are therefore at least 16 cycles apart, and passes of 16 or more pixels never wait for weights, with plain, INT4 or codebook weights. The sequencer's checker asserts the swap latency and the copy latency, so a change of the pipeline depth between the queue and the array, or between the bank and the shadow registers, is caught.

Depthwise layers keep 16 weights per channel group and tap, two such vectors to a 256-bit weight word. The feeder reads the word for each row and writes a diagonal row: row r holds the weight of channel r in column r + 16 (g mod 2) and zeros elsewhere, so the pass adds zero to the other half of the 32 accumulator channels and the array does 16 MACs per cycle. One window load brings the output-channel group's two input groups.

The accumulator read of a step is issued when the step enters the array's input register, and the old sum is registered at the end of multiply stage 1. Stage 2 then runs from registers through the 3:2 row and the 32-bit add into the RAM write data, and the write follows the read by two cycles. Each buffer has two single-port banks. A step that accumulates (every step except the first half of a deformable INT4 pair, see below) uses bank pixel[1] of its buffer, or bank pixel[0] for the deformable phase of INT4 layers, whose steps reach the array at most every other cycle (the tag bit ``acc_map_low``). The accumulator keeps each buffer's map from its first write and reads the buffer with it for the post-processor. Two rules hold at the queue's output, where ``kb_acc_hazard`` decides whether the head may leave: an accumulating step waits while an accumulating step that left two cycles earlier uses the same bank, because that step's write meets its read, and it waits while an accumulating step that left one or two cycles earlier names the same buffer and pixel, because it would read the sum before that write. A run of consecutive pixels therefore leaves at one step per cycle, and a pass of a multiple of four pixels wraps without a bubble. The check sits after the queue because an idle cycle inserted before it would be absorbed by the queue.

The scoreboard and the gather buffer's miss path follow the rules that their protocol models established, listed in the protocol models document under "Rules for the design".

Deformable layers
-----------------

A deformable tile runs in two phases on the array. With fused offsets the offset convolution comes first. It is a 3 x 3 convolution over the tile's window with 27 x G output channels, taken in G output-channel groups of 32, accumulated in C0 and C1 and drained by POSTs in offset mode into the offset buffer. With offsets from memory the walker emits a LOAD of the tile's records into the offset buffer right after the tile's first weight-chunk LOAD. The deformable phase follows.

In the deformable phase output-channel groups run in pairs. The pair's first group uses one accumulator buffer and the second group the other. A weight chunk of a pair holds n blocks of the first group followed by the same n blocks of the second group. For each block k the sequencer walks a live pass for the first group, whose samples go through the address generator, the gather buffer and the interpolator and are also written to the replay RAM (tag ``replay_write``), and then a replay pass for the second group, whose steps carry only their tags through the queue (tag ``replay``) and take their samples from the replay RAM at the interpolator's output stage. Each line is therefore fetched once per pair and each sample interpolated once. An odd last group runs alone, with live passes only. A pair's chunk holds at most 16 blocks of each group, so a group's blocks are split evenly into ceil(n / 16) chunks. Because a pair holds both accumulator buffers, the next pair of the same tile starts only after both have been drained, about 530 cycles per pair boundary, which the target layer with its single pair does not pay.

A deformable INT4 block covers two channel groups, which need eight corner reads. Each pixel therefore takes two steps: the even group's sample (tag ``stage_low``) fills the low half of the interpolator's output register, and the odd group's sample, which carries the pass and accumulator tags, completes the 256-bit vector that the array takes. The array fires at most every other cycle, 512 MACs per cycle. The odd step of a layer with an odd number of groups is a zero sample that fetches nothing. In a live pass of a pair it is tagged ``replay_write`` like every live step, so its replay partner reads a written word.

The replay RAM holds one pass, 128 pixels of two 16-channel samples, in a 1R1W memory addressed by pixel and half. A replay step reads the word that its live step wrote at least one pass earlier. The RAM is written from the interpolator's output register, one cycle after the blend, to keep the macro's setup time off the blend path. In a short pass the write of a word can fall in the cycle of its replay read, and a 128-bit register then captures the word written in that cycle.

Sampler timing
~~~~~~~~~~~~~~

Every step that leaves the sample queue is in the interpolator's output register, which the array takes as its input, exactly four cycles after its pop. This holds for blended, bypassed, pad and replay steps alike. The weight feeder, the accumulator hazard rule, the host interface's ``PERF_MAC`` count and the command processor's drain rely on it. In the table, P is the cycle of the pop.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Cycle
     - Unit
     - Operation
   * - P
     - ``kb_gather``, ``kb_act_spad``
     - The pop is decided from registers only: the queue's output buffer, the line flags of the head's miss slot, the hazard rule's record of the two steps issued before, the feeder's weight readiness and the clear. A hit issues its scratchpad read, and a miss releases its slot and lines.
   * - P + 1
     - ``kb_gather``, ``kb_act_spad``, ``kb_interp``
     - The gather access register holds the step. The scratchpad's decoders correct the words read, and the corrected words are registered at the end of the cycle. A miss reads the line RAM. The step's fractions, corner flags and mask go to the interpolator, which forms the four corner products (64 - fx or fx, times 64 - fy or fy, 13 bits), zeroes the product of a corner outside the image and registers the products with the mask scale (the mask, or 256 without one).
   * - P + 2
     - ``kb_gather``, ``kb_interp``
     - The gather read register holds the step's tag, corner flags, mask and mode bits, and the scratchpad's output register or the line RAM supplies the corner words. The interpolator multiplies each registered product by the registered mask scale, adds 128 and keeps bits 8 to 20, so every operand of this multiply comes from a register. It zeroes the corner word of a corner outside the image, because the scratchpad and the line RAM return an undefined word for such a corner. The weights and the corner words are registered side by side. A replay step reads the replay RAM.
   * - P + 3
     - ``kb_interp``
     - The blend of 16 channels, or the bypass, pad or replay word, is registered in the output register. A stage_low step loads only the low half and sends nothing, and so does an attention point before the last of its query, which stores its partial sums instead.
   * - P + 4
     - ``kb_interp``
     - The output register drives the array's input. A step tagged ``replay_write`` writes its word into the replay RAM.

The miss engine reads the line RAM one cycle after the release, from registers that hold the released entries, so that the corner words of a miss arrive with those of a hit. No beat can write a released entry in that cycle, because its line had arrived and an entry allocated again has no line request out yet.

A miss slot holds one flag per row pool, set at allocation when the row needs no line or its line is already complete, and set at the end of the cycle in which the beat that completes the line is written. The head's readiness is the flag pair of its slot, so a miss whose last beat is written in cycle t pops in t + 1 at the earliest and reads the line RAM in the cycle after. A miss that shares a line in the cycle in which the line's last beat is written has its flag set at allocation, because the flag at allocation is the line's complete bit ORed with a match on that beat. When the head miss releases the last reference to a line in the cycle in which a miss in the allocation stage shares it, the share wins: the line's user count stays at one and the entry stays held. A share whose line was released in an earlier cycle is dropped, and the line is allocated again.

The miss engine forms the two line addresses of a miss in two stages. In the first, the base, x0, y0 times the row stride and the channel group times the group stride are reduced to carry-save form, and in the second the two halves are added, once for row y0 and once with the row stride for row y0 + 1. A line table key is the address of the first pixel read (x0 + 1 when x0 lies left of the image) together with the in-image flags of pixels x0 and x0 + 1, so a line request is the key itself and needs no add. New lines wait in one request queue per row pool. The pick between the two queue heads registers the chosen entry, and the key of that entry is read into the request register in the next cycle.

An attention point's lines are formed the same way from its level's memory base and strides, which the step carries. Because a key is a memory address, lines of two levels share an entry only when they name the same bytes, and a line is read once however many levels and points use it. The miss engine's checker asserts that point k of every query of a COMPUTE carries the base, strides and channel group that point k of the COMPUTE's first query carried.

A replay step popped in cycle P reads the word of its live step from the replay RAM in P + 2. A live step popped in P - 2 writes its word in P + 2, and the far register captures that word for the replay step. A live step popped in P - 1 would still be in the output register, from which the word is then selected in P + 3. Because pass starts are at least 16 cycles apart, the far register can be reached in two cases only: the replay stage_low step of a one-pixel INT4 pass when it pops two cycles after its live stage_low step, and replay pixel 1 of a two-pixel INT8 pass when live pixel 1 left the queue 15 or more cycles after live pixel 0, for example behind a miss. No step reaches the output-register select at the top level. The select is kept and is exercised by the interpolator's unit testbench.

A deformable INT4 pixel pops its stage_low step and then its partner, which carries the accumulator tags and sends the 256-bit vector four cycles after its own pop. The hazard rule ignores stage_low steps. Steps of one buffer and pixel are at least 16 cycles apart in one-pixel passes and at least two cycles apart in two-pixel passes, so the rule's same-pixel check against the step one cycle earlier is never met at the top level, and the check against the step two cycles earlier only in an unpaired two-pixel pass whose pixel 1 left the queue 15 or more cycles after its pixel 0.

The command processor's drain after an abort, an AXI error or an invalid descriptor (``cmd_all_abort``) ends when the DMA has been idle, with no read or write outstanding and no handshake, for four consecutive cycles, and the clear follows in the next cycle. The drain waits for nothing in the compute pipeline. Steps left in the queue, miss slots, lines, an offered line request and a pass start that waits for a weight chunk whose load was cut off are removed by the clear. During the drain a miss waits in the allocation stage of the miss engine, so no slot or line is allocated, and no line request is picked or loaded into the request register. Every step that needs no slot (a hit, pad or replay step) still enters the queue and pops by the usual rules. The DMA takes no line request from the cycle after ``cmd_all_abort`` rises, and a line read that it has taken but not yet presented on the read address channel is never presented. A step popped in the last counted cycle before the drain enters the array's multiply stage five cycles later, which is the clear cycle of the shortest drain, so ``PERF_MAC`` counts every step whose pop was counted.

The scheduler takes no load completion from the first cycle of a drain to its clear. The DMA registers ``cmd_all_abort`` and withholds completions only from the next cycle, so the scheduler masks them itself, once for the scoreboard and for its copy of the filling activation buffers, and neither sees a buffer filled that the clear discards. Every other completion, a store's included, is taken during the drain as at any other time. ``make test-cmd-drain`` drives the scheduler alone and places a completion of each load class in the first cycle of drains started by an abort and by an uncorrectable read of either scratchpad.

Offset buffer
~~~~~~~~~~~~~

The offset buffer holds the records of one tile, at most 128, in 8 KiB. Record r takes 64 bytes at words 4r to 4r + 3: its three 16-byte words as they are laid out in memory, and in word 4r + 3 a second copy of its third word, which holds the masks. The words are split by the parity of their index into two single-port memories of 256 x 128 bits, so a sample reads the word with its tap's dy and dx from one memory and a word with its mask from the other in the same cycle (taps 0 to 3 read words 0 and 3, taps 4 to 7 words 1 and 2, tap 8 word 2 alone). Each memory is built from four 32-bit lanes, so writes have a strobe per 4 bytes. Every write of a record's word 2 is also written to word 3. The DMA loads records in this pitch (on-chip word stride 4 per record), and the record of pixel p of the tile and offset group g is record p x G + g. The token O orders the buffer as a whole: the DMA's load or the post-processor's offset-mode POSTs write it, the deformable phase's COMPUTEs read it, and the last of them frees it at its last offset read.

The post-processor writes the record bytes of the output channels it drains. Output channel k = 27g + j goes to byte 48g + b(j) of the pixel's records, with b(j) = 2j for j < 18 (two bytes, little-endian) and b(j) = j + 18 for j >= 18, and the three bytes after a record's last mask are written as zero together with it. An offset-mode POST drains pixel by pixel, and one accumulator buffer, or both (``c_both``) when the offset convolution has two or four output-channel groups, every channel group of a pixel before the next pixel, so that it writes each word of a record once, so that G = 2 completes every record in one POST and G = 4 in two POSTs whose only shared word is split at byte 20 of record 2, on a 4-byte strobe boundary. For a convolution with ``out_offsets`` the same bytes go to the store stream instead. The bytes that one POST produces for a pixel form one contiguous run in memory, which the walker stores with one 4-D box of 16-byte elements.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The gather buffer reports in every cycle why no sample left the queue (``kb_stall_t``), and the DMA the number of reads in flight. The host interface counts them in the counted cycles and counts the array's steps by the cycle of their pop, by the rules of the interface specification's section "Performance". A stage_low step leaves the queue without a step of its own, so its cycle counts neither a stall nor a step. ``PERF_MAC`` counts steps, whatever their mode, so the zero odd step of a deformable INT4 layer and a depthwise step count one each.

Attention sampling
------------------

An attention layer runs on the sampler with the array as a pass-through. Every point of a query is one step of the tile sequencer, one sample of the address generator and one blend of the interpolator, so the block samples one point per cycle. The interpolator sums the points of a query and channel group and rounds once, the array multiplies the sum by a unit weight, and the post-processor requantizes it as for a depthwise layer.

Loops and instructions
~~~~~~~~~~~~~~~~~~~~~~

The walker runs channel groups outer and query tiles inner. For channel group g it emits a LOAD of every used level's window, group g only, into the next activation buffer. The windows are packed one after another: level l starts at the scratchpad word base_l, the sum of ceil(height / 2) x ceil(width / 2) of the levels before it, and uses the bank mapping with its own half width ceil(width / 2), window-relative coordinates and group 0. The DMA adds the LOAD's word base to the mapped word address. A level with an empty window gets no LOAD, and a group whose windows are all empty names no activation buffer (``a_unused``).

The windows of group 0 are emitted before its first tile. Those of group g + 1 are emitted from the first tile of group g on, so that they load into the other buffer while group g samples. Their first LOAD waits in the activation queue for the buffer that group g - 1 frees, and the DMA takes each level's LOAD only when it has walked the one before, so a set of three or four levels holds the two-entry queue for as long as the DMA takes to walk the largest window. The walker therefore offers the next group's LOADs once at each tile boundary and goes on with the tiles when the queue is full. It waits for the rest of the set only at the change to group g + 1, when the set is normally complete.

For each tile of ``tile_w`` queries the walker emits a LOAD of the tile's records, one run of ``tile_w`` x L x P x 8 bytes of the head of group g packed from word 0 of the tile's half of the offset buffer, and a LOAD of its reference points, one run of ``tile_w`` x 4 bytes packed from word ceil(``tile_w`` x L x P / 2) (``ref_word``). Both go to the destination ``DstRec``, which names the half in the map's buffer bit. Then follow the LOAD of the parameters of the group's 32-channel output group, which every tile repeats because every POST frees its parameter buffer, the COMPUTE, the POST and the STORE of ``tile_w`` queries x 16 channels. The COMPUTE is the first and last writer of its accumulator buffer, the last reader of the tile's half, and the last reader of the activation buffer on the group's last tile. The records of a head are read once for each of its D / 16 channel groups.

Cut and resume
~~~~~~~~~~~~~~

A unit of an attention layer is one query tile of one channel group. When the walker asks for a cut, the attention walk stops after the STORE of the current tile, provided the layer has a tile left, and reports the next tile as its group, its query row and its tile index within the row (``kb_attn_resume_t``). It offers no further window LOADs once a cut is pending, but the next group's LOADs offered before that may already be queued. A resumed layer sends its level entries as at any start, then steps its group addresses (record head, output, parameters and every level's window base) one group per two cycles, loads the saved group's window set, and steps the tile unit and the record and reference-point addresses one tile per three cycles up to the saved tile without emitting anything. The record step of a skipped tile is taken from the layer (``rec_tile_step`` or, for the last tile of a row, ``rec_last_step``), so no multiply is needed. The skip costs three cycles for every tile of the group before the saved one, which is small against the work of those tiles.

Offset-buffer halves
~~~~~~~~~~~~~~~~~~~~

In this mode the offset buffer is two halves of 256 words with tokens O0 and O1, and tiles alternate between them. Each half is one of the buffer's two memories, so the DMA writes the next tile's half while the address generator reads the current one and neither takes a cycle from the other. A deformable tile takes both tokens, because its records use both memories. A tile's records and reference points must fit one half (``ErrAttnRecords``).

Level table
~~~~~~~~~~~

The fetch unit reads the 128-byte level table when the decoder takes an attention descriptor, as one eight-beat read from ``in_base`` aligned down to 128 bytes, so that it never crosses 4 KiB, and the next descriptor read waits for it. The beats go straight to the decoder, which holds no copy of the table. It checks each used level when the second of its two beats arrives, adding the level rules to the descriptor's own, and keeps the level's size, window and half width. The memory address of the window starts from the level's base and adds the window's origin column one cycle after the second beat, so that no carry chain hangs off the beat's arrival. The row offset of each window and the scratchpad bases of the levels follow in the decoder's arithmetic steps after the table. The decoded table is therefore held once per layer in flight, in the layer that the decoder hands to the walker. The beat counter, the level rules, the decoded levels, the window bases and the area sum sit in ``kb_cmd_decode_level``, which also places the map of an ROI layer in level 0.

The table reaches the tile sequencer in COMPUTE order. Before the first COMPUTE of a layer the walker sends one level entry per used level through the COMPUTE queue. A level entry is a COMPUTE-queue entry with ``level_entry`` set, whose geometry fields carry one decoded level (``kb_level_entry`` in the package), so the queue is no wider. The tile sequencer writes the entry into its level table and emits no step for it. A COMPUTE therefore always walks with the table of its own layer, even when the next descriptor's table has already been fetched.

Points and reference points
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tile sequencer walks a COMPUTE query by query, level by level and point by point. For each query and level it forms the base position ((rx x W + 512) >> 10) - 32 and likewise for y from the query's reference point and the level's size, and sends it with each point step, together with the level's size, window, scratchpad base, half width, memory base and strides, the level and point indices and the tag bits ``attn`` and ``point_last``.

The reference points sit in the offset buffer, which the address generator reads. At the start of a COMPUTE the tile sequencer names the half, the first reference word and the query count (``kb_ref_request_t``). The address generator reads each reference word once into a register, which holds four queries, and returns one reference point per query (``kb_ref_point_t``) over a valid/ready stream. The reads of reference words and of records share the half's read port. The address generator reads the records as a stream, one 16-byte word of two points at most every other step, adds each point's offset to the step's base position and runs the corner, image, window and bank logic of deformable sampling on the step's level fields. The point's weight a takes the place of the mask, and neither the integer pass-through nor the pad step is used, so every point is blended.

A point whose footprint leaves its level's window is a miss. The gather buffer forms its two line addresses from the level's memory base and strides carried by the step.

Reducer and accumulator
~~~~~~~~~~~~~~~~~~~~~~~

The interpolator scales the corner weights by a as it scales them by a mask. Its blend adds a fifth addend to the four corner products of each channel, 24 bits wide: the rounding constant 2048, or the partial sum of the query when the point continues an open query. The first point of a query therefore starts the sum at 2048, the points are summed unrounded, and the point tagged ``point_last`` shifts the sum right by 12, clamps it to INT8 and sends it. The 24 bits hold 16 points of at most 128 x 4096 each. The clamp is shared by every blend and acts only on attention sums, since the weights of one sample add up to at most 4096. The other points leave the interpolator as bubbles, so the pop-to-array latency and the weight feeder are unchanged. Between points the partial sums are held in the output register and the far replay register, which attention layers do not otherwise use (``kb_interp_reduce`` holds the open flag, the addend select and the clamp). The feeder gives the array a unit diagonal block without reading the weight scratchpad.

Each query and channel group makes one step of the array, a first write of its accumulator pixel without a read. With two or more points per query these steps are at least two cycles apart, and they take the low-bit bank map, so the accumulator hazard rule never holds them. The POST drains the 16 channels of the group as a depthwise POST does. An odd group sits in the upper 16 accumulator channels, and its POST sets ``group_high`` to read them with the upper half of the parameter buffer.

ROI alignment
-------------

An ROI-alignment layer runs on the attention-sampling path with the array as a pass-through. Every sample of a bin is one step of the tile sequencer, one sample of the address generator and one blend of the interpolator, so the block samples one point per cycle. The interpolator sums the s^2 samples of a bin and channel group and rounds once, as it sums the points of an attention query, and the array and the post-processor treat the sum as they treat a query's. A bin past w_r is a single step at a position outside the map, which adds nothing and still makes its array step.

Records
~~~~~~~

The record fetch (``kb_cmd_roi_fetch``) reads the ROI table through the read port of the command processor to the DMA, which it shares with the descriptor fetch (``kb_cmd_fetch``). Every read on this port carries a burst length and a tag.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Read
     - Beats
     - Tag
   * - Descriptor
     - 8
     - 0
   * - Level table of an attention layer
     - 8
     - 0
   * - Codebook of a convolution, depthwise, deformable or matrix-multiply layer
     - 1
     - 0
   * - ROI record into slot 0 or slot 1
     - 2
     - 1 or 2

The DMA takes one request of this port into a register, gives each read a read ID of its own, as it does every read, and returns the beats with their tag. A descriptor, level-table or codebook read and two record reads can therefore be in flight together, and the beats of the two record reads can arrive in either order. The fetch unit presents a record read ahead of its own read, and a request once presented stays until it is taken. Beats tagged 0 go to the descriptor register or to the decoder, and record beats go to the slot that their tag names.

The fetch starts when the walker takes an ROI layer (``walk_roi_start``), which is after the descriptor's fence, and it raises reads only while the scheduler runs. It reads the records in ROI order, from ``ofs_base`` in steps of 32 bytes, into the two slots in turn. A slot is read again as soon as the walker has taken its record, so at most two records are in flight or waiting, and no record past ROI R - 1 is read. A read still outstanding from an earlier layer is dropped as its beats arrive.

The first beat of a record holds P0 and u. The second holds v and the window, and it is checked as it arrives: reserved bits, w_r against ``out_w``, a non-empty window against the map size and 256 pixels, and an empty window for a nonzero origin or size. The plane of one group, ceil(height / 2) x ceil(width / 2), takes a multiply, so it is formed and checked against 1024 words in the next cycle. The same cycle sets ``groups_fit`` when the windows of all C / 16 groups fit one activation buffer, by comparing the plane with 1024 / (C / 16) from a table of the sixteen group counts instead of multiplying. The slot then holds the checked record.

.. list-table:: Checked record (``kb_roi_rec_t``)
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - ``affine``
     - P0, u and v as in the record
   * - ``window_x``, ``window_y``
     - Window origin, 0 for an empty window
   * - ``window_w``, ``window_h``
     - Window size, 0 for an empty window
   * - ``half_width``
     - ceil(``window_w`` / 2)
   * - ``plane``
     - Words per bank of one group's window, ceil(``window_h`` / 2) x ``half_width``
   * - ``empty``
     - Window width or height is 0
   * - ``groups_fit``
     - (C / 16) x ``plane`` is at most 1024
   * - ``width_bins``
     - w_r
   * - ``error``
     - The record breaks a record rule

The slots are handed to the walker in ROI order. A record stays in its slot until the walker starts its ROI. The first failing record, the one of lowest index whose check failed, is the last one handed on. Once it is found no further read is raised, and a later record that is already in or still arriving is dropped at the head.

Loops and instructions
~~~~~~~~~~~~~~~~~~~~~~

The decoder places the map of an ROI layer in level 0 of the decoded layer, with the memory base and strides in 16-byte units as for an attention level and no window. The walker's ROI loop (``kb_cmd_roi``) runs ROIs outer, channel groups within each ROI, and tiles of ``tile_h`` bin rows innermost. It takes record r together with the ROI entry of ROI r, a COMPUTE-queue entry with ``roi_entry`` set whose geometry fields carry P0, u and v (``kb_roi_entry`` in the package), and keeps only the window fields. Then, for each channel group and tile, it emits the LOAD of the parameters of the group's 32-channel output group, the COMPUTE of the tile's bin rows, and the POST and STORE of the tile's bins x 16 channels as one depthwise group, whose POST sets ``group_high`` for an odd group. The last tile of a group holds the rows that remain. The parameter address moves on by 256 bytes after every odd group, because one output group serves two channel groups. The output of ROI r starts at ``out_base`` + r x ``roi_stride``, and the offsets of the group and of the tile's first bin row are added to it as running sums, so the walker needs no multiply for its stores.

Window loads are planned by units. A unit is a whole ROI when the windows of all its channel groups fit one activation buffer (``groups_fit``), and otherwise one (ROI, group) pair. An ROI with an empty window forms no unit. It gets no LOAD, and its COMPUTEs name no activation buffer (``a_unused``). The window of a unit is one LOAD, a 3-D box of 16-byte pixels: the window's width and height at the row stride, and all C / 16 groups at the group stride for a whole ROI or the one group of a pair. The LOAD is both the first and the last writer of its buffer. The DMA places group k of a LOAD at scratchpad word k x plane with bank parity k[0], so group g of a whole ROI lies at word g x plane with parity g[0], and the group of a pair at word 0 with parity 0. Loaded units alternate between A0 and A1 in walk order, and the last tile of a unit (for a whole ROI, the last tile of its last group) is the last reader of its buffer.

The walker emits the window LOAD of the next unit before the COMPUTEs of the current one. The LOAD then waits in the activation queue for the buffer that the unit before the current one frees, and issues as soon as that buffer is free. For a pair with groups left, the next unit is the next group, whose memory address is the current one plus the group stride. Otherwise it is the next ROI, and before the COMPUTEs of ROI r the walker waits until record r + 1 is at the head of the record stream. It reads that record's window there without taking the record, and emits no LOAD when the record failed or its window is empty. The memory address of a record's window takes one multiply per ROI, its origin row times the row stride, in a state of its own. The first window LOAD of a layer follows its first ROI entry.

A unit of an ROI-alignment layer for a cut is one ROI with all its groups and tiles. The ROI walk stops after the last STORE of the current ROI when a cut is requested and the layer has an ROI left, and reports the next ROI (``kb_roi_resume_t``). While a cut is pending it does not load the next ROI's window ahead. That ROI's entry then emits the window LOAD itself, as the first entry of a layer does. A layer resumed at ROI r steps its ROI index and output base r times, two cycles each, while the record fetch reads record r at ``ofs_base`` + 32r, formed with a shift, so the record's latency hides most of the steps. The first entry after a resume loads its own window, and a failing record is reported with its own index.

.. list-table:: ROI COMPUTE
   :header-rows: 1
   :widths: 32 68

   * - Field
     - Value
   * - ``op``
     - ``OpRoi``
   * - ``in_w``, ``in_h``
     - Map size
   * - ``window_x``, ``window_y``, ``window_w``, ``window_h``, ``half_width``
     - The ROI's window
   * - ``plane``
     - Scratchpad word base of the group's window: g x plane for a whole ROI, 0 for a pair
   * - ``line_base``, ``line_row_stride``, ``line_group_stride``
     - Map base and strides in 16-byte units
   * - ``first_group``, ``group_odd``
     - Channel group g and g[0]
   * - ``slice_first_group``
     - 0 for a whole ROI, g for a pair
   * - ``tile_w``, ``tile_h``
     - ``out_w`` and the tile's bin rows
   * - ``blocks``
     - 1
   * - ``roi_width_bins``, ``roi_samples_log2``
     - w_r and log2 s
   * - ``roi_restart``
     - Set on the first tile of each pair
   * - ``a_buffer``, ``a_last``, ``a_unused``
     - The unit's buffer, set on the unit's last tile, set for an empty window
   * - ``c_buffer``, ``c_first``, ``c_last``
     - The next accumulator buffer, first and last writer

The scheduler takes an ROI entry as it takes a level entry, with no token and no event, and an ROI COMPUTE as an attention COMPUTE that names no offset half.

A record with its error flag set stops the walker at the ROI's start, after every tile of the ROI before it has been emitted. The walker never takes the record, emits nothing more for the layer and passes the scheduler a mark with the ROI index. The scheduler raises ``ErrRoiRecord`` with that index (``kb_cmd_status_t.error_roi``) once every queue and expectation is empty, which includes the write responses of every store, so every earlier ROI is in memory when the error is reported. An AXI error seen during this wait is reported instead. The drain, the clear and the halt then follow as for an invalid descriptor, and the host interface writes ``ERR_ROI`` together with ``ERR_CODE``.

Position generator
~~~~~~~~~~~~~~~~~~

The tile sequencer walks ROI COMPUTEs in a walk of their own (``kb_tile_seq_roi``), beside the loop walk and the attention walk. Steps of two walks never interleave. An ROI COMPUTE waits while another walk holds steps, and a level entry or another COMPUTE waits while ROI steps are out. The ROI walk writes an ROI entry into its affine register and emits no step for it. An entry is taken only when every step of the previous ROI has left, because the generator's registers and the map fields belong to one ROI.

Two COMPUTEs can be held. The fields that change between the COMPUTEs of an ROI (buffers, channel group, bank parity, scratchpad base, rows and restart) sit in two slots. The map's size, the window, its half width and the map's memory base and strides are written into level 0 of the attention walk's level table, which is idle in an ROI layer, and only ``out_w``, w_r and s sit in a register of the ROI walk. Every COMPUTE writes both, and the COMPUTEs of one ROI write the same values, so a COMPUTE taken while another of its ROI is walked changes nothing.

The generator walks a COMPUTE bin row by bin row and bin by bin. Within a bin it walks the s sample rows (a, along v) and within each the s samples (b, along u), one step per cycle. Positions are exact Q16.16 sums of 42 bits (``RoiSumW``), enough for P0 + 511 u + 127 v at any record value, and are formed by additions only. Each axis has four position registers, with i and j counted from the first bin of the pair.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Value
   * - Position
     - P0 + (j s + b) u + (i s + a) v, the current sample
   * - Sample-row start
     - P0 + j s u + (i s + a) v
   * - Bin start
     - P0 + j s u + i s v
   * - Bin-row start
     - P0 + i s v

In each cycle one adder adds u to the position, and the other adds v to the sample-row start, s x u to the bin start or s x v to the bin-row start, whichever the walk begins next. The products by s are shifts, registered as s x u and s x v when a COMPUTE is taken, so that no shift by a register sits in front of the adders. A COMPUTE with ``roi_restart`` loads P0 into all four registers. A later tile of the same pair continues from the bin row that the previous tile stepped to on its last sample, so the sums are carried across the tiles of a pair and restart for every group.

Each position is rounded to 1/64 pixel by adding bit 9 to bits 41:10, and then placed on each axis by the rules below, with p the rounded coordinate and S the map's width or height. A far position is replaced so that every corner of the sample is outside the map and the value fits the sampler's 20-bit position field (``AttnPosW``), because a larger value would wrap back into the map.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rounded coordinate p
     - Placed coordinate
   * - p < -128
     - -128, two pixels before the first pixel centre
   * - -64 <= p < 0
     - 0 (border rule)
   * - 64 (S - 1) < p <= 64 S
     - 64 (S - 1) (border rule)
   * - p > 64 (S + 1)
     - 64 (S + 1), two pixels past the last pixel centre
   * - Otherwise
     - p

A bin past w_r is one step at (-128, -128), two pixels before the map on both axes. Steps leave through a two-entry FIFO.

Every step carries the tags ``attn`` and ``roi``, ``point_last`` on the last sample of its bin, and the bin's point count minus one in ``query_last_point`` (s^2 - 1, or 0 for a bin past w_r). The last sample makes the array step, a first write of the bin's accumulator pixel without a read, so the accumulator hazard rule never holds it, and bins past w_r leave at one per cycle. Steps with s of 2 or 4 take the low-bit bank map as attention points do. A step carries the map's fields from level 0 as an attention step carries its level's: size, window, half width, memory base and strides, and the scratchpad base of the group's window in the plane field.

Sampling
~~~~~~~~

The address generator takes an ROI step through the attention-point path with a zero offset and no record read, and runs the corner, image, window and bank logic on the step's map fields. The constant weight 256 / s^2 (64 or 16) takes the place of the mask. For s = 1 the step has no mask, as an unmasked deformable sample, but the integer pass-through and the pad step are never used for a step tagged ``attn``, so every sample is blended. The corners are mapped with the group parity ``first_group[0]`` xor ``slice_first_group[0]`` (``load_group_odd``), which the sequencer forms for each COMPUTE, and the plane field is added as the word base. This gives g[0] and g x plane for a group of a whole-ROI load and 0 and 0 for a pair's load, as the DMA placed them. A sample whose corners leave the window is a miss, and the gather buffer forms its lines from the map's memory base and strides that the step carries.

A sample with every corner outside the map, such as a bin past w_r or a far sample, is a hit with no lane enabled. The gather buffer makes no scratchpad read for it, because the buffer that the step names may be the one that a window load is filling, as with the COMPUTEs of an empty window. An attention point with every corner outside its level takes the same path.

The interpolator and its reducer, the accumulator, the post-processor and the store path are those of attention sampling. The reducer's 24-bit sums hold the 16 samples of a bin with s = 4. Each bin and channel group reaches the array as one step with a unit diagonal weight block.

Checkers
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Checker
     - Assertions
   * - ``kb_cmd_roi_fetch_chk``
     - Read requests and records hold until taken. At most two records are in flight or held, every read lies at ``ofs_base`` + 32 r with r at most R - 1 and goes into an empty slot, and beats arrive only for a slot with a read out. Records reach the walker in ROI order, none after a failing one, and a passing record carries the half width, plane, empty flag and w_r of its rules.
   * - ``kb_cmd_roi_chk``
     - The ROI and group indices stay within the layer. A record is taken only with the ROI entry that carries it, never a failing one, and the error mark names the failing ROI, after which nothing is issued until the clear. A window LOAD brings one group or all of them, ``a_unused`` is set exactly for an empty window, and a pair's COMPUTE has plane 0 and ``slice_first_group`` equal to ``first_group``.
   * - ``kb_cmd_sched_chk``
     - An ROI entry takes no token and is no instruction of any buffer, an ROI COMPUTE names no offset half, and ``ErrRoiRecord`` is raised only when everything issued before it has completed.
   * - ``kb_tile_seq_roi_chk``
     - The COMPUTEs of an ROI follow its entry, the first of each pair has ``roi_restart``, a pair has at most 32 bin rows, and all of them carry the same map, window, ``out_w``, w_r and s. An entry is taken only when the walk is idle. The checker follows the walk of every COMPUTE and asserts that each step's position is the rounded and placed P0 + n u + m v of its sample, that its map and window fields are those of its own COMPUTE, that each bin has its point count, and that the generator's registers hold the sums of the table above in every cycle.
   * - ``kb_agen_deform_chk``
     - An ROI sample reads no record, keeps the step's position and carries the weight 256 / s^2, or none for s = 1.
   * - ``kb_gather_chk``
     - A scratchpad read names its buffer only when it reads a corner of it.

The checkers that count points per query (the gather buffer's miss checker, the interpolator's and the accumulator hazard rule's) take the count from each step's ``query_last_point``, so a COMPUTE may mix bins of s^2 samples with single-step bins past w_r. The invariant of the generator's registers is also proved by induction (``make formal-tile_seq_roi``) with record coordinates narrowed to 8 bits and sums to 14 bits, on walks of at most four bins to a row and eight bin rows to a pair, for s = 1, 2 and 4.

Codebook weights
----------------

A layer with a codebook keeps its weights as indices from memory to the weight scratchpad. Loads, chunks, W tokens and the DMA treat the indices as bytes, and only the weight feeder uses the codebook: it expands each row of 32 indices into 32 weight bytes on the way into the shadow registers, so the array, the accumulator and the post-processor run an INT8 layer.

Codebook read
~~~~~~~~~~~~~

When the decoder takes a descriptor of opcode 0 to 3 whose ``codebook`` field is 1 or 2, the fetch unit reads the codebook as one beat from ``codebook_base`` with bits 3:0 cleared, on its read port with tag 0, and the next descriptor read waits for it, as for a level table. The read does not wait for the validity rules, so a descriptor that fails one has its codebook read as well. The beat goes to the decoder, which places it in the decoded layer (``kb_codebook_t``, entry i in byte i) and hands the layer to the walker only after it has arrived. The codebook is therefore held once per layer in flight, and the next descriptor's codebook can arrive while the current layer still runs. An AXI error on the beat is a read error of the command processor's port and takes the same drain as an error on a level-table read, recorded against the oldest descriptor not yet completed.

Walker and instructions
~~~~~~~~~~~~~~~~~~~~~~~

Before the first COMPUTE of a layer with a codebook, or before the first offset COMPUTE of a deformable layer with fused offsets, the walker sends a codebook entry through the COMPUTE queue. It is a COMPUTE-queue entry with ``codebook_entry`` set, whose line, position and pad fields carry the 16 entries (``kb_codebook_entry`` in the package), so the queue is no wider, as with the level and ROI entries. A plain layer sends none. The scheduler takes a codebook entry as it takes a level entry, with no token and no event.

Every COMPUTE carries ``codebook``, the index width of the weights that it reads. It is the layer's field for convolution, depthwise and matrix-multiply COMPUTEs and for the deformable convolution's own COMPUTEs, and ``CodebookPlain`` for offset COMPUTEs and for the unit-weight COMPUTEs of attention and ROI layers.

The block size B is 512 bytes for plain weights, 256 (``Index4BlockBytes``) for 4-bit and 128 (``Index2BlockBytes``) for 2-bit indices. The decoder forms the output-group weight stride as IB x T x B, the walker steps its weight address by the chunk's blocks x B (elements x E in a depthwise layer) after each weight LOAD, and a weight LOAD reads blocks x B / 16 elements of 16 bytes. A depthwise element is E = 16, 8 or 4 bytes, one per channel group and tap. A depthwise LOAD of n elements whose first element is at address A reads the whole 16-byte units that hold them, ceil(((A mod 16) + n x E) / 16) elements of 16 bytes from A with bits 3:0 cleared, with word base A[4]. The weight bank therefore mirrors memory in 32-byte windows in every width, as it does for INT8 vectors, and the beats hold only the units that contain bytes of the chunk. Element k of the chunk sits at element position p + k of the chunk's words, where p = (A mod 32) / E is the position of the first element in its word (0 or 1 for INT8, 0 to 3 for 4-bit and 0 to 7 for 2-bit indices). The COMPUTE carries p in ``dw_position``, and 0 when it is not depthwise. Because the tap count is odd, p[0] is the parity of the chunk's first group in every width, so ``group_odd`` equals p[0] and still selects the accumulator half. The offset phase of a deformable layer keeps 512-byte INT8 blocks from ``ofs_wgt_base``. The chunk split is the one of INT8 weights, so a compressed chunk fills half or a quarter of its bank.

Weight feeder
~~~~~~~~~~~~~

The tile sequencer keeps the codebook of the last entry that it took and hands it to the feeder with every COMPUTE. It takes an entry as soon as it arrives, without waiting for the walks to drain, because every COMPUTE already in the feeder holds its own copy. The feeder's queue holds two COMPUTEs, each with a ready W buffer. Each accepted COMPUTE writes its codebook into one of two codebook slots, which are used in turn and released when the COMPUTE's last row has been written into the shadow registers. The feeder accepts a COMPUTE only when the queue and the slots both have room.

A 256-bit bank word holds one row of a plain block, two rows of a 4-bit block (eight words to the block) or four rows of a 2-bit block (four words). The feeder reads its bank every cycle for plain weights, every second cycle for 4-bit and every fourth cycle for 2-bit indices, and a block starts at its index in the chunk times 16, 8 or 4 words. Every row has a slot, one per cycle, and the tags of the slot (row, width, diagonal, unit, accumulator half, depthwise element position and last row) are registered in the slot's cycle. The bank word read in the slot is registered at the end of the next cycle and held for the rows that follow it in the same word. In the cycle after that the lookup stage takes the row's 32 indices from the half or quarter of the registered word that holds them, and 32 lookup lanes, each a 16-to-1 byte select, replace every index by its entry in the codebook of the oldest slot. A 2-bit index selects among entries 0 to 3. A plain row passes the lanes unchanged. The lookup stage writes its row straight into the array's shadow registers, one row per cycle, so a block still takes 16 cycles into the shadow registers in every mode.

The feeder frees the W buffer in the cycle after the COMPUTE's last bank read, which with 4-bit or 2-bit indices comes one or three row slots before the last row slot, and it pops the queue entry at the last row slot. The last word still holds rows 14 and 15 of a 4-bit block or rows 12 to 15 of a 2-bit block, and these rows are expanded two cycles after their slots, when the head of the queue can already be the next COMPUTE. That COMPUTE can be plain, INT4, an offset convolution or one with another codebook. The width therefore travels with each row, and the codebook stays in its slot until the COMPUTE's last row is written.

A depthwise COMPUTE keeps the read cadence of its width. Its element k sits at position u = p + k of its words (p being ``dw_position``), in word u / (32 / E) at byte E x (u mod (32 / E)). The feeder reads that word, lanes 0 to 15 take the element's 16 fields, and the diagonal row takes the weight of channel r for row r as with INT8 weights. The fields are taken as follows:

- INT8: the 16-byte half u[0] of the word;
- 4-bit indices: nibbles 16 x u[1:0] to 16 x u[1:0] + 15;
- 2-bit indices: 2-bit fields 16 x u[2:0] to 16 x u[2:0] + 15.

The accumulator half of the row is ``group_odd`` for the chunk's first group and the other half for its second group.

The scoreboard keeps two W tokens. A 4-bit chunk of 32 blocks loads in 512 beats after about 200 cycles of memory latency, while its 16-pixel passes keep the array busy for only 512 cycles, and with two tokens its load starts only when the chunk two before it has been fed. Such layers therefore wait about 200 cycles for every chunk (see the rates in the interface specification's section "Performance"). Half-bank tokens, which would let loads run several chunks ahead with the DMA's writes and the feeder's reads sharing each single-port bank, would remove that bound. They are not built, to keep the area and the scoreboard unchanged.

Checkers
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Checker
     - Assertions
   * - ``kb_cmd_decode_chk``
     - The four codebook codes come after ``ErrReserved`` and before ``ErrAttnField``, in the order of the interface specification.
   * - ``kb_cmd_sched_chk``
     - A codebook entry takes no token and is no instruction of any buffer.
   * - ``kb_cmd_walker_chk``
     - Every weight LOAD reads the blocks of the COMPUTE that follows it, or, in a depthwise layer, the 16-byte units that hold its elements from the position that the COMPUTE names. A depthwise COMPUTE's ``group_odd`` equals ``dw_position[0]`` and the parity of its first group.
   * - ``kb_tile_seq_chk``
     - Every row written into the shadow registers equals the row of the bank word that the feeder read for it, expanded with the codebook and width of its own COMPUTE. A depthwise row takes the element at the position that its COMPUTE names. Row r of a block is written at the end of F + 2 + r, and the copy that a pass start causes comes one clock edge or more after row 15 is written (the copy latency).

Scratchpad ECC
--------------

Both scratchpads store a Hsiao (72, 64) code with every 64 data bits, as the interface specification defines it in its section "Scratchpad ECC". One encoder, ``kb_ecc_enc``, and one decoder, ``kb_ecc_dec``, sit in ``rtl/lib`` and serve both scratchpads, and so does the write path ``kb_ecc_write``, which holds the initialization counter, the injection mask and the encoders, with the number of codewords, the bank depth and the scratchpad's ``mem`` code as its parameters. Both are combinational and parameter-free, and take the widths and the check rows (``EccCheckRows``) from ``kb_pkg``. The encoder is the eight parity trees of the rows. The decoder forms the same trees over the data read, XORs them with the check bits read, matches the syndrome against the 72 columns and inverts the one position that matches. It flags ``ce_o`` for a match and ``ue_o`` for any other nonzero syndrome. The DMA, the sampler, the array, the accumulator and the post-processor are unchanged.

Check arrays
~~~~~~~~~~~~

Each bank keeps its data array as before and holds its check bits in a second RAM-wrapper instance of the same depth, which takes the data array's request, write enable and address, so that every access reads or writes both. The check byte of codeword k is bits 8k + 7 to 8k of the check word.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Bank
     - Data array
     - Check array
     - Check macros
   * - Activation, 8 banks
     - 1,024 x 128 bits, 4 ``fakeram_256x128``
     - 1,024 x 16 bits
     - 4 ``fakeram_512x8``, 2 deep by 2 wide
   * - Weight, 2 banks
     - 512 x 256 bits, 2 ``fakeram7_256x256``
     - 512 x 32 bits
     - 2 ``fakeram7_256x32``

The check arrays add 131,072 bits to the activation scratchpad (32 ``fakeram_512x8``, 5,504 um2) and 32,768 bits to the weight scratchpad (4 ``fakeram7_256x32``, 1,376 um2), 6,880 um2 of macros in all, and the block's macro count goes from 92 to 128. ``fakeram_512x8`` is a new entry of the wrapper's macro list, with a simulation model of its own. A 137-bit code over the whole activation word would need 9 check bits, which no macro of the kit holds more cheaply than 16, so the (72, 64) code costs no more and corrects one error in each half of the word. A pair of ``fakeram_512x8`` is as tall as one ``fakeram_256x128`` (42 um against 84 um), so a bank's check macros are placed beside its data macros, and the activation scratchpad's layout grows from 32 macros to 64.

Encoders and injection
~~~~~~~~~~~~~~~~~~~~~~

Every scratchpad write is a whole word, so each scratchpad encodes its own write data and no write reads first. Each scratchpad's ``kb_ecc_write`` has one encoder per codeword of the DMA's write word, two for activations and four for weights. The injection is applied after the encoders. The host interface drives the pending injection (``kb_ecc_inject_t``, with ``arm`` as the pending bit) to both scratchpads. The scratchpad whose ``mem`` matches builds a 72-bit mask per codeword from ``codeword``, ``bit_a``, ``bit_b`` and ``double_bit``, XORs it into the data and check words of a DMA write in the same cycle, and asserts ``kb_ecc_taken_t.valid`` with the bank, word and codeword combinationally in that cycle (the scratchpad forms the location, because the two scratchpads number their banks and words differently). The host interface clears ``ARM`` at that clock edge and records ``ECC_INJECT_LOC``, unless an APB write of ``ECC_INJECT`` commits at the same edge, which wins. A position above 71, or codeword 2 or 3 in the activation scratchpad, sets no mask bit, and the injection is still taken. Initialization writes bypass the injection.

Initialization
~~~~~~~~~~~~~~

The initialization engine of each scratchpad's ``kb_ecc_write`` is a word counter that starts at 0 when reset is released and writes the all-zero codeword into that word of every bank at once, one word per cycle. The weight scratchpad finishes after 512 cycles and the activation scratchpad after 1,024. Each drives its ``init_busy`` output from a flop that is set by reset and cleared after the last write. The host interface shows the OR of both as ``STATUS.ECC_INIT``, and the command processor's fetch unit raises no descriptor read while either is set. The bank ports therefore see no DMA write and no compute read during initialization, and the engine needs no arbitration. It does not run again after an abort, an error drain or ``ERR_CLR``.

Decoders
~~~~~~~~

The activation scratchpad decodes per bank pair. Bank p of buffer 0 and bank p of buffer 1 form pair p, and the lanes of one read take distinct banks of one buffer, so a pair serves at most one lane. Each pair selects the data and check words of the buffer that the read registered and corrects them in two decoders, eight in all. Each lane then takes its pair's corrected word through a one-hot select registered with the read, which is zero for a lane without a read, so such a lane returns zero and reports nothing. The corrected words are registered at the end of the cycle after the read, P + 1 in the sampler timing, and reach the interpolator's stage-1 register in P + 2. The weight scratchpad has four decoders on the word of the bank that the feeder read, and the corrected word goes into the feeder's bank-read register. A weight cycle reports only when the feeder issued a read in the cycle before.

The path from the RAM output through the multiplexers, the syndrome trees, the column match and the correcting XOR takes most of a cycle after the RAM's read access (about 0.8 ns of logic at the slow corner in synthesis). Laid out alone, the activation scratchpad could not deliver the corrected words to its outputs within the port budget in the read cycle, whatever the order of multiplexers and decoders (section "Layout by unit" of the synthesis and layout notes), so its output register was added and every fixed latency behind the sample queue moved by one cycle: the gather buffer's read stage and line RAM read, the pop-to-array latency of the sampler (now four cycles), the feeder's copy latency, the host interface's ``PERF_MAC`` lag and the drain's quiet cycles. The accumulator hazard distances are unchanged, because every step moves by the same cycle. The weight scratchpad's corrected word still reaches the feeder in the cycle after its read.

Error events
~~~~~~~~~~~~

Each scratchpad reduces its decoders' flags in the decode cycle to one event per cycle (``kb_ecc_event_t``) and registers it, so the event is seen in the cycle after the decode. The event carries:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Content
   * - ``ce``
     - At least one codeword of the cycle was corrected
   * - ``ce_count``
     - The number of corrected codewords of the cycle, up to 8 in the activation scratchpad and 4 in the weight scratchpad
   * - ``ce_loc``
     - Bank, word and codeword of the corrected codeword in the lowest bank, then the lowest codeword
   * - ``ue``
     - At least one codeword of the cycle was uncorrectable
   * - ``ue_loc``
     - Location of the uncorrectable codeword in the lowest bank, then the lowest codeword
   * - ``drain``
     - The read was issued while the command processor's drain signal ``cmd_all_abort`` was high

The scratchpad registers ``cmd_all_abort`` (``cmd_spad_draining_i``, ``cmd_wspad_draining_i``) with each read and carries it to the event, so the tag belongs to the read and not to the cycle of the report. A read issued in the last cycle of a drain is tagged even though its event arrives after the clear.

``kb_top`` feeds both events to ``kb_host_if`` and ``kb_cmd_proc`` and both ``init_busy`` outputs to both units. The host interface registers ``ecc_ce_o`` as the OR of the two ``ce`` flags and ``ecc_ue_o`` as the OR of the two ``ue`` flags, so a fault output is high in the cycle after the event and for one cycle per event cycle, also for reads tagged ``drain``. Both flops are reset low.

The host interface sets the sticky bits of ``ECC_STATUS``, writes a free location register from the activation event before the weight event, adds ``ce_count`` to each half of ``ECC_CE_COUNT`` with saturation, and sets ``INT_STATUS.ECC_CE``. An event in the cycle of an ``ECC_CLR`` write is applied after the clear, so it wins. Reads of the event registers see an event from the cycle in which its fault output is high.

The command processor takes a ``ue`` event whose ``drain`` bit is clear as a read error of its own kind. It enters the error priority with the DMA's AXI errors, in the order AXI error, activation (0x23), weight (0x24), then the walker's descriptor errors and the ROI record error. The error is registered like the DMA's error flag, so ``cmd_all_abort`` rises in the cycle after the event, which is the cycle in which ``ecc_ue_o`` is high and at most two cycles after the read data left the RAM. From there the drain, the clear and the halt are those of an AXI error, with the index of the oldest descriptor not yet completed. A tile's last read is followed by at least the three-cycle pop-to-array latency, the accumulator write, the completion of its COMPUTE and the whole POST before any store of the tile is issued, so the drain is under way long before any byte computed from the word reaches the store stream. Events whose ``drain`` bit is set are ignored by the command processor and reported by the host interface only.

Scratchpad ports
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - Port of ``kb_act_spad`` (``kb_wgt_spad``)
     - Dir
     - Function
   * - ``cmd_spad_draining_i`` (``cmd_wspad_draining_i``)
     - in
     - ``cmd_all_abort`` of the command processor, registered with each read
   * - ``host_spad_inject_i`` (``host_wspad_inject_i``)
     - in
     - Pending injection, ``kb_ecc_inject_t``
   * - ``spad_host_inject_taken_o`` (``wspad_host_inject_taken_o``)
     - out
     - Injection taken by a DMA write, with its location, combinational in the cycle of the write
   * - ``spad_all_ecc_event_o`` (``wspad_all_ecc_event_o``)
     - out
     - Registered event of the decode cycle, ``kb_ecc_event_t``
   * - ``spad_all_init_busy_o`` (``wspad_all_init_busy_o``)
     - out
     - Registered, high from reset until the last initialization write

Two clients
-----------

The command processor serves two clients, each with its own ring, registers and interrupt, and runs the work of one of them at a time. The client arbiter (``kb_cmd_client``) keeps everything that belongs to a client: RING_HEAD, the halt, the abort of a client that does not own the block, the done, error and abort events, and one context (a valid bit and the walker's resume position). Fetch, decode, walker, queues, scoreboard and drain are shared, and only the owner has work in them. The compute pipeline and the DMA know nothing of clients.

Ownership
~~~~~~~~~

Where the interface specification has no owner (after reset, after a drain, and after a switch that left neither client with work), the last owner stays parked: it has nothing in flight, and the fetch index stays at its head. When clients get work, the higher priority is chosen, client 0 on a tie. A parked owner that is chosen takes the block back in the cycle in which its work is seen, so a single client fetches in the same cycle as in release 1.0. The other client is reached through a switch, a few cycles later. Neither is chosen while the scratchpads initialize. An owner that is not parked keeps the block until it yields to the other client under the rules of the interface specification, or until a drain ends.

A yield is seen in one cycle and acts from the next. From then on the walker's enable and the fetch's enable are low, the fetch hands no descriptor to the decoder (so no level-table or codebook read starts), and the walker is asked to cut when preemption is enabled and the other client has strictly higher priority. A layer that starts in the cycle in which the yield is seen runs on and is cut or completes. Once the walker has stopped, the record fetch raises no further reads. The wait for idle ends in the first cycle in which the walker is idle, the scheduler's queues and expected completions are empty, the fetch has no read requested or outstanding, no read is offered on the descriptor port and the DMA is idle. The switch clear follows in the next cycle. It is the drain's clear without ``cmd_all_abort``, so every unit returns to its reset state, and it changes no status and raises no event. Ownership then passes to the other client if it has work, else stays with the owner if it has work, else the owner is parked. A switch away from a parked owner ends with the client of higher priority that has work, client 0 on a tie.

The fetch unit offers its descriptor to the decoder only while the owner does not yield and no drain runs, and the decoder raises its ready whenever it is idle and holds no decoded layer, whatever the valid. A descriptor is taken only in a cycle in which both are high. The fetch unit starts the level-table or codebook read in that cycle, and the decoder copies the descriptor in the next, while the fetch unit still holds it, because the next descriptor read can write the register no sooner than two cycles later. A descriptor whose valid was withdrawn stays in the register until it is handed over or a clear drops it. ``make test-cmd-decode`` plays the fetch unit, withdraws valids at a held layer, during a decode and in the cycle pattern of a switch, and requires every offered layer to be the next descriptor handed over.

An error or an abort of the owner during the wait abandons the switch. The drain runs as in release 1.0 and reports to the owner, which is parked at its end, unless it aborts in that very cycle and a second drain starts. An abort of a parked owner, or of the owner in the cycle of a switch clear, is handled at once, as the abort of a client that does not own the block.

A ring write of the owner is accepted only while it is not busy, but a descriptor may still wait in the fetch or the decoder when ENABLE is clear. Such a write therefore runs a switch (the wait is then immediate), which drops the prefetched descriptors and loads the fetch index from the new head. A ring write of any other client resets that client's head only.

Context
~~~~~~~

A cut of the owner's layer sets its context from the walker's position, unless the owner is aborted or a drain runs in that cycle. The context is cleared when the owner's next layer starts (the walker takes the position with the start), by an abort of the client, by the end of a drain of the owner and by reset. The walker's resume input is the owner's saved position while its context is valid and zero otherwise. A held context counts as work and keeps the client busy, and the walker may start the resumed layer while ENABLE is clear. In that case the fetch is given a tail one past the head, so it reads the held descriptor alone.

The error code and ROI of a drain are held once, in the drain, and appear in the status of both clients. Only the owner's status carries the error event that the host interface records. The abort of a client that does not own the block shows ABORTING and BUSY and raises its abort event in the cycle after the write, and its context is cleared with the write.

Checkers and proofs
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Checker
     - Assertions
   * - ``kb_cmd_client_chk``
     - Ownership changes only at a switch clear, an owner is parked only by a switch clear or the end of a drain, and a parked owner takes the block back only with work and the priority. A switch clear comes only after a cycle of idle, outside a drain. A yielding or parked owner starts no layer and reads no new descriptor. A cut comes only while asked for and only toward a client of strictly higher priority. A context is set only by a cut of its client, never twice, and cleared by the start that uses it. The resume position at a start is the saved one, or zero without a context. An abort of a client that does not own the block is reported in the next cycle. While a client of strictly higher priority has work and preemption is enabled, at most three unit boundaries (layer starts, cuts and walker stops) pass outside drains before it owns the block.
   * - ``kb_cmd_proc_chk``
     - Every instruction that the walker hands over belongs to the owner, which keeps the block until all of it has completed or been cleared. A switch clear finds the walker idle, nothing outstanding and the DMA idle. A ring write of a client that does not own the block leaves the fetch's index, descriptor slot and outstanding read alone.
   * - ``kb_cmd_fetch_chk``, ``kb_cmd_decode_chk``
     - A descriptor is taken only when the fetch unit's valid and the decoder's ready are high together, and the valid is never high during a yield or a drain. The decoder's ready is high exactly when it is idle and holds no layer, it leaves idle only on a take, and the descriptor is unchanged in the check step that follows. An offered valid stays until taken unless the hold, a drain or a clear withdraws it, and the descriptor in the slot stays until it is taken or cleared. A level-table or codebook beat comes only while the decoder waits for one.
   * - ``kb_cmd_sched_chk``
     - The scoreboard takes no load completion while the drain stops the scheduler, its first cycle included.

``make formal-cmd_client`` proves the arbiter with a ring of 8 entries and a 4-bit resume position. The walker, the drain and the idle signals are free inputs of the environment, bounded to three cycles for a walker that has been asked to cut, for the wait after it stops, and for a drain. The job proves that the two clients' work never overlaps, that a switch clear comes only at idle, that each context is set by one cut and used by one start with the saved position, and that a client of strictly higher priority is granted within ten cycles outside drains and the scratchpad initialization.

Activation scratchpad mapping
-----------------------------

Pixel (x, y) of channel group g, in window coordinates, is held in bank {buffer, y[0], x[0] xor g[0]} at word g x plane + (y >> 1) x half_width + (x >> 1), where half_width = ceil(window width / 2) and plane = ceil(window height / 2) x half_width for the layer. The four corners of any sample fall into four different banks, and the two groups that an INT4 step reads fall into two different banks. The mapping is the function ``kb_act_map`` of ``kb_pkg``, which both the DMA and the address generator call.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Storage
     - Size
     - Organization
   * - Activation scratchpad
     - 128 KiB
     - 8 single-port banks of 1024 x 128 bits, each with a 1024 x 16-bit check array
   * - Weight scratchpad
     - 32 KiB
     - 2 single-port banks of 512 x 256 bits, each with a 512 x 32-bit check array
   * - Accumulator
     - 32 KiB
     - 2 buffers x 2 banks of 64 x 1024 bits
   * - Offset buffer
     - 8 KiB
     - 2 x 256 x 128 bits, each of four 32-bit lanes
   * - Sample queue
     - 7 KiB
     - 512 entries in a 1R1W memory
   * - Replay RAM
     - 4 KiB
     - 256 x 128 bits in a 1R1W memory, one pass of two 16-channel samples per pixel
   * - Gather line RAM
     - 2 KiB
     - 4 x 32 x 128 bits in eight 64 x 64 register files. These instances lower the wrapper's flop limit to 2,048 bits, because as flops they would take a large part of the standard-cell area

Every memory sits behind the ``kb_ram_sp`` or ``kb_ram_1r1w`` wrapper, which maps arrays above 4,096 bits onto the ASAP7 SRAM macros and smaller ones onto flops. Two-port arrays map onto the 64 x 64 and 32 x 46 register files. The 128 x 64 register file is not used, because its M4 supply stripes end closer to its pins than the M4 spacing rule allows and no route to it is clean. Only the two scratchpads carry a code. The interface specification lists every other memory, with the effect of an upset in it, in its section "Unprotected memories".
