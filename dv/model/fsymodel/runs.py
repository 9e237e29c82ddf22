"""Efficiency and dead-wire runs on the model alone.

Run as ``python -m fsymodel.runs efficiency``, ``... dead-wire`` or ``... pairing``.
"""

import argparse
import math
from dataclasses import dataclass

import numpy as np

from . import frame as F
from . import params as P
from . import polar_table as PT
from . import tracks as T

EXPECTED_MISSES = 11.15
CHUNK = 500
PAIRING_TARGET = 0.99
PAIRING_OCCUPANCY = 0.01


def binomial_interval(trials, mean, level=0.99):
    """Return the central binomial interval (low, high) at `level`.

    Both ends are inclusive: low is the smallest k with CDF(k) >= tail and
    high the smallest k with CDF(k) >= 1 - tail.
    """
    p = mean / trials
    tail = (1.0 - level) / 2.0
    cdf = 0.0
    low = high = None
    for k in range(trials + 1):
        log_pmf = (math.lgamma(trials + 1) - math.lgamma(k + 1)
                   - math.lgamma(trials - k + 1)
                   + k * math.log(p) + (trials - k) * math.log1p(-p))
        cdf += math.exp(log_pmf)
        if low is None and cdf >= tail:
            low = k
        if cdf >= 1.0 - tail:
            high = k
            break
    return low, high


def expected_misses(trials, inefficiency, minimum):
    """Expected tracks with fewer than `minimum` of six layers hit."""
    p_miss = sum(math.comb(P.LAYERS, k) * (1 - inefficiency) ** k
                 * inefficiency ** (P.LAYERS - k) for k in range(minimum))
    return trials * p_miss


@dataclass
class SuperlayerRun:
    """Per-superlayer tallies of a single-track-per-superlayer run."""

    tracks: int
    found: np.ndarray
    misses: np.ndarray
    short: np.ndarray
    lost: np.ndarray
    fakes: np.ndarray
    frames: int
    examples: list


def single_track_run(build, tracks, seed, inefficiency=0.05, cfg=None,
                     dead=None, occupancy=0.0):
    """Put one track in every superlayer of each frame and count outcomes.

    A track is found when a surviving segment lies within one cell of its
    layer-0 wire. short counts tracks left with fewer layers than the
    superlayer minimum, lost counts the other misses (finder losses).
    Fakes are survivors farther than one cell from the track.
    """
    cfg = cfg or P.default_config()
    rng = np.random.default_rng(seed)
    tables = F.Tables(build)
    if dead is not None:
        tables.dead = dead
    minimum = np.asarray(cfg["sl_min"])
    found = np.zeros(P.SUPERLAYERS, dtype=int)
    short = np.zeros_like(found)
    lost = np.zeros_like(found)
    fakes = np.zeros_like(found)
    examples = []
    cells = np.arange(build.wires)
    for start in range(0, tracks, CHUNK):
        count = min(CHUNK, tracks - start)
        shape = (count, P.SUPERLAYERS)
        x0, slope = T.draw_segments(rng, build, count * P.SUPERLAYERS)
        x0, slope = x0.reshape(shape), slope.reshape(shape)
        wires = T.layer_wires(x0, slope)
        keep = rng.random(wires.shape) >= inefficiency
        hits = np.zeros(shape + (P.LAYERS, build.wires), dtype=bool)
        frame, sl, layer = np.nonzero(keep)
        hits[frame, sl, layer, wires[frame, sl, layer]] = True
        T.add_noise(rng, hits, occupancy)

        segments = F.segment_stage(hits, tables, cfg)
        near = np.abs(cells[None, None, :] - wires[..., :1]) <= 1
        hit_found = (segments.valid & near).any(axis=-1)
        fakes += (segments.valid & ~near).sum(axis=(0, 2))
        layers_hit = np.zeros(shape, dtype=int)
        np.add.at(layers_hit, (frame, sl), 1)
        is_short = layers_hit < minimum[None, :]
        found += hit_found.sum(axis=0)
        short += (~hit_found & is_short).sum(axis=0)
        is_lost = ~hit_found & ~is_short
        lost += is_lost.sum(axis=0)
        for f, s in zip(*np.nonzero(is_lost)):
            if len(examples) < 5:
                examples.append((int(s), float(x0[f, s]), float(slope[f, s]),
                                 wires[f, s].tolist(), keep[f, s].tolist()))
    misses = tracks - found
    return SuperlayerRun(tracks, found, misses, short, lost, fakes, tracks,
                         examples)


def efficiency(build=P.LARGE, tracks=5000, seed=1, inefficiency=0.05,
               cfg=None):
    """Return (run, interval) for the efficiency target."""
    run = single_track_run(build, tracks, seed, inefficiency, cfg)
    mean = EXPECTED_MISSES * tracks / 5000
    return run, binomial_interval(tracks, mean)


