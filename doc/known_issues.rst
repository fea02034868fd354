Known issues
============

This list holds every failing test, missed or unmeasured target, feature not yet built and known weakness, one line each with its reason. Work may land with entries here, but a release has none of the feature or data-corruption kind.

Failing tests
-------------

No test of ``make test`` fails. ``dv/known_failures.txt``, which excuses a listed failure in CI, is empty.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Coverage and formal stages of CI
     - Every unit now runs at the top level, so CI is due to add line and branch coverage (90%) and formal proofs of ordering, ownership and progress. Neither stage is declared yet, and ``make coverage`` and ``make formal`` fail with that message.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Timing at 2.5 ns in synthesis of the whole design
     - Missed. The worst setup slack is -201 ps with an ideal clock and +2 ps by the synthesis layout estimate (``make synth``). The accumulator's read-modify-write, the old worst path, was rebuilt with its read two cycles ahead of its write, and the multiply, post-processor and DMA paths were restructured. The paths that still fail, with their best figures:

       - the walker's tile base in ``kb_cmd_proc``. The tile, slice and weight addresses are stepped over two cycles, the low half with a registered carry and then the high half, and the store address adds its carry when the store is taken. The last output-channel group and the unit kind are registered with the offset phase. ``make synth`` gives -30.6 ps at worst in the unit, at the top bit of both halves of the offset base (``ofs_base_q[19]`` and ``ofs_base_q[39]``), from the walker's state register. Every other path in the unit is positive;
       - the miss engine in ``kb_gather``, at its line request address (-74.7 ps, ``request_addr_q``) and its address stage (-60.7 ps, ``lookup_q2``, a sum of four operands), and the ready chain from its allocation stage back through the address generator into the walker (-91.0 ps at ``walk_q`` in ``kb_tile_seq``); no attempt was made yet. The sample queue's pop is decided from registers and no longer fails, and the interpolator's worst path is +32.4 ps (``blend_weight_q1``), after its corner products were moved into the pop cycle;
       - an accumulator write-data path (-45 ps) and a DMA context write (-44 ps), which measured +365 ps and +5.5 ps in other runs. Unchanged units move by up to 270 ps between runs, because synthesis relaxes its effort across the design to the worst path.
   * - Layout of ``kb_gather``
     - ``make pnr-kb_gather`` ended with 117 router DRC violations at the pins of its register-file macros on an earlier revision. The unit's line memories and miss engine have changed since and the layout was not rerun.
   * - Layout of the whole block
     - The glue of ``kb_top`` is not laid out, so paths between units are timed only in synthesis. ``make pnr`` was last run unit by unit on a revision before the deformable path was wired in, and was not rerun.
   * - Equivalence of the whole block
     - ``make eq`` was last run unit by unit on that earlier revision. The proof of the whole ``kb_top`` netlist ended without an answer after 30 minutes.
   * - CI time of about ten minutes
     - A clean clone takes 19 minutes on an 8-core machine and about 55 minutes on two cores (the two-core figure was measured on a revision shortly before the last timing changes). Most of it is the two simulators' top-level builds and runs, and the top-level mutants, which now share one build and run one named test each.
   * - Synthesized netlist in simulation
     - The release check that the synthesized netlist passes a top-level test and leaves reset with every control output known, started from X, has not been run.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Fixed pop-to-copy latency
     - The weight feeder and the accumulator's hazard rule rely on exactly three cycles from the sample queue's pop to the array's input register. The host interface relies on it as well, because it counts a step in ``PERF_MAC`` four cycles after its pop, when the array takes it, and the command processor's drain waits three quiet cycles so that no counted step is cleared before then. The sequencer's, accumulator's and host interface's checkers assert the latency, so a change of that pipeline fails every test until all three and the drain are updated.
   * - Short passes
     - The feeder loads a block in 16 cycles and holds one shadow block, so a pass takes at least 16 cycles. Passes shorter than 16 pixels, and deformable INT4 passes shorter than 8 pixels, wait for their weights. The walker does not yet split an edge remainder across the last two tiles to avoid them.
   * - Small fenced layers
     - A chain of six fenced 1 x 1 and matrix-multiply layers of 8 to 32 pixels reaches 25.1% utilization (``perf_head_chain`` in ``make test-top-long``). Decode takes 309 cycles for the first layer and is hidden behind the previous layer for the others, but each fence exposes the weight and input loads, about 1,500 cycles per layer.
   * - Matrix multiply of 128 x 512 x 128
     - 60.6% utilization (``perf_matmul``). The sample queue is empty in 10,602 of 27,042 cycles (``PERF_STALL_EMPTY``), in gaps of 540 to 1,044 cycles while input is loaded: the 512-column input is split into two slices and reloaded for each output-channel group, and a one-row matrix uses only half of the scratchpad banks. This is a limit of the slice scheme for long rows.
   * - Deformable layers with several input-channel slices
     - The offset group of a step is counted from the slice's first channel group. No top-level test runs a deformable layer whose window needs more than one slice.
   * - Early release in pairs
     - In a pair, the activation and offset buffers are freed after the replay pass of the last block, although the live pass is their last reader. This costs up to one pass per COMPUTE.
