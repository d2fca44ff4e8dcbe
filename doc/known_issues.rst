Known issues
============

This list holds every test that fails, every target that is missed and every
feature that is not built yet, with its reason. Work may land with entries
here. A release has none of the feature or corruption entries.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage, formal and mutant targets
     - Not built yet. They join CI once every unit runs at the top level.
   * - make pnr and power with VCD activity
     - Not run yet.
