Known issues
============

This list holds every test that is known to fail, every target that is not
met, every feature that is not built yet and every weakness found by a test,
a probe or by reasoning. A test named in the first column as ``NAME`` still
runs in ``make test``, where it is reported as ``KNOWN`` and does not fail the
run.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Item
     - Kind
     - Reason
