"""Roads, fitted tracks, latency at the caps, bank swaps and table upsets at the ports."""

import numpy as np
import pyuvm

from fsymodel import frame as F
from fsymodel import lanes as LN
from fsymodel import params as P
from fsymodel import records as R
from fsymodel import secded as SD
from fsymodel import stream as S
from fsymodel import tables as TB
from fsymodel import tracks as T

import fsy_regs as RG
import track_stimulus as TS
from frame_runs import RunTest
from scoreboard import split_packets
from table_loader import TableLoader, Upsets, bank_schedule, rows_read, subset_tables

SLVERR = 2


def tracking_config():
    return dict(P.default_config(), track_on=True)


def frame_packets(packets):
    return {p[0].data & LN.MASK32: p for p in packets
            if R.split_tuser(p[0].user)[0] == R.KIND_STATUS}


class TrackTest(RunTest):
    """Loads tables into bank 1, swaps them in with tracking on and keeps the model's view."""

    async def load_and_swap(self, tables, bank=1):
        loader = TableLoader(self)
        await self.wait_init()
        started = self.bench.cycle
        await loader.load_tables(bank, tables)
        swap = await loader.swap(RG.TABLE_SWAP, RG.TRACK_EN)
        self.logger.info(f"loaded {loader.writes} table words into bank {bank} in "
                         f"{swap - started} cycles, swap written at cycle {swap}")
        return swap

    def latencies(self, expected, packets):
        """Cycles from each frame's anchor to its last beat at the port."""
        received = frame_packets(packets)
        return {released.frame: received[released.frame][-1].cycle - released.anchor
                for released, _, _ in expected.frames if released.frame in received}


# Frames of generated tracks

def generated_frames(build, seed, frames, per_frame, samples):
    """Tables from the model's generator and frames made of the same generated tracks.

    The tracks of the first frames are the first tracks that the table generation drew, so
    their roads exist; hits get 5% inefficiency and light noise.
    """
    roads, coefs, _ = TB.generate(build, samples, seed)
    rng = np.random.default_rng(seed)
    drawn = [T.draw_region_track(rng, build) for _ in range(frames * per_frame)]
    noise = np.random.default_rng(seed + 1)
    frames_hits = []
    for index in range(frames):
        hits = TS.empty_plane(build)
        for track in drawn[index * per_frame:(index + 1) * per_frame]:
            T.region_track_hits(build, track, noise, 0.05, hits)
        frames_hits.append(T.add_noise(noise, hits, 0.001))
    return F.Tables(build, roads=roads, coefs=coefs), frames_hits


def capped_frames(build, rng, patterns, repeats, entries):
    """Frames with at least 8 region segments per region and 16 or more matches each."""
    shapes = [TS.region_tracks(rng, build, (10, 11, 12)) for _ in range(patterns)]
    classes = [int(c) for c in rng.choice(P.CLASSES, 12, replace=False)]
    roads = TS.design_roads(build, shapes, tracking_config(), entries, classes)
    coefs = TS.random_coefficients(rng, classes)
    frames = [shapes[i % patterns] for i in range(repeats)]
    return F.Tables(build, roads=roads, coefs=coefs), frames


@pyuvm.test()
class test_tracks_bit_exact(TrackTest):
    """Tracks from roads and coefficients that the model generated from its own tracks.

    The road rows that the frames read, and a few others, are written with their classes into
    the shadow bank 1 through the AXI-Lite windows, swapped in with tracking enabled, and 40
    frames of generated tracks with inefficiency and noise follow at one per 32 cycles. Every
    record is checked bit-exact with the model and at the latency.
    """

    SEED = 21
    FRAMES = 40

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        full, frames = generated_frames(self.build, self.SEED, self.FRAMES, 4, 1500)
        rows = rows_read(frames, full, cfg)
        generated = list(zip(*np.nonzero(full.roads.any(axis=-1))))
        extra = [generated[i] for i in self.rng.choice(len(generated), 6, replace=False)]
        tables = subset_tables(self.build, full.roads, full.coefs, rows, map(tuple, extra))
        await self.load_and_swap(tables)
        self.run.send(frames)
        await self.drain()
        expected, packets = self.check_stream(lambda close: (cfg, tables, 1, 0), tables,
                                              frames=self.FRAMES)
        counts = [status.track_count for _, status, _ in expected.frames]
        self.logger.info(f"{len(rows)} road rows read, {sum(counts)} tracks, per frame {counts}")
        assert sum(counts) >= self.FRAMES, f"only {sum(counts)} tracks in {self.FRAMES} frames"
        counters = await self.bus.sector_counters()
        assert counters["TRACKS_SENT"] == sum(counts), counters


