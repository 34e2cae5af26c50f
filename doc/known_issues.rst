Known issues
============

This list holds every test that is known to fail, every target that is not
met and every feature that is not built yet. A test named in the first column
as ``NAME`` still runs in ``make test``, where it is reported as ``KNOWN`` and
does not fail the run.

.. list-table::
   :widths: 25 20 55

   * - Item
     - Kind
     - Reason