def dead_map(build, superlayer, fraction, seed):
    """Mark `fraction` of one superlayer's wires dead."""
    rng = np.random.default_rng(seed)
    dead = np.zeros((P.SUPERLAYERS, P.LAYERS, build.wires), dtype=bool)
    plane = dead[superlayer].reshape(-1)
    chosen = rng.choice(plane.size, int(round(fraction * plane.size)),
                        replace=False)
    plane[chosen] = True
    dead[superlayer] = plane.reshape(P.LAYERS, build.wires)
    return dead


def dead_wire(build=P.LARGE, tracks=5000, seed=1, superlayer=0,
              fraction=0.10, inefficiency=0.05, occupancy=0.0, cfg=None):
    """Return (clean run, dead run) on the same tracks."""
    clean = single_track_run(build, tracks, seed, inefficiency, cfg,
                             occupancy=occupancy)
    dead = dead_map(build, superlayer, fraction, seed + 1000)
    masked = single_track_run(build, tracks, seed, inefficiency, cfg,
                              dead=dead, occupancy=occupancy)
    return clean, masked


def classify_pairing(axial_wire, stereo_wire, axial_valid, stereo_valid,
                     segments):
    """Tally one region of one frame against its tracks' layer-0 wires.

    Return (both found, kept, fakes): per track, whether superlayer segments
    lie within one cell of both images and whether a region segment pairs
    them, and the count of region segments that pair no track.
    """
    both = np.zeros(len(axial_wire), dtype=bool)
    kept = np.zeros_like(both)
    for index, (wire_a, wire_s) in enumerate(zip(axial_wire, stereo_wire)):
        both[index] = (axial_valid[max(wire_a - 1, 0): wire_a + 2].any()
                       and stereo_valid[max(wire_s - 1, 0): wire_s + 2].any())
    fakes = 0
    for wire, phi in segments:
        stereo = wire + phi - P.PHI_CENTER
        paired = ((np.abs(axial_wire - wire) <= 1)
                  & (np.abs(stereo_wire - stereo) <= 1))
        kept |= paired
        fakes += not paired.any()
    return both, kept & both, fakes


@dataclass
class PairingRun:
    """Tallies of a pairing run over all regions."""

    tracks: int
    both_found: int
    kept: int
    fakes: int
    frames: int
    overflows: int

    @property
    def efficiency(self):
        return self.kept / max(self.both_found, 1)


def pairing_run(build=P.LARGE, frames=400, per_region=4, seed=1,
                inefficiency=0.05, occupancy=PAIRING_OCCUPANCY, cfg=None):
    """Spaced region tracks with real stereo images through the pairer."""
    cfg = cfg or P.default_config()
    rng = np.random.default_rng(seed)
    tables = F.Tables(build)
    run = PairingRun(frames * P.REGIONS * per_region, 0, 0, 0, frames, 0)
    for start in range(0, frames, CHUNK):
        count = min(CHUNK, frames - start)
        hits, images = T.spaced_region_frames(rng, build, count, per_region,
                                              inefficiency, occupancy)
        axial_wire, stereo_wire = images.layer0()
        segments = F.segment_stage(hits, tables, cfg)
        cells = F.region_stage(segments, cfg)
        for frame, region in np.ndindex(count, P.REGIONS):
            region_cells = F.RegionCells(*(
                getattr(cells, name)[frame, region]
                for name in F.RegionCells.__dataclass_fields__))
            kept, _, overflow = F.compact(region_cells)
            both, paired, fakes = classify_pairing(
                axial_wire[frame, region], stereo_wire[frame, region],
                segments.valid[frame, 2 * region],
                segments.valid[frame, 2 * region + 1],
                [(s.wire, s.phi) for s in kept])
            run.both_found += int(both.sum())
            run.kept += int(paired.sum())
            run.fakes += fakes
            run.overflows += overflow
    return run


def print_efficiency(args):
    build = P.BUILDS[args.build]
    print(f"efficiency run: {build.name} build, {args.tracks} tracks per "
          f"superlayer, inefficiency {args.inefficiency}, seed {args.seed}")
    print(f"expected misses from six layers: "
          f"{expected_misses(args.tracks, args.inefficiency, 4):.3f}")
    run, (low, high) = efficiency(build, args.tracks, args.seed,
                                  args.inefficiency)
    print(f"binomial 99% interval around "
          f"{EXPECTED_MISSES * args.tracks / 5000:.2f}: [{low}, {high}]")
    failed = False
    for sl in range(P.SUPERLAYERS):
        inside = low <= run.misses[sl] <= high
        failed |= not inside
        print(f"superlayer {sl}: misses {run.misses[sl]} (fewer than 4 "
              f"layers {run.short[sl]}, finder losses {run.lost[sl]}), "
              f"fakes {run.fakes[sl]}, {'inside' if inside else 'OUTSIDE'}")
    for example in run.examples:
        print(f"lost track: superlayer {example[0]} x0 {example[1]:.3f} "
              f"slope {example[2]:.4f} wires {example[3]} kept {example[4]}")
    return 1 if failed else 0


