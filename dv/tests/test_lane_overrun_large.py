"""Lane overrun after a close on the large build."""

import pyuvm

from fsymodel import records as R

from lane_edges import FIRST, LANE, OverrunTest

BUILDS = ["large"]

# A 26-beat frame keeps a lane's completions 26 cycles apart, so a lane holds two only when it
# runs a frame ahead. Lane 5 sends 1005 and 1006 back to back, and lanes 0 to 4 wait 28 cycles
# idle and send 1005 21 cycles behind their usual slot
CLOSE = 206


class LargeCloseTest(OverrunTest):
    """Frame 1005's window closes in cycle 206 and takes the older of lane 5's two completions.

    Lane 5 completes 1005 in cycle 179 and 1006 in cycle 205, so the window takes 1005 as
    SKEWED and lane 5 holds 1006. HEADER moves lane 5's header of 1007 around that close.
    """

    SHAPE = "close_large"
    SHARE = 0
    MOVED = FIRST + 7

    def check_model(self, expected, base):
        window = next(r for r, _, _ in expected.frames if r.frame == FIRST + 5)
        assert (window.close - base, window.handover - base) == (CLOSE, CLOSE), \
            f"the model closes frame {window.frame} in {window.close - base} and hands it over " \
            f"in {window.handover - base}"
        assert window.lane_code[LANE] == R.LANE_SKEWED, f"lane {LANE} code {window.lane_code[LANE]}"


@pyuvm.test()
class test_overrun_large_header_after_close(LargeCloseTest):
    """Lane 5's header of 1007 in cycle 207, the cycle after the close, is no overrun."""

    def check_model(self, expected, base):
        super().check_model(expected, base)
        assert not expected.stats["lanes"][LANE]["overrun"], "the model counts an overrun on lane 5"


# Sweep lane 5's header of 1007 from the close to 4 cycles after it
for header in (206, 208, 209, 210):
    name = f"test_overrun_large_close_header_{header}"
    globals()[name] = pyuvm.test()(type(name, (LargeCloseTest,), {
        "HEADER": header, "__doc__": f"Lane 5's header of 1007 in cycle {header}, close in {CLOSE}."}))
