Known issues
============

Each entry is a failing test, a missed target or a feature not yet built,
with its reason. A test listed here still runs in ``make test`` and its
failure does not fail the run.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
