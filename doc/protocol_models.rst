Protocol models
===============

The gather buffer and the buffer scoreboard are the two places where requests of independent units meet on shared state, so their protocols are model-checked with Murphi models in ``dv/protocol/``. The models are written at the smallest sizes at which requests collide. Each one explores every reachable state, checks its invariants in every state and its assertions in every transition, and proves that from every reachable state the system can drain. A message or event that the receiving state does not expect is an error. Each model also carries cover points for the collisions it was written for, and a cover point that is never reached fails the run.

``make model`` translates each model with rumur, compiles the verifier with ``-O2 -mcx16`` and runs it from an empty folder below ``$(BUILD)/protocol/``. A run fails when the verifier reports an error, leaves a cover point unreached, or does not finish within 300 s. ``make model`` runs outside CI.

Results
-------

Measured by ``make model`` on an 8-core machine, once with no other load and once beside other builds (load average about 14). The times are the verifier's wall-clock times, without translation and compilation.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 14 32

   * - Model
     - States
     - Time, idle
     - Time, loaded
     - Result
   * - ``gather_msgs.m``
     - 177,717
     - 2 s
     - 4 s
     - no error, 6 of 6 cover points reached
   * - ``gather_pipe.m``
     - 90,293
     - 26 s
     - 48 s
     - no error, 4 of 4 cover points reached
   * - ``scoreboard.m``
     - 469,170
     - 102 s
     - 135 s
     - no error, 4 of 4 cover points reached

Most of the scoreboard's time is spent in the liveness proof, which is single-threaded. On a 2-core machine the three runs are expected to stay within the limit, but this has not been measured.

Gather message model
--------------------

``gather_msgs.m`` describes the gather buffer and the DMA's gather reads as atomic message handlers. The address generator enters hits and misses into the in-order sample queue. A miss takes a slot and looks up each of its lines in the line table. It merges onto a line that is allocated, outstanding or held, and otherwise allocates a table entry. The gather sends a request for each new entry to the DMA, which issues a read on a free ID. Memory returns two beats for each read, in any order between IDs, each carrying the line's address as its data. The gather writes them into the entry, and the entry is held after its last beat. The head of the queue leaves when it is a hit or when all its lines are held. Its release drops one user from each of its lines, and a line whose user count falls to zero is freed.

An abort or an error response stops allocation, requests and release. Requests not yet issued on the bus are dropped, and beats of issued reads are discarded. The gather clears its slots, table and queue only after the last issued read has returned its last beat. The block then halts until software clears it. The reads on the bus belong to memory and are not touched by the clear.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - Slots
     - 2
   * - Line table entries
     - 2
   * - Read IDs for gather lines
     - 2
   * - Line addresses
     - 3 rows, a miss needs row y or rows y and y + 1
   * - Sample queue
     - 3 entries
   * - Beats per line
     - 2
   * - Aborts and error responses
     - 1 in a run

Checked in every state or transition:

- no two table entries that are in use hold one line, and a waiting entry has exactly one request or read in flight,
- a beat arrives only for an outstanding line, carries that line's data, and is counted once,
- samples leave in the order in which they entered (checked with order tags),
- a released miss finds both lines held with their own data,
- a line's user count equals the number of slots that name it, and a slot never names a freed line,
- every miss in the queue owns exactly one slot,
- liveness: from every state, a state with an empty sample queue can be reached.

Decisions taken in the model:

- A miss takes its slot and all its new entries in one step, or waits without taking any of them.
- A line whose corners are all outside the image or all of zero weight is not fetched, so a miss needs one or two lines. Two-line misses are a subset of the behaviour checked.
- A freed line is not kept for later samples. A sample that needs it again allocates it again.
- A hit waits behind the misses ahead of it in the queue.
- The fault budget of one abort or error in a run keeps the liveness proof honest: once the budget is spent, every state must drain without an abort.

Left out: the merge of lines across channel groups, the scratchpad read of hits, bulk loads competing for read IDs, and reset (the AXI side is reset with the block, so reset clears everything at once).

Gather pipeline model
---------------------

``gather_pipe.m`` describes the gather's lookup and allocation as a pipeline in which one rule firing is one clock edge. Every next value is computed from the state at the start of the cycle. Stage 1 compares the sample's lines with the table. Stage 2 allocates or merges, takes a slot, writes the table, pushes the requests of new lines into the request FIFO and enters the sample into the queue. In the same cycle the DMA takes one request onto an idle ID, one beat may return, and the head of the queue may leave. The environment chooses each cycle's input (nothing, a hit, or one of five misses), the returning beat and whether the interpolator is ready.

