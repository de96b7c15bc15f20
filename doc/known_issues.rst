Known issues
============

Each line is a failing test, a missed target or a feature not yet built, with its reason. A test named here in double back-quotes does not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - item
     - reason
