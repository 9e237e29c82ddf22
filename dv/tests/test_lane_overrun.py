"""Lane overrun around a close and a queued hand-over."""

import pyuvm

from fsymodel import records as R

from lane_edges import FIRST, LANE, OverrunTest

BUILDS = ["small"]


class HandoverTest(OverrunTest):
    """Frame 1007's window closes in cycle 150 and waits for frame 1006's release until 170.

    It takes lane 5's completion of 1007. Lane 5 completes 1008 in cycle 166 and sends the
    header of 1009 in cycle 171, the cycle after the hand-over, so it counts one completion.
    """

    def check_model(self, expected, base):
        queued = next(r for r, _, _ in expected.frames if r.frame == FIRST + 7)
        assert (queued.close - base, queued.handover - base) == (150, 170), \
            f"the model closes frame {queued.frame} in {queued.close - base} and hands it over " \
            f"in {queued.handover - base}"


class CloseTest(OverrunTest):
    """Frame 1007's window is not queued: it closes in cycle 170, 5 cycles after 1006's release.

    It takes the older of lane 5's two completions (1007, SKEWED), and lane 5 sends the header
    of 1009 in cycle 171, the cycle after that close, with 1008 held.
    """

    SHAPE = "close"
    SHARE = 0

    def check_model(self, expected, base):
        window = next(r for r, _, _ in expected.frames if r.frame == FIRST + 7)
        assert (window.close - base, window.handover - base) == (170, 170), \
            f"the model closes frame {window.frame} in {window.close - base} and hands it over " \
            f"in {window.handover - base}"
        assert window.lane_code[LANE] == R.LANE_SKEWED, f"lane {LANE} code {window.lane_code[LANE]}"


@pyuvm.test()
class test_overrun_header_after_handover(HandoverTest):
    """Lane 5's header in the cycle after the hand-over is no overrun, and its frame 1009 is received."""

    def check_model(self, expected, base):
        super().check_model(expected, base)
        assert not expected.stats["lanes"][LANE]["overrun"], "the model counts an overrun on lane 5"
        last = [r for r, _, _ in expected.frames if r.frame == self.MOVED]
        assert last and last[0].lane_code[LANE] == R.LANE_OK, \
            f"the model gives frame {self.MOVED} lane {LANE} codes {[r.lane_code for r in last]}"


@pyuvm.test()
class test_overrun_header_after_close(CloseTest):
    """Lane 5's header in the cycle after the close is no overrun, and its frame 1009 is received."""

    def check_model(self, expected, base):
        super().check_model(expected, base)
        assert not expected.stats["lanes"][LANE]["overrun"], "the model counts an overrun on lane 5"
        received = [r for r, _, _ in expected.frames
                    if r.frame == self.MOVED and r.lane_code[LANE] in (R.LANE_OK, R.LANE_SKEWED)]
        assert received, f"the model gives no frame {self.MOVED} with lane {LANE}'s data"


# Sweep lane 5's header of 1009 around the hand-over and around the close
for header in (168, 169, 170, 172, 173, 174):
    name = f"test_overrun_handover_header_{header}"
    globals()[name] = pyuvm.test()(type(name, (HandoverTest,), {
        "HEADER": header, "__doc__": f"Lane 5's header of 1009 in cycle {header}, hand-over in 170."}))
for header in (169, 170, 172, 173, 174):
    name = f"test_overrun_close_header_{header}"
    globals()[name] = pyuvm.test()(type(name, (CloseTest,), {
        "HEADER": header, "__doc__": f"Lane 5's header of 1009 in cycle {header}, close in 170."}))
