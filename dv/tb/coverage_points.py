"""Functional cover points of the top-level tests."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from fsymodel import records as R

import fsy_regs as RG

LANE_CODE_NAMES = ["OK", "CRC", "TIMEOUT", "LATE", "SKEWED", "MISALIGNED", "OVERRUN", "ABSENT"]


@CoverPoint("top.lane.code", xf=lambda lane, code: code, bins=list(range(8)),
            bins_labels=LANE_CODE_NAMES)
def lane_code(lane, code):
    pass


@CoverPoint("top.window.close", bins=["all arrived", "bound", "released after floor wait"])
def window_close(reason):
    pass


@CoverPoint("top.record.kind", bins=[R.KIND_STATUS, R.KIND_TRACK, R.KIND_GAP_FIFO,
                                     R.KIND_GAP_INPUT],
            bins_labels=["status", "track", "gap by FIFO overflow", "gap by input loss"])
def record_kind(kind):
    pass


@CoverPoint("top.record.merged", bins=[True])
def merged(flag):
    pass


@CoverPoint("top.record.ecc_error", bins=[True])
def ecc_error(flag):
    pass


@CoverPoint("top.fifo.drop", bins=[True])
def fifo_drop(flag):
    pass


@CoverPoint("top.frame.track_count", xf=lambda count, overflow: "overflow" if overflow else count,
            bins=[0, 16, "overflow"])
def track_count(count, overflow):
    pass


@CoverPoint("top.frame.region_overflow", bins=[0, 1, 2])
def region_overflow(region):
    pass


@CoverPoint("top.frame.restart", bins=[True])
def restart(flag):
    pass


@CoverPoint("top.frame.late", bins=[True])
def late_frame(flag):
    pass


@CoverPoint("top.frame.lane_seq", bins=[True])
def lane_seq(flag):
    pass


ECC_STORES = ("road", "coefficient", "refinement table", "FIFO", "spy", "scrubber")
ECC_COUNTERS = {"ROAD_SEC": ("road", "single"), "ROAD_DED": ("road", "double"),
                "COEF_SEC": ("coefficient", "single"), "COEF_DED": ("coefficient", "double"),
                "POLAR_SEC": ("refinement table", "single"),
                "POLAR_DED": ("refinement table", "double"),
                "FIFO_SEC": ("FIFO", "single"), "FIFO_DED": ("FIFO", "double"),
                "SPY_SEC": ("spy", "single"), "SPY_DED": ("spy", "double"),
                "SCRUB_SEC": ("scrubber", "single"), "SCRUB_DED": ("scrubber", "double")}


@CoverPoint("top.ecc.store", xf=lambda store, kind: f"{store} {kind}",
            bins=[f"{store} {kind}" for store in ECC_STORES for kind in ("single", "double")])
def ecc_event(store, kind):
    pass


@CoverPoint("top.frame.trailer", xf=lambda trailer: (trailer.polar_on, trailer.polar_ded),
            bins=[(False, False), (True, False), (True, True)],
            bins_labels=["refinement off", "refinement on", "refinement double-bit error"])
def trailer_kind(trailer):
    pass


@CoverPoint("top.irq.cause", bins=list(range(len(RG.IRQ_CAUSES))), bins_labels=list(RG.IRQ_CAUSES))
def irq_cause(cause):
    pass


def sample_frames(frames):
    """Sample the model's released frames."""
    for released, status, result in frames:
        for lane, code in enumerate(released.lane_code):
            lane_code(lane, code)
        for region, flag in enumerate(status.region_overflow):
            if flag:
                region_overflow(region)
        track_count(status.track_count, status.track_overflow)
        if status.restart:
            restart(True)
        if released.late:
            late_frame(True)
        if any(status.lane_seq):
            lane_seq(True)
        for name, store, kind in (("road_sec_words", "road", "single"), ("road_ded_words", "road", "double"),
                                  ("coef_sec_words", "coefficient", "single"),
                                  ("coef_ded_words", "coefficient", "double"),
                                  ("polar_sec_words", "refinement table", "single"),
                                  ("polar_ded_words", "refinement table", "double")):
            if getattr(result, name, 0):
                ecc_event(store, kind)
        if released.release > released.close:
            window_close("released after floor wait")
        elif released.close > released.anchor or any(
                code == R.LANE_LATE for code in released.lane_code):
            window_close("bound")
        else:
            window_close("all arrived")


def sample_ecc_counters(counters):
    """Sample the ECC counters by name, as read from the block after the model agreed."""
    for name, (store, kind) in ECC_COUNTERS.items():
        if counters.get(name):
            ecc_event(store, kind)


def sample_packets(packets):
    """Sample the received packets."""
    for packet in packets:
        for beat in packet:
            kind, is_merged, is_ecc = R.split_tuser(beat.user)
            record_kind(kind)
            if is_merged:
                merged(True)
            if is_ecc:
                ecc_error(True)
        kind = R.split_tuser(packet[0].user)[0]
        if kind == R.KIND_GAP_FIFO:
            fifo_drop(True)
        elif kind == R.KIND_STATUS and len(packet) >= R.FRAME_OVERHEAD:
            trailer_kind(R.Trailer.unpack(packet[-1].data))


def sample_irq(status):
    for cause in range(len(RG.IRQ_CAUSES)):
        if status >> cause & 1:
            irq_cause(cause)


def report(logger):
    coverage_db.report_coverage(logger.info, bins=True)
