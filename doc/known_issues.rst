Known issues
============

This list holds every test that fails, every target that is not met, every feature not yet built and every
weakness found by a probe or by reasoning. Each entry gives its reason. An entry leaves the list only when the
test that shows it passes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Region pairing of real tracks at the default slope tolerance
     - A track whose stereo image is offset by a fraction of a wire often selects a different pattern in the two
       superlayers. In 20,000 model cases the two pattern indexes differed by 2 or more in 42% of pairs, so about
       that share of real pairs fails at the default tolerance of 1. The model's generator uses whole-wire
       offsets and does not show it. Raising ``SLOPE_TOL`` recovers the pairs at the cost of more candidates.
