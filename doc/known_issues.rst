Known issues
============

This list holds every failing test, missed or unmeasured target and feature not yet built, one line each with its reason. Work may land with entries here, but a release has none of the feature or data-corruption kind.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Reason
   * - Deformable convolution
     - The offset buffer, fractional sampling in the address generator, the gather miss slots and line table, and the replay RAM are not built yet. Deformable descriptors are decoded and checked, but their results are wrong.
   * - Depthwise convolution
     - The diagonal weight placement in the weight feeder is not built yet.
   * - Offset output and sigmoid
     - The post-processor's offset mode and sigmoid table are not built yet.

Targets not yet measured
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Reason
   * - Deformable utilization of 75% and 65%
     - Deformable layers do not run yet.
   * - Sampler accuracy at the top level
     - Only the interpolator's own testbench measures it so far.
   * - Area share of the sampler at most 15%
     - Not measured by ``make synth`` yet.
   * - Layout sign-off (``make pnr``)
     - Not run yet.
   * - Line and branch coverage of 90%, formal proofs
     - These CI stages start once every unit runs at the top level.