@pyuvm.test()
class test_latency_caps(TrackTest):
    """One frame per 32 cycles with 8 region segments per region and 16 tracks per frame.

    Every frame fills all three region lists and has 16 matches, half of them also more
    (track overflow). With TREADY high, the last beat of every frame packet must leave exactly
    LATENCY cycles after the frame's anchor; the latencies are printed.
    """

    SEED = 22
    FRAMES = 48

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        tables, frames = capped_frames(self.build, self.rng, 4, self.FRAMES, [2, 3, 2, 3])
        await self.load_and_swap(tables)
        self.run.send(frames, period=32)
        await self.drain()
        expected, packets = self.check_stream(lambda close: (cfg, tables, 1, 0), tables,
                                              frames=self.FRAMES)
        for released, status, result in expected.frames:
            assert status.track_count == P.TRACK_CAP, f"frame {released.frame:#x}: {status.track_count} tracks"
            assert all(len(kept) == P.SEG_CAP for kept in result.region_lists)
        latencies = self.latencies(expected, packets)
        overflows = sum(status.track_overflow for _, status, _ in expected.frames)
        self.logger.info(f"latency from the anchor over {len(latencies)} frames: "
                         f"min {min(latencies.values())}, max {max(latencies.values())} "
                         f"(LATENCY {S.LATENCY}), {overflows} frames with track overflow")
        assert set(latencies.values()) == {S.LATENCY}, f"latencies {sorted(set(latencies.values()))}"


@pyuvm.test()
class test_frames_26_apart(TrackTest):
    """Bursts of frames with trailers 26 cycles apart, full region lists and 16 tracks each.

    Each match must carry its own offsets, class and road address, so the next frame's
    compactor cannot change tracks that the fitter still works on. Bursts of six frames 26
    cycles apart alternate with pauses that keep the average at one frame per 32 cycles.
    """

    SEED = 23
    BURSTS = 4

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        tables, frames = capped_frames(self.build, self.rng, 6, 6, [2, 3, 2, 3, 2, 3])
        await self.load_and_swap(tables)
        for _ in range(self.BURSTS):
            _, last = self.run.send(frames, period=26)
            await self.bench.wait_until(last + 6 * 6)
        await self.drain()
        expected, packets = self.check_stream(lambda close: (cfg, tables, 1, 0), tables,
                                              frames=6 * self.BURSTS)
        latencies = self.latencies(expected, packets)
        tracks = sum(status.track_count for _, status, _ in expected.frames)
        self.logger.info(f"{len(latencies)} frames 26 cycles apart, {tracks} tracks, latencies "
                         f"{sorted(set(latencies.values()))}")
        assert set(latencies.values()) == {S.LATENCY}