The pipeline has exactly the stall and the bypasses listed in rules 6 to 12 below. Order tags count the samples ahead of each sample, so a sample must carry tag zero when it leaves.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - Slots, line table entries, read IDs
     - 2, 2, 2
   * - Line addresses
     - 3 rows, one- and two-line misses
   * - Sample queue
     - 2 entries after stage 2
   * - Beats per line
     - 2
   * - Request FIFO
     - 2 entries

It checks the invariants of the message model, and also that no line has two requests or reads in flight, that stage 2 merges only onto an entry that holds the same line, and that no entry in use is left without users. Its liveness property is that from every state the queue can become empty or its head can leave.

Two decisions were needed. The sample right behind an allocating sample sees the new entry through a bypass, and a match registered in stage 1 is dropped in stage 2 when its entry has been freed in between. Without the bypass the second of two back-to-back misses on one line requests the line again. Without the second rule a sample whose line is freed in the cycle of its lookup merges onto a free entry, which stage 2 can hand to another line in the same cycle.

Left out: abort and error clear (covered by the message model), stage-2 stalls other than for slots, entries and queue space, and the scratchpad read path.

Scoreboard model
----------------

``scoreboard.m`` describes the command processor's buffer scoreboard with two deformable tiles in flight. A walker emits a fixed program of 15 instructions per tile in program order into six in-order queues of two entries: three LOAD queues (activations, weights, parameters and offsets), COMPUTE, POST and STORE. It waits when the target queue is full, and it can end the layer at a tile-pair boundary. The program repeats with a lap bit, so every buffer is reused.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Step
     - Queue
     - Buffer roles (tile t uses A and P of its parity)
   * - 0
     - LOAD activations
     - A only writer
   * - 1
     - LOAD weights
     - W0 only writer (offset convolution)
   * - 2
     - COMPUTE
     - A reader, W0 last reader, C0 only writer
   * - 3
     - POST (offset mode)
     - C0 last reader, O only writer
   * - 4
     - LOAD parameters
     - P only writer
   * - 5, 7, 9
     - LOAD weights
     - W1, W0, W1 only writer (three chunks)
   * - 6
     - COMPUTE
     - A and O reader, W1 last reader, C0 and C1 first writer
   * - 8
     - COMPUTE
     - A and O reader, W0 last reader, C0 and C1 writer
   * - 10
     - COMPUTE
     - A, O and W1 last reader, C0 and C1 last writer
   * - 11, 13
     - POST
     - C0 (C1) last reader, P reader (last reader), word stream to the store
   * - 12, 14
     - STORE
     - takes the stream of the POST before it

A queue head is issued when every buffer it names allows its role at once. The first writer's transition to FILLING happens at issue. Completion events follow the units that touch the buffer last: a load's last beat written, the scratchpad's last read of A, the address generator's last read of O, the feeder's last read of W, the accumulator's last write of C, and the post-processor's last read of C and P and last write of O. COMPUTE and POST may hold two instructions at once, LOADs and STORE one.

The model holds a shadow of every buffer: the first writer whose data it holds, whether the fill is complete, and how many reads of that data the program still has to make. It checks that no reader is issued or reads before the fill is complete, that no first writer is issued while reads of the old data are pending, that every role and event refers to the fill it belongs to, and, as liveness, that from every state the walker can end the layer and every instruction complete.

Decisions taken in the model:

- The sequence number of a buffer is one bit, toggled by every first writer and compared by every other role. In this model it never decides an issue: a copy without the comparison reaches the same 469,170 states with no error, because the in-order queues and two instructions in service per engine already keep every role on its own fill. It is kept as a guard for deeper engine queues.
- Completion events of one buffer kind are posted in program order within an engine.
- In a COMPUTE the last offset read precedes the last activation read, and the last write of each C buffer follows the last A and O reads. The weight read may end after the first C buffer's last write of a pair, but not after the last one.
- The offset convolution accumulates into C0, and the deformable pair into C0 and C1.
- A POST's word stream completes only while its STORE is in service, and the STORE completes after the whole stream.

Left out: the parameters of the offset-mode POST, offsets loaded from memory, input-channel slices, layers of other modes, fences, abort and error clear, and the write responses of stores.

Planted faults
--------------

