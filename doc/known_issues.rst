Known issues
============

This list holds every failing test, missed or unmeasured target, feature not yet built and known weakness, one line each with its reason. Work may land with entries here, but a release has none of the feature or data-corruption kind.

Failing tests
-------------

No test of ``make test`` and no check of ``make formal`` is known to fail, and ``dv/known_failures.txt``, which excuses a listed failure in CI, is empty.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Coverage and formal stages of CI
     - ``make coverage`` reports line and branch coverage and the test plan's cover points from the counts that ``make test`` leaves, but it is not yet a stage of ``make ci``. ``make formal`` runs the proofs listed in the test plan, and it is not yet a stage of ``make ci`` either.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Timing at 2.5 ns in synthesis of the whole design
     - Missed. The worst setup slack is -120.0 ps with an ideal clock and +100 ps by the synthesis layout estimate (``make synth``), and every one of the 20 worst endpoints lies in ``kb_cmd_proc``, ``kb_gather`` or ``kb_tile_seq``. The accumulator's read-modify-write, the old worst path, was rebuilt with its read two cycles ahead of its write, and the multiply, post-processor and DMA paths were restructured. The paths that still fail, with their best figures:

       - the walker's tile base in ``kb_cmd_proc``. The tile, slice and weight addresses are stepped over two cycles, the low half with a registered carry and then the high half, and the store address adds its carry when the store is taken. The last output-channel group and the unit kind are registered with the offset phase. ``make synth`` gives -30.6 ps at worst in the unit, at the top bit of both halves of the offset base (``ofs_base_q[19]`` and ``ofs_base_q[39]``), from the walker's state register. Every other path in the unit is positive;
       - the miss engine in ``kb_gather``, at its line request address (-74.7 ps, ``request_addr_q``) and its address stage (-60.7 ps, ``lookup_q2``, a sum of four operands), and the ready chain from its allocation stage back through the address generator into the walker (-91.0 ps at ``walk_q`` in ``kb_tile_seq``); no attempt was made yet. The sample queue's pop is decided from registers and no longer fails, and the interpolator's worst path is +32.4 ps (``blend_weight_q1``), after its corner products were moved into the pop cycle.

     The accumulator's write data and the DMA's context write, which failed before, now pass (+288.0 ps and, for the whole DMA, +57.1 ps). The write data drives the same pin of four bank macros, and synthesis now builds that buffer tree itself. The context table is written a cycle after the read grant, and the DMA walker keeps its page compares in flops. Synthesis gives the same netlist for the same revision, but every edit redraws the whole design, so a path near zero can move by about 150 ps between revisions (``tools/README.rst``).
   * - Proof of the RAM macros
     - The RAM wrappers' macro form has no proof, because the macro models are simulation models with unknown values. Its checker assertion runs in simulation.
   * - Proof sizes
     - The DMA read path is proved with 4 read IDs instead of 16 and the miss engine with 4 slots and 4 line entries per pool instead of 32 each (``make formal``). Their shipped sizes are not proved.
   * - Layout of the whole block
     - The glue of ``kb_top`` is not laid out, so paths between units are timed only in synthesis. Every unit passes ``make pnr-UNIT`` at the last revision examined (ten of them laid out one revision earlier with the same netlist). The revisions of each unit are given with the layout results.
   * - Synthesis report of a unit taken alone
     - ``make pnr-kb_mac_array`` stops in synthesis, because the timing report of synthesis finds no endpoints by unit and fails although the unit has instances. ``kb_host_if`` stopped the same way until the report accepted a top without instances, and its layout was made from a copy with that check skipped. The netlist is written before the report, which does not bear on it.
   * - Equivalence of the whole block
     - Each routed unit is proved equal to its RTL. The proof of the whole ``kb_top`` netlist ended without an answer after 30 minutes on an earlier revision, so the glue of ``kb_top`` and the reset synchronizer are covered by no proof.
   * - CI time of about ten minutes
     - A clean clone takes 19 minutes on an 8-core machine and about 55 minutes on two cores (the two-core figure was measured on a revision shortly before the last timing changes). Most of it is the two simulators' top-level builds and runs, and the top-level mutants, which now share one build and run one named test each. The coverage counters of the Verilator tests add to this, and a clean clone has not been timed with them. On four tests of ``test-top`` they raised the run's CPU time from 29.4 s to 69.6 s (2.4 times), and they make the generated C++ of ``kb_top`` about 15% larger. ``test-top`` runs its tests one after another, so on eight cores its longer run can take CI past 30 minutes.
   * - Synthesized netlist in simulation
     - ``make netlist-sim`` runs only ``conv_smoke`` and ``deform_corner_cases`` on the synthesized netlist, and the monitor of the interpolator is not bound there. ``make netlist-xstart`` covers reset from unknown values and the first register reads. No other test was run on a netlist, and no routed netlist was simulated.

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
   * - Early release in pairs
     - In a pair, the activation and offset buffers are freed after the replay pass of the last block, although the live pass is their last reader. This costs up to one pass per COMPUTE.
   * - Depthwise weight chunks that start at an odd block
     - The feeder's path for a depthwise chunk that starts at an odd block (``group_odd``) is reached by no test of ``make test``. Its cover property in the sequencer's checker is listed as a gap of ``make coverage``, and whether the walker can issue such a chunk was not analyzed.
