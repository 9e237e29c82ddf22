"""Region pairing of real stereo images at the default settings."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import runs
from fsymodel import tracks as T

from frame_runs import RunTest

BUILDS = ["large", "small"]

FRAMES = 100
PER_REGION = 4
INEFFICIENCY = 0.05


@pyuvm.test()
class test_pairing_efficiency(RunTest):
    """Region segment efficiency and fakes on tracks with real stereo images, default settings.

    Every frame holds four tracks in each region, drawn by the model's generator with stereo wires
    skewed by 6 degrees, so the stereo image lies a fraction of a wire off the axial image. Both
    images have 5% per-layer inefficiency and the frame has noise. A spy request ahead of every
    frame freezes its capture, and the six segment bitmaps and three region lists are read. Of the
    tracks whose axial and stereo segments the bitmaps show, at least 99% must be kept by a region
    segment as the specification counts it. Fake region segments per frame are printed. Status
    records, bitmaps and region lists are checked bit-exact with the model.
    """

    SEED = 21
    WATCHDOG = 400_000

    async def body(self):
        self.start_run()
        cfg = P.default_config()
        hits, images = T.spaced_region_frames(self.rng, self.build, FRAMES, PER_REGION,
                                              INEFFICIENCY, runs.PAIRING_OCCUPANCY)
        axial_wire, stereo_wire = images.layer0()
        self.logger.info(f"{FRAMES} frames of {PER_REGION} tracks per region, slope tolerance "
                         f"{cfg['slope_tol']}, inefficiency {INEFFICIENCY}, occupancy "
                         f"{runs.PAIRING_OCCUPANCY}")

        # Send each frame with a spy capture
        captures = []
        for index in range(FRAMES):
            captures.append(await self.spy_frame(hits[index], range(P.SUPERLAYERS),
                                                 range(P.REGIONS)))
            if (index + 1) % 25 == 0:
                self.logger.info(f"{index + 1} of {FRAMES} frames captured")
        await self.drain()

        # Tally the block's captures and the model's lists before the bit-exact checks
        tables = F.Tables(self.build)
        tally = {"both": 0, "kept": 0, "fakes": 0, "model kept": 0, "model fakes": 0,
                 "overflows": 0}
        lost = []
        for index, capture in enumerate(captures):
            result = F.run_frame(hits[index], tables, cfg)
            for region in range(P.REGIONS):
                tracks = (axial_wire[index, region], stereo_wire[index, region])
                axial = np.asarray(capture["segments"][2 * region], dtype=bool)
                stereo = np.asarray(capture["segments"][2 * region + 1], dtype=bool)
                entries = [e for e in capture["regions"][region] if e["valid"]]
                both, kept, fakes = runs.classify_pairing(
                    *tracks, axial, stereo, [(e["wire"], e["phi"]) for e in entries])
                _, model_kept, model_fakes = runs.classify_pairing(
                    *tracks, axial, stereo, [(s.wire, s.phi) for s in result.region_lists[region]])
                tally["both"] += int(both.sum())
                tally["kept"] += int(kept.sum())
                tally["fakes"] += fakes
                tally["model kept"] += int(model_kept.sum())
                tally["model fakes"] += model_fakes
                tally["overflows"] += int(result.region_overflow[region])
                for track in np.flatnonzero(both & ~kept):
                    lost.append((capture["frame"], region, int(tracks[0][track]),
                                 int(tracks[1][track]),
                                 [e for e in entries if abs(e["wire"] - tracks[0][track]) <= 1]))

        # Report the figures and the first lost tracks
        efficiency = tally["kept"] / max(tally["both"], 1)
        self.logger.info(f"{FRAMES * P.REGIONS * PER_REGION} tracks, axial and stereo segments "
                         f"both found for {tally['both']}, kept by a region segment {tally['kept']}")
        self.logger.info(f"region segment efficiency {efficiency:.4f} (model "
                         f"{tally['model kept'] / max(tally['both'], 1):.4f}), target "
                         f"{runs.PAIRING_TARGET}")
        self.logger.info(f"fake region segments per frame {tally['fakes'] / FRAMES:.3f} (model "
                         f"{tally['model fakes'] / FRAMES:.3f}), regions over the cap "
                         f"{tally['overflows']}")
        for frame, region, wire_a, wire_s, near in lost[:10]:
            self.logger.info(f"lost: frame {frame:#x} region {region}, layer-0 wires axial {wire_a} "
                             f"stereo {wire_s}, region segments at the axial cell {near}")

        # Check records and captures bit-exact
        expected, _ = self.check_stream(cfg, frames=FRAMES)
        for capture in captures:
            self.compare_capture(capture, expected)
        self.assert_no_problems()
        assert tally["overflows"] == 0, f"{tally['overflows']} region lists were cut by the cap"
        assert efficiency >= runs.PAIRING_TARGET, \
            f"region segment efficiency {efficiency:.4f} below {runs.PAIRING_TARGET}"