Each model was run with one rule broken in a copy outside the source tree, to show that its checks report the fault. The committed models are unchanged. The state count at which the error is found varies from run to run, because the verifier explores with several threads.

.. list-table::
   :header-rows: 1
   :widths: 18 42 30 10

   * - Model
     - Fault
     - Reported
     - States explored
   * - gather_msgs
     - the clear after an abort does not wait for issued reads
     - invariant "one read per waiting line"
     - 715
   * - gather_msgs
     - the lookup ignores lines that are still outstanding
     - invariant "line requested once while needed"
     - 17
   * - gather_pipe
     - no bypass from stage 2's allocation into stage 1
     - invariant "line requested once while needed"
     - 245
   * - gather_pipe
     - stage 2 keeps a match on an entry freed since the lookup
     - assertion "merged onto a line that holds another row"
     - 9,646
   * - scoreboard
     - every reader frees the buffer, not only the last reader
     - invariant "free buffer has no pending reads"
     - 107
   * - scoreboard
     - an activation load sets READY when issued, not at its last beat
     - invariant "ready buffer holds complete data"
     - 4

Rules for the design
--------------------

These rules came out of the models and are needed by the RTL.

Gather buffer, messages:

1. A miss takes its slot and every new line entry in one step. When a slot or enough free entries are missing it waits and takes nothing.
2. A line is shared while its entry is allocated, outstanding or held. This includes the sample right behind the one that allocated it, before its request has left.
3. A line entry counts its users. The release of a sample removes one user from each of its lines, and an entry is freed when its count reaches zero. A freed line is not kept.
4. A line is held only after its last beat has been written, and a miss leaves the queue only when all its lines are held. Samples, hits included, leave in the order in which they entered.
5. On an abort or an error response, allocation, line requests and release stop, and requests not yet issued on the bus are dropped. Beats of issued reads are discarded. Slots, line table and sample queue are cleared only after the last issued read has returned its last beat, because a line tag must not be reused while a read carrying it is on the bus.

Gather buffer, pipeline:

6. Stage 1 compares each line of the sample with every entry in use at the start of the cycle and registers the matching entry, if any.
7. When stage 2 allocates an entry in a cycle, stage 1's result for the same line in that cycle is that entry (allocation bypass).
8. Stage 2 drops a registered match whose entry is free at the start of the cycle and allocates the line instead.
9. An entry or slot freed by a release is available to stage 2 from the next cycle.
10. When a sample merges onto an entry in the same cycle as a release removes a user from it, the count becomes count + merges - releases, and the entry is freed only if that is zero.
11. Stage 2 advances only when a slot, enough free entries for its new lines and a place in the queue are all available at the start of the cycle. Otherwise stages 1 and 2 hold, and stage 1 repeats its lookup every cycle.
12. The requests of new lines enter the request FIFO in the cycle of allocation. The FIFO has one place for each line entry, so it never overflows. A line's data can be released from the cycle after its last beat, and an ID freed by a last beat takes a new read from the next cycle.

Scoreboard:

13. A queue head is issued only when every buffer it names allows its role in the same cycle. A first writer needs FREE and sets FILLING at issue, a later writer needs FILLING, and a reader needs READY, each with the sequence number it carries.
14. Each buffer carries a one-bit sequence number, toggled by its first writer. With two instructions in service per engine it never decides an issue. A design that lets an engine hold more instructions must be checked again with this model at that depth.
15. Completion events of one buffer kind are reported in program order by each engine. Only a last writer's event sets READY and only a last reader's event frees.
16. A LOAD sets READY when its last beat has been written. A COMPUTE frees A at the scratchpad's last read, O at the address generator's last read and W at the feeder's last read, and sets C READY at the accumulator's last write. A POST frees C and P at its last reads, and an offset-mode POST sets O READY at its last write.

Tests from the models
---------------------

Every counterexample of a planted fault is a case for the gather unit test or the top-level tests:

- two misses on the same line back to back, with and without a hit between them,
- a miss whose line is freed by a release in the cycle of its lookup,
- a merge and the release of the line's last other user in the same cycle,
- an abort and an error response with line reads outstanding, followed by a new layer whose lines reuse the freed entries,
- a second tile's window load while the first tile's deformable chunks still read the other activation buffer, with chunk counts that exercise first writer, writer and last writer.

Checks on the gather buffer
---------------------------

