Known issues
============

This list holds every test that fails, every target that is not met, every feature not yet built and every
weakness found by a probe or by reasoning. Each entry gives its reason. An entry leaves the list only when the
test that shows it passes or the feature is built.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Synthesis of the large build (``make synth``) and layout of the small build and of each unit
       (``make pnr``), with equivalence of the routed netlists and a gate-level test
     - These belong to the release and have not been built. The targets print "not yet built" and fail.
       Each unit's designer ran a trial synthesis at the slow corner, which is not part of any target and is
       not reported as a result.

Weaknesses
----------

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
   * - A lane whose frames jump 9 to 23 cycles earlier in one step is reported LATE on every frame
     - The testbench saw this when it moved a lane's frames earlier by 9 to 23 cycles from one frame to the
       next. Such a jump breaks the input contract's 26-cycle trailer spacing, and the window rules then find
       the lane inside a frame at every close, so it is flagged LATE and its frames are discarded instead of
       SKEWED. The other five lanes are used either way, as the requirement asks. A lane that drifts early
       within the contract is reported SKEWED (``test_lanes::test_early_lane``).
   * - The error log holds one pending entry per source
     - A second entry from the same source within about four cycles is lost and counted in LOG_STATUS even when
       the log has room. Only a burst of uncorrectable FIFO beats can cause it. The specification names a full
       log as the only cause of a lost entry.
   * - One window in flight in the aligner
     - A new window opens only after the previous frame has been released or discarded. Within the input
       contract this never delays a window. With trailers less than 26 cycles apart on most lanes a window can
       open later than the specification says.
   * - Overrun counts buffers not yet released
     - A lane's buffer taken by a window stays in use until its frame is released, so an overrun is judged on
       buffers in use rather than on completions not yet taken. The two differ only after the input contract is
       broken.
   * - The output FIFO proof is bounded
     - Frame-order conservation through the output FIFO is proved to depth 14 at a two-frame FIFO. An
       unbounded proof did not converge in 30 minutes. The aligner's order proof is unbounded.
   * - ``test_segments`` is left out of ``make coverage``
     - Its 5,000-track runs take over half an hour under Verilator with coverage. The segment path's lines are
       reached by the segment unit bench and the other top-level tests.