@pyuvm.test()
class test_bank_swap_in_flight(TrackTest):
    """Table swaps written while a frame is in the linker and fitter.

    Bank 1 holds tables A and is active; bank 0 gets the same roads with other coefficients
    (B). The first swap's response comes 12 to 24 cycles after frame k's window closed, so
    frame k finishes on bank 1 while frame k+1 is the first on bank 0. While the swap is
    pending, writes to both banks get SLVERR, and it completes once frame k has left the fitter.
    The second swap, back to bank 1, has its response 1 to 6 cycles after frame j's close: a
    write answered after the close does not apply to that frame, so frame j stays on bank 0.
    """

    SEED = 24
    FRAMES = 10
    SWAP_AFTER = 4

    async def swap_near(self, trailer, lead):
        """Write TABLE_SWAP from `lead` cycles after a frame's trailer; return the response cycle."""
        await self.bench.wait_until(trailer + lead)
        await self.bus.write_ok(self.bus.load_regs().CTRL, RG.TRACK_EN | RG.TABLE_SWAP)
        return self.bench.cycle

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        regs = self.bus.load_regs()
        tables_a, frames = capped_frames(self.build, self.rng, 2, self.FRAMES, [1, 2])
        classes = sorted({F.decode_road(w)["class_id"] for w in tables_a.roads.reshape(-1) if w})
        tables_b = F.Tables(self.build, roads=tables_a.roads,
                            coefs=TS.random_coefficients(self.rng, classes))
        first_swap = await self.load_and_swap(tables_a)
        self.run.send(frames[:2])
        await self.drain()

        # Load B into bank 0 once bank 1 is active
        loader = TableLoader(self)
        await loader.wait_swap_done(RG.TABLE_SWAP_PENDING)
        status = await self.bus.read_ok(regs.STATUS)
        assert status >> 3 & 1 == 1, f"STATUS {status:#x}: bank 1 is not active"
        refused = await self.bus.write(loader.road_address(1, 0, 0, 0), 1)
        assert refused == SLVERR, f"a write to the active bank got response {refused}"
        await loader.load_tables(0, tables_b)

        # Swap to bank 0 with frame k in flight
        numbers_b, last = self.run.send(frames, period=32)
        trailer_k = last - 32 * (self.FRAMES - 1 - self.SWAP_AFTER)
        swap_b = await self.swap_near(trailer_k, 12)
        assert trailer_k + 12 <= swap_b <= trailer_k + 32 - 8, \
            f"swap response in cycle {swap_b}, frame k closes at {trailer_k}"
        pending = await self.bus.read_ok(regs.STATUS)
        refused = [await self.bus.write(loader.road_address(b, 0, 0, 0), 1) for b in (0, 1)]
        self.logger.info(f"swap to bank 0 answered in cycle {swap_b}, frame k trailer {trailer_k}, "
                         f"STATUS {pending:#x}, bank writes while pending got {refused}")
        assert pending & RG.TABLE_SWAP_PENDING, f"STATUS {pending:#x} shows no pending swap"
        assert refused == [SLVERR, SLVERR], f"bank writes while pending got {refused}"
        await self.drain()
        final = await self.bus.read_ok(regs.STATUS)
        assert not final & RG.TABLE_SWAP_PENDING and not final >> 3 & 1, \
            f"STATUS {final:#x} after the swap to bank 0"

        # Swap back answered just after frame j's close
        numbers_a, last = self.run.send(frames, period=32)
        trailer_j = last - 32 * (self.FRAMES - 1 - self.SWAP_AFTER)
        swap_a = await self.swap_near(trailer_j, -2)
        self.logger.info(f"swap to bank 1 answered in cycle {swap_a}, frame j trailer {trailer_j}")
        assert trailer_j < swap_a <= trailer_j + 6, \
            f"swap response in cycle {swap_a}, frame j closes at {trailer_j}"
        await self.drain()

        schedule = bank_schedule([(0, cfg, tables_a, 1, 0), (first_swap, cfg, tables_a, 1, 0),
                                  (swap_b, cfg, tables_b, 0, 0), (swap_a, cfg, tables_a, 1, 0)])
        board_problems = None
        try:
            expected, packets = self.check_stream(schedule, frames=2 + 2 * self.FRAMES)
        except AssertionError as failure:
            board_problems = failure
        received = {n: R.Status.unpack(p[0].data, p[1].data).table_bank
                    for n, p in frame_packets(split_packets(self.bench.beats)[0]).items()}
        split = self.SWAP_AFTER + 1
        want_b = [1] * split + [0] * (self.FRAMES - split)
        want_a = [0] * split + [1] * (self.FRAMES - split)
        got_b = [received.get(n) for n in numbers_b]
        got_a = [received.get(n) for n in numbers_a]
        self.logger.info(f"table bank per frame around the first swap {got_b}, want {want_b}")
        self.logger.info(f"table bank per frame around the second swap {got_a}, want {want_a}")
        assert got_b == want_b, f"first swap: banks {got_b}, want {want_b}"
        assert got_a == want_a, f"second swap, answered after frame j's close: banks {got_a}, want {want_a}"
        if board_problems is not None:
            raise board_problems


def frame_reads(build, hits, tables, cfg):
    """Road rows a frame reads and the classes of its tracks, by the model."""
    result = F.run_frame(hits, tables, cfg)
    rows = {(segment.position, segment.lo_axial >> 1) for segment in result.region_lists[0]}
    classes = set()
    for track in result.tracks:
        position, slope_bin, entry = track.road_address >> 6, track.road_address >> 3 & 7, track.road_address & 7
        classes.add(F.decode_road(tables.roads[position, slope_bin, entry])["class_id"])
    return rows, classes, result


