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
   * - ``model_accuracy_cond1000_20``
     - failing test
     - The bit-true model at condition number 1,000 and 20 dB SNR reaches
       -39.7 dB on its worst layer against the 40 dB target. The combining
       tree truncates with ``floor_shift`` and drops one bit per level, which
       leaves about 19 significant bits in the combined Gram.
   * - ``model_accuracy_cond1000_35``
     - failing test
     - Same cause at 35 dB SNR, -37.8 dB on the worst layer.
