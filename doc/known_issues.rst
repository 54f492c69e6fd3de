Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason. A release has all its features and no known
data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Post-processing (thresholds, pooling, packing, SCORE, candidates) is
       not in the repository, so the top level does not elaborate.
     - The unit is still being written.
   * - No job runs end to end at the top level, and the three performance
       targets are not measured.
     - The top level needs every unit.
   * - The tests of the design review findings marked planned do not exist.
     - They need the top level.
   * - ``make coverage``, ``make formal``, ``make mutants`` and ``make pnr``
       do not exist.
     - They join once every unit runs at the top level.