@pyuvm.test()
class test_ecc_upsets(TrackTest):
    """Single-bit upsets change no record; a double-bit upset flags exactly the frame reading it.

    With the scrubber off, one bit of every road word of the rows that four frames read and
    of every coefficient word of their classes is flipped in the RAM models: the records stay
    bit-exact with the clean model, and ROAD_SEC and COEF_SEC count every word read. Then two
    bits are flipped in the road entry that frame X matches, in an empty entry of a row that
    frame Y reads, and in a coefficient word of a class that only frame Z uses. Frames that
    read none of them run in between. Only X, Y and Z carry road_ded or coef_ded, X loses that
    track, and Z's tracks have zero codes with coef_error.
    """

    SEED = 25
    EXCLUSIVE_CLASS = 1000

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        regs = self.bus.load_regs()
        build = self.build
        tables, frames = capped_frames(build, self.rng, 7, 7, [2] * 7)
        reads = [frame_reads(build, hits, tables, cfg) for hits in frames]

        # Give one of frame Z's tracks a class of its own
        z_track = self.exclusive_track(reads, 4)
        position, slope_bin, entry = z_track.road_address >> 6, z_track.road_address >> 3 & 7, z_track.road_address & 7
        old = F.decode_road(tables.roads[position, slope_bin, entry])
        tables.roads[position, slope_bin, entry] = F.encode_road(
            old["middle_low"], old["middle_len"], old["outer_low"], old["outer_len"], self.EXCLUSIVE_CLASS)
        tables.coefs[self.EXCLUSIVE_CLASS] = tables.coefs[old["class_id"]]
        reads = [frame_reads(build, hits, tables, cfg) for hits in frames]
        await self.bus.write_ok(regs.SCRUB_CTRL, 1 << 4)
        await self.load_and_swap(tables)
        upsets = Upsets(self)

        # Check the store layout against the loaded words
        for (row_position, row_bin) in sorted(reads[0][0])[:2]:
            for word_entry in range(P.ROAD_ENTRIES):
                location = upsets.road(1, row_position, row_bin, word_entry)
                want = SD.codeword(int(tables.roads[row_position, row_bin, word_entry]))
                assert upsets.read(location) == want, f"road word at {location} is not the loaded word"

        # Single-bit upsets in everything four frames read
        rows = set().union(*(reads[i][0] for i in range(4)))
        classes = set().union(*(reads[i][1] for i in range(4)))
        for row_position, row_bin in rows:
            for word_entry in range(P.ROAD_ENTRIES):
                upsets.flip(upsets.road(1, row_position, row_bin, word_entry), [int(self.rng.integers(0, 39))])
        for class_id in classes:
            for word in range(11):
                upsets.flip(upsets.coef(1, class_id, word), [int(self.rng.integers(0, 39))])
        await upsets.settle()
        before = await self.bus.sector_counters()
        single_start = self.bench.cycle
        await self.run.send_and_wait(frames[:4], tail=8)
        await self.drain()
        after = await self.bus.sector_counters()
        road_reads = sum(len(reads[i][0]) for i in range(4)) * P.ROAD_ENTRIES
        coef_reads = sum(len(reads[i][2].tracks) for i in range(4)) * 11
        self.logger.info(f"single-bit upsets in {len(rows)} road rows and {len(classes)} classes: "
                         f"ROAD_SEC +{after['ROAD_SEC'] - before['ROAD_SEC']} (want {road_reads}), "
                         f"COEF_SEC +{after['COEF_SEC'] - before['COEF_SEC']} (want {coef_reads})")
        upsets.undo()
        await upsets.settle()

        # Double-bit upsets read by X, Y and Z
        x_track = self.exclusive_track(reads, 0)
        x_location = (x_track.road_address >> 6, x_track.road_address >> 3 & 7, x_track.road_address & 7)
        y_row = sorted(self.exclusive_rows(reads, 2))[0]
        y_entry = int(np.flatnonzero(tables.roads[y_row[0], y_row[1]] == 0)[0])
        for i in (1, 3, 5, 6):
            assert x_location[:2] not in reads[i][0] and y_row not in reads[i][0], "a clean frame reads an upset row"
            assert self.EXCLUSIVE_CLASS not in reads[i][1], "a clean frame uses the upset class"
        double_tables = F.Tables(build, roads=tables.roads, coefs=tables.coefs)
        double_tables.road_ded[x_location] = True
        double_tables.road_ded[y_row + (y_entry,)] = True
        double_tables.coef_ded[self.EXCLUSIVE_CLASS] = True
        coef_word = int(TB.coef_words(tables.coefs)[self.EXCLUSIVE_CLASS, 3])
        assert upsets.read(upsets.coef(1, self.EXCLUSIVE_CLASS, 3)) == SD.codeword(coef_word), \
            "the coefficient word is not where the layout puts it"
        upsets.flip(upsets.road(1, *x_location), [3, 17])
        upsets.flip(upsets.road(1, *y_row, y_entry), [0, 38])
        upsets.flip(upsets.coef(1, self.EXCLUSIVE_CLASS, 3), [5, 33])
        await upsets.settle()
        for location, want in ((upsets.road(1, *x_location), tables.roads[x_location]),
                               (upsets.road(1, *y_row, y_entry), 0),
                               (upsets.coef(1, self.EXCLUSIVE_CLASS, 3), coef_word)):
            errors = upsets.read(location) ^ SD.codeword(int(want))
            assert bin(errors).count("1") == 2, f"the word at {location} differs in {errors:#x}"
        double_start = self.bench.cycle
        order = [frames[i] for i in (0, 1, 2, 3, 4, 5, 6)]
        numbers = await self.run.send_and_wait(order, tail=8)
        await self.drain()
        final = await self.bus.sector_counters()
        irq = await self.bus.read_ok(regs.IRQ_STATUS)
        upsets.undo()
        await upsets.settle()
        clean_start = self.bench.cycle
        await self.run.send_and_wait(frames[:1], tail=8)
        await self.drain()

        schedule = bank_schedule([(0, cfg, tables, 1, 0), (single_start, cfg, tables, 1, 0),
                                  (double_start, cfg, double_tables, 1, 0),
                                  (clean_start, cfg, tables, 1, 0)])
        expected, packets = self.check_stream(schedule, frames=12)
        flags = {released.frame: (status.road_ded, status.coef_ded) for released, status, _ in expected.frames}
        self.logger.info(f"road_ded and coef_ded per frame after the double-bit upsets: "
                         f"{[flags[n] for n in numbers]}")
        assert [flags[n] for n in numbers] == [(True, False), (False, False), (True, False),
                                              (False, False), (False, True), (False, False),
                                              (False, False)], "the model flags other frames"
        z_errors = sum(t.coef_error for t in expected.frames[4 + 4][2].tracks)
        self.logger.info(f"double-bit counters: ROAD_DED +{final['ROAD_DED'] - after['ROAD_DED']}, "
                         f"COEF_DED +{final['COEF_DED'] - after['COEF_DED']} (frame Z has "
                         f"{z_errors} tracks on the upset class), IRQ_STATUS {irq:#x}")
        assert after["ROAD_SEC"] - before["ROAD_SEC"] == road_reads
        assert after["COEF_SEC"] - before["COEF_SEC"] == coef_reads
        assert final["ROAD_DED"] - after["ROAD_DED"] == 2
        assert final["COEF_DED"] - after["COEF_DED"] == z_errors
        assert irq & (1 << 4) and irq & (1 << 5), f"IRQ_STATUS {irq:#x} lacks the ECC causes"

    @staticmethod
    def exclusive_rows(reads, index):
        """Rows that frame `index` reads and no other frame does."""
        others = set().union(*(rows for i, (rows, _, _) in enumerate(reads) if i != index))
        return reads[index][0] - others

    def exclusive_track(self, reads, index):
        rows = self.exclusive_rows(reads, index)
        for track in reads[index][2].tracks:
            if (track.road_address >> 6, track.road_address >> 3 & 7) in rows:
                return track
        raise AssertionError(f"frame {index} has no track on a row of its own")