def print_dead_wire(args):
    build = P.BUILDS[args.build]
    print(f"dead-wire run: {build.name} build, {args.tracks} tracks, 10% of "
          f"superlayer {args.superlayer} dead and masked, occupancy "
          f"{args.occupancy}, seed {args.seed}")
    clean, dead = dead_wire(build, args.tracks, args.seed, args.superlayer,
                            inefficiency=args.inefficiency,
                            occupancy=args.occupancy)
    sl = args.superlayer
    eff_clean = clean.found[sl] / clean.tracks
    eff_dead = dead.found[sl] / dead.tracks
    within = eff_clean - eff_dead <= 0.01
    print(f"segment efficiency clean {eff_clean:.4f}, dead {eff_dead:.4f}, "
          f"difference {eff_clean - eff_dead:+.4f}, "
          f"{'within' if within else 'NOT within'} 1%")
    print(f"fake segments per frame in superlayer {sl}: clean "
          f"{clean.fakes[sl] / clean.frames:.4f}, dead "
          f"{dead.fakes[sl] / dead.frames:.4f}")
    print(f"fake segments per frame, all superlayers: clean "
          f"{clean.fakes.sum() / clean.frames:.4f}, dead "
          f"{dead.fakes.sum() / dead.frames:.4f}")
    return 0 if within else 1


def print_pairing(args):
    build = P.BUILDS[args.build]
    cfg = P.default_config()
    if args.tolerance is not None:
        cfg["slope_tol"] = args.tolerance
    print(f"pairing run: {build.name} build, {args.frames} frames of "
          f"{args.per_region} tracks per region, slope tolerance "
          f"{cfg['slope_tol']}, inefficiency {args.inefficiency}, occupancy "
          f"{args.occupancy}, seed {args.seed}")
    run = pairing_run(build, args.frames, args.per_region, args.seed,
                      args.inefficiency, args.occupancy, cfg)
    met = run.efficiency >= PAIRING_TARGET
    print(f"tracks {run.tracks}, both superlayer segments found "
          f"{run.both_found}, paired {run.kept}, lost "
          f"{run.both_found - run.kept}")
    print(f"region segment efficiency {run.efficiency:.4f}, "
          f"{'meets' if met else 'BELOW'} {PAIRING_TARGET}")
    print(f"fake region segments per frame {run.fakes / run.frames:.4f}, "
          f"regions over the cap {run.overflows}")
    return 0 if met else 1


def print_polar(args):
    build = P.BUILDS[args.build]
    print(f"polar resolution run: {build.name} build, {args.tracks} projected tracks, "
          f"seed {args.seed}, tables from {args.samples} tracks")
    run = PT.resolution(build, args.tracks, args.seed, args.samples)
    print(f"RMS polar error in 0.01 degree over {run.tracks} tracks: refinement off "
          f"{run.unrefined:.2f}, on {run.refined:.2f}, azimuth 0 with the refinement off "
          f"{run.level:.2f}, exact correction from the fitted codes {run.ideal:.2f}")
    print(f"refined against unrefined {run.refined / run.unrefined:.3f} (at most 0.5), "
          f"against azimuth 0 {run.refined / run.level:.3f} (at most 1.5): "
          f"{'met' if run.met else 'NOT met'}")
    return 0 if run.met else 1


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m fsymodel.runs")
    parser.add_argument("run", choices=("efficiency", "dead-wire", "pairing", "polar"))
    parser.add_argument("--build", choices=sorted(P.BUILDS), default="large")
    parser.add_argument("--tracks", type=int, default=5000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--inefficiency", type=float, default=0.05)
    parser.add_argument("--occupancy", type=float)
    parser.add_argument("--superlayer", type=int, default=0)
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--per-region", type=int, default=4)
    parser.add_argument("--tolerance", type=int)
    parser.add_argument("--samples", type=int, default=20000)
    args = parser.parse_args(argv)
    if args.occupancy is None:
        args.occupancy = PAIRING_OCCUPANCY if args.run == "pairing" else 0.0
    if args.run == "efficiency":
        return print_efficiency(args)
    if args.run == "pairing":
        return print_pairing(args)
    if args.run == "polar":
        return print_polar(args)
    return print_dead_wire(args)


if __name__ == "__main__":
    raise SystemExit(main())
