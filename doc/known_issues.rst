Known issues
============

This list holds every failing test, missed or unmeasured target, feature not yet built and known weakness, one line each with its reason. Work may land with entries here, but a release has none of the feature or data-corruption kind.

Failing tests
-------------

These tests are in the CI set of ``make test``, fail, and are listed in ``dv/known_failures.txt`` so that they do not fail CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``offset_output``
     - Offset output is not built. The command processor refuses the layer with ``ErrOpcode``.
   * - ``deform_memory_offsets``
     - Deformable convolution is not built at the top level. The layer is refused with ``ErrOpcode``.
   * - ``deform_fused_offsets``
     - As above.
   * - ``deform_groups``
     - As above.
   * - ``deform_int4``
     - As above.
   * - ``deform_corner_cases``
     - As above.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Deformable convolution
     - The miss engine (``kb_gather_miss``) and the deformable address generator (``kb_agen_deform``) exist with their own testbenches but are not yet instantiated in ``kb_gather`` and ``kb_agen``. The walker's offset-convolution and deformable phases, the paired output-channel groups, the replay RAM and the two-sample staging of deformable INT4 steps are not built. Deformable descriptors that pass every validity rule are refused with ``ErrOpcode``.
   * - Offset output and sigmoid
     - The post-processor's offset mode and sigmoid table are not built, and the offset token O is ignored by the scoreboard. Convolutions with ``out_offsets`` are refused with ``ErrOpcode``.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Deformable utilization of 75% and 65%
     - Not measured, because deformable layers do not run yet (``perf_deformable`` and ``perf_deformable_misses`` in ``make test-top-long`` fail for that reason).
   * - Sampler accuracy at the top level
     - Measured only on the interpolator alone (``make test-interp``) and on the reference model (``make test-refmodel``).
   * - Timing at 2.5 ns in synthesis of the whole design
     - Missed after two attempts. The best figure is a worst setup slack of -552 ps with an ideal clock and -45 ps by the synthesis layout estimate (``make synth`` at the default effort). The worst path is the accumulator's read-modify-write, from the MAC array's carry-save register through the 32-bit add to the RAM write data, where synthesis builds a ripple-carry chain and drives four macro pins from one full adder. A build at high effort gave -826 ps and -132 ps. A hand-written prefix adder was rebuilt into a long carry chain by synthesis and was taken out again. Every unit laid out alone meets setup and hold at both corners.
   * - Layout of ``kb_gather``
     - ``make pnr-kb_gather`` ends with 117 router DRC violations at the pins of its eight 128 x 64 register-file macros, so its sign-off is missing. The other eleven units pass.
   * - Layout of the whole block
     - The glue of ``kb_top`` is not laid out, so paths between units are timed only in synthesis. ``make pnr`` was run unit by unit, on a revision before the last sequencer and DMA changes.
   * - Equivalence of the whole block
     - Every unit's netlist is proved equal to its RTL by ``make eq``, but the proof of the whole ``kb_top`` netlist ended without an answer after 30 minutes, so the top's glue and the reset synchronizer have no proof.
   * - Synthesized netlist in simulation
     - The release check that the synthesized netlist passes a top-level test and leaves reset with every control output known, started from X, has not been run.
   * - CI time of about ten minutes
     - A clean clone takes about 20 minutes on an 8-core machine. Most of it is the 14 mutants judged by the top-level tests, each of which builds the whole design.
   * - Line and branch coverage of 90%, formal proofs
     - These CI stages start once every unit runs at the top level.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Depthwise weight over-read
     - A depthwise chunk of a single group reads its weights as a 32-byte pair, so the last chunk of a layer with an odd number of groups reads 16 bytes past the last weight vector.
   * - Fixed pop-to-copy latency
     - The weight feeder relies on exactly three cycles from the sample queue's pop to the array's copy of the shadow block. The sequencer's checker asserts it, so a change of that pipeline fails every test until the feeder's parameter is updated.
   * - Decode time
     - Decoding takes about 250 to 300 cycles per descriptor because of sequential multiplies and a divide, overlapped with the previous layer. A stream of very small layers can be limited by it.
   * - One-pixel passes
     - A pass of one pixel waits for its weights, because a block takes 16 cycles to load.
   * - Reads past the end of small arrays in the DMA
     - Synthesis warns that reads of three- and six-entry arrays in ``kb_dma_rd_arb``, ``kb_dma_rd_ctx`` and ``kb_dma_rd_out`` can index past the end, where simulation gives X and a netlist any value. The indices stay in range in every test, but the logic does not show it by construction.
   * - Abort with 16 reads outstanding
     - Bulk loads use at most 12 read IDs, so a standard layer reaches at most 12 outstanding reads. The case with 16 needs gather line reads, which do not run yet.