def extreme_cases(build):
    """Two frames whose tracks reach the widest track beat fields.

    Frame A: inner segment at cell 254 with pattern 15 (road position 127, bin 7), matching
    entry 7 of its row and class 1023, whose codes saturate high and low. Frame B: inner
    segment at cell 1 with pattern 0 (position 0, bin 0), entry 0, class 0, saturating the
    other way.
    """
    cfg = tracking_config()
    roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
    coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
    top_cell = build.wires - 2
    frame_a = TS.directed_track(TS.empty_plane(build), build, (top_cell, 100, 60), (build.slopes - 1, 11, 11),
                                (6, 8, 10))
    frame_b = TS.directed_track(TS.empty_plane(build), build, (1, 90, 120), (0, 11, 11), (9, 7, 5))
    for hits, entry, class_id in ((frame_a, 7, 1023), (frame_b, 0, 0)):
        inner, middle, outer = F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
        row = roads[inner[0].position, inner[0].lo_axial >> 1]
        for other in range(P.ROAD_ENTRIES):
            row[other] = F.encode_road((middle[0].position + 9) % build.positions, 1,
                                       outer[0].position, 1, 5)
        row[entry] = F.encode_road(middle[0].position, 1, outer[0].position, 1, class_id)
    coefs[1023] = [32767, 32767, 0, 0, 0, 0, 0,
                   -32768, -32768, 0, 0, 0, 0, 0,
                   -1, 0, 0, 1, 0, -1, 0]
    coefs[0] = [-32768, 32767, 0, 0, 0, 0, 0,
                32767, -32768, 0, 0, 0, 0, 0,
                0, 0, 0, 0, 0, 0, 256]
    coefs[5] = [100] * P.COEFS
    return F.Tables(build, roads=roads, coefs=coefs), [frame_a, frame_b]