Every gather rule above is checked on the RTL of ``kb_gather`` and ``kb_gather_miss``, by the concurrent assertions of their bound checkers (``kb_gather_chk`` and ``kb_gather_miss_chk``, on in every unit and top-level test) and by the unit testbench of ``make test-gather``. That testbench drives ``kb_gather`` with its own scratchpad and memory models and predicts from the line addresses alone which lines must be requested, so a request that is missing or repeated fails a test even where no assertion fires. The top-level tests do not yet run deformable layers, so the gather rules are exercised only by the unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - Rule
     - Checked by
     - Not covered
   * - 1
     - ``a_slot_taken_free``, ``a_alloc_free_entry`` and ``a_users_equal_slots`` (a partial take leaves a user count that differs from the slots naming the entry). ``gather.table_full`` fills the 32 slots and both line pools together, and the cover points for full slots and full entries are counted.
     -
   * - 2
     - ``a_request_once`` (no second request of a tag before its entry is allocated again), ``a_one_entry_per_line``, and the testbench's count of requests per line. ``gather.duplicate_lines`` shares outstanding lines, ``gather.merge_held_lines`` shares lines that have arrived and are held.
     -
   * - 3
     - ``a_users_equal_slots``, ``a_slot_lines_live``. The testbench expects a new request for a line that is needed again after its last user left.
     -
   * - 4
     - ``a_release_held``, ``a_pop_when_ready``, ``a_pop_needs_lines`` and ``a_pop_in_order``. The testbench checks the order of samples at the queue output and at the interpolator input, and every corner word that a hit or a miss delivers.
     -
   * - 5
     - ``a_response_on_bus`` and ``a_response_once`` fail on a beat of a tag that is not on the bus, which is what a clear before the last beat would cause. ``gather.abort_outstanding`` drops the beats as the DMA does in a drain, ``gather.clear_after_responses`` lets every outstanding beat arrive before the clear, and both then run a new stream over the freed entries.
     - The gather buffer does not stop allocation and release itself. In a drain the DMA holds the line request port not ready and forwards no beat, so lines allocated then stay waiting until the clear. The stop of allocation is therefore not checked in the RTL, and an error on a gather line at the top level has not been run.
   * - 6
     - ``a_one_entry_per_line`` fails when a lookup misses an entry in use.
     -
   * - 7
     - ``a_request_once`` and the cover point ``c_bypass``. ``gather.duplicate_lines`` has two misses on one line back to back, and ``gather.model_cases`` requires the bypass to have been taken.
     -
   * - 8
     - ``a_alloc_free_entry`` and ``a_users_equal_slots``. ``gather.model_cases`` requires a registered match dropped because its entry was freed.
     -
   * - 9
     - By construction: slot and user state are registers written at the release.
     - No assertion of its own.
   * - 10
     - ``a_users_equal_slots``. ``gather.model_cases`` requires a merge and a release of the same entry in one cycle.
     -
   * - 11
     - ``a_slot_taken_free``, ``a_alloc_free_entry``, and the cover points for full slots and entries.
     -
   * - 12
     - ``a_request_once``, ``a_no_tag_reuse_on_bus``, and ``a_request_room`` (a new line always finds a place in its request FIFO). A miss is released only from the cycle after its last beat (``a_alloc_without_beats``, ``a_release_held``).
     - The reuse of a read ID in the cycle after its last beat belongs to the DMA and is checked there.

The counterexamples of the planted faults map onto these cases:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Test on the RTL
   * - Two misses on one line back to back, with and without a hit between them
     - ``gather.duplicate_lines``
   * - A miss whose line is freed by a release in the cycle of its lookup
     - ``gather.model_cases`` (freed match dropped, counted in the random tests)
   * - A merge and the release of the line's last other user in the same cycle
     - ``gather.model_cases`` (merge with release)
   * - An abort or error response with line reads outstanding, then a new stream reusing the freed entries
     - ``gather.abort_outstanding`` and ``gather.clear_after_responses``. An error and an abort reach the gather buffer as the same clear. The top-level case is not run.
   * - A window load of a second tile while the first tile's deformable chunks read the other buffer
     - Not run, because deformable layers do not run at the top level yet.

The gather buffer also reports the stall causes of the performance counters. In a cycle without a pop exactly one of ``empty``, ``miss``, ``weight`` and ``hazard`` is set, in that order of precedence, and none in a cycle with a pop (``a_stall_onehot`` and the assertions that follow it). A cycle of ``cmd_all_clear_i`` counts as empty.