@pyuvm.test()
class test_track_fields(TrackTest):
    """Track beats with every field at its widest: road position 127, bin 7, entry 7 and 0.

    The records come from bank 1, so the beat must carry the 13-bit road address without the
    bank bit, saturated codes of both signs with the saturation bit, and a zero bit 63.
    """

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        tables, frames = extreme_cases(self.build)
        await self.load_and_swap(tables)
        self.run.send(frames)
        await self.drain()
        expected, packets = self.check_stream(lambda close: (cfg, tables, 1, 0), tables,
                                              frames=len(frames))
        addresses = []
        for packet in frame_packets(packets).values():
            for beat in packet[R.TRACK_BEATS]:
                fields = R.unpack_track(beat.data)
                self.logger.info(f"track beat {beat.data:#018x}: {fields}")
                assert beat.data >> 63 == 0, f"bit 63 set in {beat.data:#x}"
                addresses.append((fields["position"], fields["bin"], fields["entry"], fields["saturated"]))
        want = [(self.build.positions - 1, self.build.slope_bins - 1, 7, True), (0, 0, 0, True)]
        assert sorted(addresses) == sorted(want), f"track addresses {addresses}, want {want}"


@pyuvm.test()
class test_shared_class_offsets(TrackTest):
    """Two roads of one class give different codes for tracks eight wires apart.

    Both tracks have the same shape, moved by eight wires in every region, and their roads
    (four positions apart) share class 77. The offsets are taken from the common references,
    so the codes differ by the x0 coefficient times eight.
    """

    async def body(self):
        self.start_run()
        cfg = tracking_config()
        build = self.build
        centre = build.wires // 2
        hits = TS.empty_plane(build)
        roads = np.zeros((build.positions, build.slope_bins, P.ROAD_ENTRIES), dtype=np.uint32)
        for shift in (0, 8):
            cells = (centre - 40 + shift, centre - 10 + shift, centre + 20 + shift)
            TS.directed_track(hits, build, cells, (11, 11, 11), (8, 9, 7))
        inner, middle, outer = F.run_frame(hits, F.Tables(build), cfg, tracking=False).region_lists
        for i in range(2):
            roads[inner[i].position, inner[i].lo_axial >> 1, 0] = F.encode_road(
                middle[i].position, 1, outer[i].position, 1, 77)
        coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
        coefs[77] = [1000, 512, 0, 0, 0, 0, 0, -200, 0, 300, 0, 0, 0, 0, 50, -256, 0, 0, 0, 0, 0]
        tables = F.Tables(build, roads=roads, coefs=coefs)
        await self.load_and_swap(tables)
        self.run.send([hits])
        await self.drain()
        expected, packets = self.check_stream(lambda close: (cfg, tables, 1, 0), tables, frames=1)
        beats = list(frame_packets(packets).values())[0][R.TRACK_BEATS]
        tracks = [R.unpack_track(b.data) for b in beats]
        for track in tracks:
            self.logger.info(f"track {track}")
        assert len(tracks) == 2, f"{len(tracks)} tracks"
        codes = [(t["momentum"], t["polar"], t["azimuth"]) for t in tracks]
        assert codes[0] != codes[1], f"both tracks have codes {codes[0]}"
