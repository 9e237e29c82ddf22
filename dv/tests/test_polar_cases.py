"""Directed cases of the polar-angle refinement at the ports."""

import numpy as np
import pyuvm

from fsymodel import banks as MB
from fsymodel import frame as F
from fsymodel import params as P
from fsymodel import polar as PL
from fsymodel import records as R
from fsymodel import replay as RP
from fsymodel import scrub as SC
from fsymodel import secded as SD
from fsymodel import share as SH
from fsymodel import stream as S

import fsy_regs as RG
import polar_runs as PR
import share_ports as SP
import track_stimulus as TS
from frame_runs import FrameRun
from fsy_env import OKAY
from scoreboard import Scoreboard, split_packets
from test_scrub import BusRaceTest, FrameRaceTest, WordWatch

BUILDS = ["large", "small"]

LEAD = 24
SLVERR = 2
PERIOD = 32
TABLE_BANK = 1 << 3
FIFO_FRAMES_MASK = 0x7F << RG.FIFO_FRAMES_SHIFT


# Arithmetic edges: (polar code, azimuth code, V, S) of each of the 16 tracks of a phase, with
# V and S None for a word that stays zero
PHASES = [
    {
        "name": "bins of 64 and 32 codes",
        "bins": PL.Bins(-2000, -3000, 6, 5),
        "tracks": [
            (-2500, -2862, 100, 320),          # polar below the bins
            (-32768, -32768, -50, 1000),       # both codes at their lowest, no fraction
            (1000, 0, 200, -640),              # both codes above the bins, largest fraction
            (32767, -2037, 32767, 32767),      # saturates upward
            (-2000, -2968, 7, 9),              # both at the first code of their bin
            (-17, -1977, -7, -32768),          # last azimuth code, S at its lowest
            (-1227, -2649, 11, 32767),         # largest fraction inside the bins, S at its top
            (-1232, -2617, 0, -32768),         # saturates downward through S
            (-32000, -2353, -32768, -32768),   # saturates downward through V and S
            (-720, -2360, None, None),         # an all-zero word
            (-1617, -1977, 0, -1),             # rounds toward minus infinity
            (-1552, -3001, 55, 2000),          # azimuth one below the bins
            (-1488, -1976, -3, 64),            # azimuth one above the bins
            (-2001, -2504, 1000, -1000),       # polar one below the bins
            (48, -2487, -1000, 31),            # polar one above the bins, last track
            (-1100, -2700, None, None),        # another all-zero word
        ],
    },
    {
        "name": "shifts 0, bins at the code range's ends",
        "bins": PL.Bins(32736, -32768, 0, 0),
        "tracks": [
            (-32768, 32767, 123, 4000),        # polar offset -65504, azimuth offset 65535
            (32767, -32768, 32767, -1),        # saturates upward, no fraction with shift 0
            (32736, -32763, -32768, 77),       # V at its lowest, no saturation
            (32750, -32737, 17, 0),
            (32740, -32750, -300, 300),
            (32760, -32740, 300, -300),
            (32737, -32767, None, None),
            (0, 0, 123, 4000),                 # polar below and azimuth above, as track 0
            (-1, -1, 123, 4000),
            (32751, -32738, 1, 1),
            (32745, -32745, 2, 2),
            (32755, -32755, 3, 3),
            (32741, -32741, 4, 4),
            (32766, -32766, 6, 6),
            (32738, -32739, 8, 8),
            (32760, -32760, 9, 9),
        ],
    },
    {
        "name": "shifts 15",
        "bins": PL.Bins(-32768, -32768, 15, 15),
        "tracks": [
            (32767, 32767, -32768, -32768),    # correction -65535 to exactly the lowest code
            (-32768, -1, 32767, 32767),        # correction 65533, fraction 32767
            (-32767, -2, 32767, 32767),
            (0, 0, -32768, -32768),            # exactly the lowest code again, no fraction
            (0, 1, -32768, -32768),            # one below the lowest code: saturates
            (-32768, -32768, 32767, 32767),
            (1, -32768, 32767, 0),             # one above the top code: saturates
            (0, -5, 32767, 0),                 # exactly the top code
            (-1, 0, -5, 12345),
            (-100, 20000, -5, 12345),
            (100, -20000, 32767, 0),
            (200, 200, -32768, -32768),
            (-200, -200, 32767, 32767),
            (-300, 300, -5, 12345),
            (300, 30000, -32768, -32768),
            (-30000, 100, -5, 12345),
        ],
    },
]

# Tracks of the last phase given a coefficient error, and one whose fit saturates its momentum
COEF_ERROR_TRACK = 9
FIT_SATURATED_TRACK = 13
COEF_ERROR_BITS = (3, 21)


def phase_words(phase):
    """The bank's table words for a phase, checked for clashes between tracks."""
    words = PL.empty_table()
    wanted = {}
    for polar, azimuth, value, slope in phase["tracks"]:
        index = PR.spec_refine(polar, azimuth, False, phase["bins"], 0)[2]
        index = PL.BINS * index[0] + index[1]
        word = 0 if value is None else PL.pack_word(value, slope)
        assert wanted.setdefault(index, word) == word, f"{phase['name']}: word {index} clashes"
        words[index] = word
    return words


def phase_codes(phase):
    return [(1000 + 37 * index, polar, azimuth)
            for index, (polar, azimuth, _, _) in enumerate(phase["tracks"])]


def saturated_momentum(layout, coefs, track):
    """Momentum coefficients of one track's class that saturate its fitted momentum code."""
    tables = F.Tables(layout.build, roads=layout.roads, coefs=coefs)
    matches = F.link(layout.lists, tables.roads, tables.road_uncorrectable(),
                     layout.build.wires)[0]
    offsets = F.fit_offsets(matches[track])
    class_id = layout.classes[track]
    coefs[class_id, 0] = PR.CODE_MAX
    coefs[class_id, 1:7] = [PR.CODE_MAX if offset > 0 else PR.CODE_MIN if offset < 0 else 0
                            for offset in offsets]
    fitted = F.fit(matches[track], coefs, np.zeros(P.CLASSES, dtype=bool))
    assert fitted.saturated and fitted.momentum == PR.CODE_MAX, fitted
    return coefs


class EdgeCoverage:
    """Which of the arithmetic edges the refined tracks reached, from the specification's table."""

    NAMES = ("polar below the bins", "polar above the bins", "azimuth below the bins",
             "azimuth above the bins", "largest fraction inside the bins", "S at -32768",
             "S at 32767", "shift 0", "shift 15", "saturated upward", "saturated downward",
             "exactly the lowest code", "rounded toward minus infinity", "all-zero word",
             "coefficient error unrefined", "fitter saturation kept", "zero tracks")

    def __init__(self):
        self.seen = dict.fromkeys(self.NAMES, 0)

    def track(self, fitted, word, bins):
        refined, saturated, (polar_bin, azimuth_bin, fraction, correction) = PR.spec_refine(
            fitted.polar, fitted.azimuth, fitted.saturated, bins, word)
        polar_offset = fitted.polar - bins.polar_base
        azimuth_offset = fitted.azimuth - bins.azimuth_base
        value, slope = PR.signed16(word), PR.signed16(word >> 16)
        marks = {
            "polar below the bins": polar_offset < 0,
            "polar above the bins": polar_offset >> bins.polar_shift > PL.BINS - 1,
            "azimuth below the bins": azimuth_offset < 0,
            "azimuth above the bins": azimuth_offset >> bins.azimuth_shift > PL.BINS - 1,
            "largest fraction inside the bins": 0 <= azimuth_offset >> bins.azimuth_shift < PL.BINS
            and fraction == (1 << bins.azimuth_shift) - 1 and bins.azimuth_shift > 0,
            "S at -32768": slope == PR.CODE_MIN and fraction > 0,
            "S at 32767": slope == PR.CODE_MAX and fraction > 0,
            "shift 0": bins.polar_shift == 0 and bins.azimuth_shift == 0,
            "shift 15": bins.polar_shift == 15 and bins.azimuth_shift == 15,
            "saturated upward": fitted.polar + correction > PR.CODE_MAX,
            "saturated downward": fitted.polar + correction < PR.CODE_MIN,
            "exactly the lowest code": fitted.polar + correction == PR.CODE_MIN,
            "rounded toward minus infinity": slope * fraction < 0
            and (slope * fraction) % (1 << bins.azimuth_shift) != 0,
            "all-zero word": word == 0,
            "fitter saturation kept": fitted.saturated and refined == fitted.polar + correction,
        }
        for name, hit in marks.items():
            self.seen[name] += int(bool(hit))
        return refined, saturated

    def missing(self):
        return [name for name, count in self.seen.items() if not count]


@pyuvm.test()
class test_polar_arithmetic_edges(PR.PolarTest):
    """Bins, clamps, fraction, correction and saturation at their edges, in three bank phases.

    Sixteen tracks of one frame each fit their own class, whose coefficient bases alone give
    the track's three codes. Each phase loads a shadow bank with these classes, a bin word and
    the table words that its tracks read, then swaps it in: shifts of 6 and 5 with codes below,
    at the ends of and above both bin ranges, shifts of 0 with bins at the ends of the code
    range, and shifts of 15 with fractions up to 32,767. V and S reach -32,768 and 32,767,
    corrections saturate the polar code both ways or land exactly on its lowest value, a
    negative product rounds toward minus infinity, and two words stay zero. In the last phase
    one track's class has a double-bit coefficient error, so it must pass with zero codes and
    unrefined, and another's fit saturates its momentum, which keeps the saturation bit. Each
    phase also sends a frame without tracks, and a last frame goes with tracking off. Every
    record, counter and log entry is checked with the model, and the model's refined codes
    against the specification's table.
    """

    SEED = 71

    async def body(self):
        self.start_polar()
        build = self.build
        layout = PR.CodeLayout(build, self.rng)
        empty = TS.empty_plane(build)
        await self.wait_init()
        await self.scrub_ctrl(False)
        await self.polar_ctrl(True)

        phase_of = {}
        previous = {}
        for number, phase in enumerate(PHASES):
            bank = 1 - number % 2
            codes = phase_codes(phase)
            coefs = layout.coefs(codes)
            last = number == len(PHASES) - 1
            if last:
                coefs = saturated_momentum(layout, coefs, FIT_SATURATED_TRACK)
            tables = F.Tables(build, roads=layout.roads, coefs=coefs)
            words = phase_words(phase)
            tables.polar = words
            await self.load_bank(bank, tables, words, phase["bins"], previous.get(bank))
            previous[bank] = tables
            if last:
                class_id = layout.classes[COEF_ERROR_TRACK]
                await self.upset(bank, (class_id, 0), COEF_ERROR_BITS, store="coef")
            await self.swap_with_frame()
            self.logger.info(f"phase {number} ({phase['name']}) in bank {bank}")
            sent = await self.run.send_and_wait([layout.hits, layout.hits, empty], tail=8)
            phase_of.update(dict.fromkeys(sent, (words, phase["bins"])))

        # Send a last frame with tracking off
        self.track = 0
        await self.ctrl()
        await self.bench.wait_cycles(SP.CLEAR)
        off_numbers = await self.run.send_and_wait([layout.hits], tail=8)
        await self.drain()

        expected, packets = await self.check()
        self.judge(expected, packets, phase_of, off_numbers[0])

    def judge(self, expected, packets, phase_of, off_number):
        """Compare the model's refinement with the specification's table and tally the edges."""
        coverage = EdgeCoverage()
        problems = []
        found = PR.trailers(packets)
        for released, status, result in expected.frames:
            trailer = found.get(released.frame)
            if trailer is None or not trailer.polar_on:
                problems.append(f"frame {released.frame:#x}: trailer {trailer}, want EN set")
            if released.frame == off_number:
                if not status.tracking_off or trailer.polar_ded:
                    problems.append(f"frame {released.frame:#x} with tracking off: {status}, "
                                    f"trailer {trailer}")
                continue
            if not result.tracks:
                coverage.seen["zero tracks"] += 1
                continue
            words, bins = phase_of[released.frame]
            for index, (fitted, track) in enumerate(zip(result.fitted_tracks, result.tracks)):
                if fitted.coef_error:
                    coverage.seen["coefficient error unrefined"] += 1
                    if track != fitted or track.polar or track.saturated:
                        problems.append(f"frame {released.frame:#x} track {index}: coefficient "
                                        f"error refined to {track}")
                    continue
                where = PR.spec_refine(fitted.polar, fitted.azimuth, False, bins, 0)[2]
                word = int(words[PL.BINS * where[0] + where[1]])
                polar, saturated = coverage.track(fitted, word, bins)
                if (track.polar, track.saturated) != (polar, saturated) or \
                        (track.momentum, track.azimuth) != (fitted.momentum, fitted.azimuth):
                    problems.append(f"frame {released.frame:#x} track {index}: the model refines "
                                    f"{fitted} to {track}, the specification gives polar "
                                    f"{polar} saturated {saturated}")
        self.logger.info("edges reached: " + ", ".join(f"{name} {count}" for name, count
                                                        in coverage.seen.items()))
        missing = coverage.missing()
        if missing:
            problems.append(f"edges not reached: {', '.join(missing)}")
        self.fail_on(problems)



@pyuvm.test()
class test_polar_p1_write_after_swap(PR.SpreadTest):
    """P1: software's write to the old bank, retried right after the swap's pending bit clears.

    Frame F is the last frame on table bank 1 and carries 16 tracks, each reading its own
    refinement word. TABLE_SWAP is answered just after F's close, so the next frame takes bank 0,
    and the test then writes a new word over the one that F's last track reads, back to back
    until the block stops refusing it, followed by new words for every other track of F. No
    track of F may see a new word: every record must be the model's, which refines F entirely
    with the old words. The round is made six times, between banks 1 and 0 in turn, with the
    first attempt delayed by 0 to 5 cycles, so that the accepted write lands in each cycle
    phase of the retries.
    """

    SEED = 72
    BEFORE = 3
    AFTER = 3
    RETRY_LIMIT = 400
    ROUNDS = 6

    async def body(self):
        await self.setup_spread()
        bank_words = {1: self.words}
        spare = PR.sparse_table(self.rng, self.reads)
        await self.load_bank(0, self.tables, spare, self.BINS)
        bank_words[0] = spare
        rounds = []
        for delay in range(self.ROUNDS):
            rounds.append(await self.one_round(1 - delay % 2, bank_words, delay))
            await self.drain()

        expected, packets = await self.check()
        by_number = SP.status_by_frame(expected)
        problems = []
        for old, number, accepted, attempts, new_words in rounds:
            released, status, result = by_number[number]
            following = by_number[(number + 1) & SP.MASK32][1]
            trailer_cycle = next(p[-1].cycle for p in packets if p[0].data & SP.MASK32 == number
                                 and R.split_tuser(p[0].user)[0] == R.KIND_STATUS)
            self.logger.info(f"frame {number:#x} on bank {status.table_bank} (next frame on "
                             f"{following.table_bank}): anchor {released.anchor}, {len(result.tracks)} "
                             f"tracks, trailer out in cycle {trailer_cycle}; the write to its last "
                             f"track's word was refused {attempts} times and taken in cycle "
                             f"{accepted}, {accepted - released.anchor} cycles after the anchor")
            if status.table_bank != old or following.table_bank != 1 - old:
                problems.append(f"frame {number:#x} on bank {status.table_bank}, the next on "
                                f"{following.table_bank}")
            if len(result.tracks) != PR.CodeLayout.TRACKS:
                problems.append(f"frame {number:#x} has {len(result.tracks)} tracks")

            # Check that the new words would have changed every track of F
            fitted = result.fitted_tracks
            changed = sum(PL.apply(track, int(new_words[index]), self.BINS) != refined
                          for track, index, refined in zip(fitted, self.reads, result.tracks))
            if changed != len(fitted):
                problems.append(f"frame {number:#x}: the new words change {changed} of "
                                f"{len(fitted)} tracks")
        self.fail_on(problems)

    async def one_round(self, old, bank_words, delay):
        """Send frames with F last on bank `old`, swap after F's close and write F's words."""
        frames = [self.layout.hits] * (self.BEFORE + 1 + self.AFTER)
        numbers, _ = self.run.send(frames, start=self.bench.cycle + LEAD)
        closes = self.closes()[-len(frames):]
        last_old = self.BEFORE
        await self.wait_after_close(closes[last_old])
        answered = await self.swap_tables()
        assert closes[last_old] < answered <= closes[last_old + 1] - 8, \
            f"swap answered in cycle {answered}, F closes in {closes[last_old]}"

        # Retry the last track's word until the block takes it
        new_words = bank_words[old].copy()
        for index in self.reads:
            while new_words[index] == bank_words[old][index]:
                new_words[index] = PR.random_table(self.rng)[index]
        address = PR.table_address(old, self.reads[-1])
        attempts = 0
        await self.bench.wait_cycles(delay)
        while True:
            response = await self.bus.write(address, int(new_words[self.reads[-1]]))
            cycle = self.bench.cycle
            if response == OKAY:
                self.schedule.swap_done("table")
                want = self.schedule.write(cycle, address, int(new_words[self.reads[-1]]))
                assert want == OKAY, f"the model refuses the write taken in cycle {cycle}"
                break
            want = self.schedule.write(cycle, address, int(new_words[self.reads[-1]]))
            assert response == want, f"write answered {response} in cycle {cycle}, model {want}"
            attempts += 1
            assert attempts < self.RETRY_LIMIT, "the swap stayed pending"
        status = await self.bus.read_ok(self.regs.STATUS)
        assert not status & RG.TABLE_SWAP_PENDING and (status >> 3 & 1) == 1 - old, \
            f"STATUS {status:#x} after the write was taken"

        # Write the words of every other track of F
        for index in reversed(self.reads[:-1]):
            await self.write_ok(PR.table_address(old, index), int(new_words[index]))
        bank_words[old] = new_words
        return old, numbers[last_old], cycle, attempts, new_words


@pyuvm.test()
class test_polar_p2_bins_swap(PR.SpreadTest):
    """P2: swaps to a bank whose bin word differs, with frames in flight.

    Frames of 16 tracks go at one per 32 cycles throughout. Bank 1 bins with SPREAD_BINS and bank
    0 with other bases and shifts, each with its own random table. TABLE_SWAP is answered
    between two closes while earlier frames are still in the pipeline, and once the swap is
    done bank 1 gets a third bin word, written as two words between closes, and the words its
    tracks read, and is swapped back in. Every frame must bin and read in the bank of its
    snapshot: every record is checked with the model, and for the frames on each side of each
    swap the other bank's bins and table must give other codes.
    """

    SEED = 73
    FRAMES = 34
    SWAPS = (6, 24)
    OTHER_BINS = PL.Bins(-6000, -5000, 9, 7)
    THIRD_BINS = PL.Bins(-4500, -4200, 8, 9)

    async def body(self):
        await self.setup_spread(rng_codes=True)
        other_words = PR.sparse_table(
            self.rng, [PR.word_index(p, a, self.OTHER_BINS) for _, p, a in self.codes])
        await self.load_bank(0, self.tables, other_words, self.OTHER_BINS)
        first = (self.words, self.BINS)
        second = (other_words, self.OTHER_BINS)

        numbers, last = self.run.send([self.layout.hits] * self.FRAMES,
                                      start=self.bench.cycle + LEAD)
        closes = self.closes()[-self.FRAMES:]

        # Swap to bank 0 with frames in flight
        await self.wait_after_close(closes[self.SWAPS[0] - 1])
        answered = await self.swap_tables()
        await self.swap_done()
        self.logger.info(f"swap to bank 0 answered in cycle {answered}, done by "
                         f"{self.bench.cycle}")

        # Load the third bin word into bank 1 as two writes with closes between them
        fresh = PR.random_table(self.rng)
        words = self.words.copy()
        for _, polar, azimuth in self.codes:
            index = PR.word_index(polar, azimuth, self.THIRD_BINS)
            words[index] = fresh[index]
        for j, word in enumerate(self.THIRD_BINS.words()):
            await self.write_ok(PR.bins_address(1, j), word)
            await self.bench.wait_cycles(PERIOD)
        await self.load_polar(1, words, previous=self.words)
        third = (words, self.THIRD_BINS)
        swap_at = closes[self.SWAPS[1] - 1]
        assert self.bench.cycle < swap_at, f"bank 1 loaded by cycle {self.bench.cycle}, after {swap_at}"
        await self.wait_after_close(swap_at)
        await self.swap_tables()
        await self.bench.wait_until(last + 1)
        await self.drain()
        await self.swap_done()

        expected, _ = await self.check(frames=self.FRAMES + 1)
        by_number = SP.status_by_frame(expected)
        problems = []
        others = {self.SWAPS[0] - 1: second, self.SWAPS[0]: first, self.SWAPS[1] - 1: third,
                  self.SWAPS[1]: second}
        for index, number in enumerate(numbers):
            released, status, result = by_number[number]
            want = 1 if index < self.SWAPS[0] or index >= self.SWAPS[1] else 0
            if status.table_bank != want:
                problems.append(f"frame {index} ({number:#x}) on bank {status.table_bank}, want {want}")
            if index not in others:
                continue
            words, bins = others[index]
            other = [PL.apply(track, int(words[PR.word_index(track.polar, track.azimuth, bins)]),
                              bins) for track in result.fitted_tracks]
            same = sum(a == b for a, b in zip(other, result.tracks))
            self.logger.info(f"frame {index} ({number:#x}) on bank {status.table_bank}: the other "
                             f"bank's bins and table give {len(other) - same} of {len(other)} "
                             f"tracks another code")
            if same:
                problems.append(f"frame {index}: {same} tracks refine alike in both banks")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_p3_full_packets_and_gaps(PR.SpreadTest):
    """P3: TREADY held low over 64 full frame packets with every other frame number missing.

    Every frame has 16 tracks and the refinement on, so each packet is 20 beats, and each frame
    after the first brings an input-loss gap record. The output FIFO must keep the first 64
    packets with their 63 gap records, then drop the further frames into drop runs whose
    records, with the input-loss records between them, fill the 128 gap places and the gap
    queue. After TREADY is released every frame and gap record must be the model's, in order,
    and STATUS must have shown 64 frame packets held.
    """

    SEED = 74
    FRAMES = 112
    WATCHDOG = 60_000

    async def body(self):
        await self.setup_spread(rng_codes=True)
        await self.drain()
        start = self.bench.cycle + LEAD
        first = self.run.number

        def every_other(plan):
            for index, lane_frames in enumerate(plan.frames):
                for lane_frame in lane_frames:
                    lane_frame.renumber(first + 2 * index)

        numbers, last = self.run.send([self.layout.hits] * self.FRAMES, start=start,
                                      edit=every_other)
        numbers = [first + 2 * index for index in range(self.FRAMES)]
        self.run.number = (numbers[-1] + 1) & SP.MASK32
        hold_end = last + 2 * S.LATENCY
        self.bench.set_ready("windows", [(start, hold_end)])
        await self.bench.wait_until(last + S.LATENCY)
        status = await self.bus.read_ok(self.regs.STATUS)
        held = status >> RG.FIFO_FRAMES_SHIFT & 0x7F
        self.logger.info(f"STATUS {status:#x}: {held} frame packets held in cycle {self.bench.cycle}")
        await self.bench.wait_until(hold_end + 1)
        await self.drain()

        expected, packets = await self.check(drops=True)
        burst = [p for p in packets if p[0].cycle >= start]
        frames = [p for p in burst if R.split_tuser(p[0].user)[0] == R.KIND_STATUS]
        kept = [p[0].data & SP.MASK32 for p in frames[:S.FIFO_FRAMES]]
        sizes = {len(p) for p in frames[:S.FIFO_FRAMES]}
        self.logger.info(f"{len(frames)} frame packets of {sorted(sizes)} beats first, "
                         f"{len(burst) - len(frames)} gap records, "
                         f"{expected.counters['fifo_dropped']} frames dropped, "
                         f"{expected.counters['gap_merges']} merges")
        assert held == S.FIFO_FRAMES, f"STATUS shows {held} frame packets held"
        assert kept == numbers[:S.FIFO_FRAMES], "the first 64 frames were not kept"
        assert sizes == {R.packet_beats(PR.CodeLayout.TRACKS)}, f"packet sizes {sizes}"
        assert expected.counters["fifo_dropped"] and expected.counters["gap_merges"], \
            "the run did not fill the gap places and queue"


IRQ_ALL = (1 << 12) - 1
IRQ_CORRECTED = 1 << 4
IRQ_UNCORRECTABLE = 1 << 5
IRQ_SPY_FROZEN = 1 << 7
LOG_VALID = 1 << 31
LOG_KIND_SHIFT = 28
SUMMARY_POLAR_SEC = 1 << 15
SUMMARY_POLAR_DED = 1 << 16


class IrqWatch:
    """Cycles in which irq_o is high."""

    def __init__(self, bench):
        self.bench = bench
        self.high = []
        bench.on_cycle.append(self.sample)

    def sample(self, cycle):
        if int(self.bench.dut.irq_o.value):
            self.high.append(cycle)

    def stop(self):
        self.bench.on_cycle.remove(self.sample)


@pyuvm.test()
class test_polar_p4_unloaded_table(PR.PolarTest):
    """P4: from reset with the scrubber on and the refinement table never loaded.

    Every interrupt cause is enabled after the initializer is done, the scrubber keeps running
    from reset and is set to interval 1, so it walks the whole refinement store of both banks
    in 32,768 cycles. Roads and coefficients are loaded and the refinement is on, so frames of
    16 tracks read the table that nobody wrote. No log entry and no interrupt may appear, irq_o
    must stay low, every stored word must be the zero codeword and both bin words of both banks
    must read zero. The tracks must keep their fitted codes, as the model gives.
    """

    SEED = 75
    GROUPS = 8
    WATCHDOG = 80_000

    async def body(self):
        self.start_polar()
        build = self.build
        watch = IrqWatch(self.bench)
        waited = await self.wait_init()
        await self.write_ok(self.regs.IRQ_ENABLE, IRQ_ALL)
        start = await self.scrub_ctrl(True, 1)
        self.logger.info(f"INIT_DONE after {waited} cycles, every cause enabled, scrub interval 1 "
                         f"from cycle {start}")

        # Load roads and coefficients only and send frames through the pass
        layout = PR.CodeLayout(build, self.rng)
        tables = layout.tables(PR.spread_codes(self.rng))
        loader = SP.RecordedLoader(self)
        await loader.load_tables(1, tables)
        await self.swap_with_frame()
        await self.polar_ctrl(True)
        end = start + SC.pass_cycles(build, 1, "polar") + 2 * SC.row_period(1)
        gap = (end - self.bench.cycle) // self.GROUPS
        for _ in range(self.GROUPS):
            await self.run.send_and_wait([layout.hits] * 2, tail=8)
            await self.bench.wait_until(min(end, self.bench.cycle + gap - 80))
        await self.bench.wait_until(end)
        await self.drain()
        watch.stop()

        # Check the stored words and the bin words
        stored = [self.stored(bank, index) for bank in range(2) for index in range(PL.WORDS)]
        wrong = [index for index, word in enumerate(stored) if word != SD.codeword(0)]
        bins = [await self.read_bins(bank) for bank in range(2)]
        log_status = await self.bus.read_ok(self.regs.LOG_STATUS)
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        self.logger.info(f"scrubbed until cycle {end}: {len(wrong)} of {len(stored)} stored words not "
                         f"the zero codeword, bin words {bins}, LOG_STATUS {log_status:#x}, "
                         f"IRQ_STATUS {irq:#x}, irq_o high in {len(watch.high)} cycles")
        expected, _ = await self.check()
        tracks = sum(len(result.tracks) for _, _, result in expected.frames)
        assert tracks >= self.GROUPS * 2 * PR.CodeLayout.TRACKS, f"only {tracks} tracks"
        assert all(track == fitted for _, _, result in expected.frames
                   for track, fitted in zip(result.tracks, result.fitted_tracks))
        assert not wrong, f"stored refinement words {wrong[:8]} are not the zero codeword"
        assert bins == [[0, 0], [0, 0]], f"bin words {bins}"
        assert log_status == 0 and irq == 0 and not watch.high, \
            f"LOG_STATUS {log_status:#x}, IRQ_STATUS {irq:#x}, irq_o high from {watch.high[:1]}"


@pyuvm.test()
class test_polar_p5_ded_last_track(PR.SpreadTest):
    """P5: a double-bit error in the word of a frame's last track, the frame otherwise clean.

    The spy buffer is armed with SPY_TRIGGER on summary bit 16 and every interrupt is enabled.
    Two clean frames of 16 tracks go first; then two bits of the word that track 15 reads are
    flipped, and one more frame reads it. That frame's track 15 must carry zero codes and
    coef_error with the saturation bit clear, its trailer polar_ded, its status beats no
    coef_ded, POLAR_DED must count one, the log must hold one frame entry with summary bit 16
    alone, and the spy buffer must freeze on that frame with interrupt causes 5 and 7. A frame
    without tracks follows and stays clean.
    """

    SEED = 76
    BITS = (5, 30)

    async def body(self):
        await self.setup_spread()
        await self.scrub_ctrl(False)
        await self.write_ok(self.regs.IRQ_ENABLE, IRQ_ALL)
        await self.write_ok(self.regs.SPY_TRIGGER, SUMMARY_POLAR_DED)
        await self.ctrl(RG.SPY_ARM)
        await self.bench.wait_cycles(SP.CLEAR)
        await self.run.send_and_wait([self.layout.hits] * 2, tail=8)
        await self.drain()
        await self.upset(1, self.reads[-1], self.BITS)
        await self.bench.wait_cycles(SP.CLEAR)
        numbers = await self.run.send_and_wait([self.layout.hits, TS.empty_plane(self.build)],
                                               tail=8)
        target = numbers[0]
        waited = await self.spy.wait_frozen()
        frozen = await self.spy.frame()
        spy_status = await self.spy.status_beats()
        await self.drain()
        head = (await self.bus.read_ok(self.regs.LOG_HEAD0),
                await self.bus.read_ok(self.regs.LOG_HEAD1))
        log_status = await self.bus.read_ok(self.regs.LOG_STATUS)
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        counters = await self.bus.sector_counters()
        self.logger.info(f"spy frozen on {frozen:#x} after {waited} cycles; LOG_STATUS "
                         f"{log_status:#x}, head {head[0]:#x} {head[1]:#x}, IRQ_STATUS {irq:#x}, "
                         f"POLAR_DED {counters['POLAR_DED']}, POLAR_SEC {counters['POLAR_SEC']}")

        expected, packets = await self.check()
        released, status, result = SP.status_by_frame(expected)[target]
        track = PR.track_records(packets)[target][-1]
        trailer = PR.trailers(packets)[target]
        problems = []
        if (track["momentum"], track["polar"], track["azimuth"], track["saturated"],
                track["coef_error"]) != (0, 0, 0, False, True):
            problems.append(f"track 15 of frame {target:#x}: {track}")
        if trailer != R.Trailer(True, True):
            problems.append(f"trailer of frame {target:#x}: {trailer}")
        if status.coef_ded:
            problems.append(f"frame {target:#x} sets coef_ded")
        if (frozen, spy_status) != (target, status.pack()):
            problems.append(f"spy frozen on {frozen:#x} with status {spy_status}, want {target:#x}")
        if head != (target, LOG_VALID | SUMMARY_POLAR_DED) or log_status & 0x3F != 1:
            problems.append(f"log head {head[0]:#x} {head[1]:#x} with LOG_STATUS {log_status:#x}")
        if (irq & (IRQ_UNCORRECTABLE | IRQ_SPY_FROZEN)) != IRQ_UNCORRECTABLE | IRQ_SPY_FROZEN:
            problems.append(f"IRQ_STATUS {irq:#x}")
        if counters["POLAR_DED"] != 1 or counters["POLAR_SEC"] or counters["COEF_DED"]:
            problems.append(f"POLAR_DED {counters['POLAR_DED']}, POLAR_SEC "
                            f"{counters['POLAR_SEC']}, COEF_DED {counters['COEF_DED']}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_single_bit(PR.SpreadTest):
    """Single-bit errors in refinement words are corrected, counted per read and logged.

    One bit is flipped in the words that tracks 0, 7 and 15 read and in a word that no track
    reads, with the scrubber off. Three frames of 16 tracks follow. Every record must be the
    model's, which is the clean refinement, POLAR_SEC must count nine reads, each frame's log
    entry must carry summary bit 15, interrupt cause 4 must be set, and a bus read of an upset
    word must return its data with OKAY.
    """

    SEED = 77
    UPSET_TRACKS = (0, 7, 15)
    FRAMES = 3

    async def body(self):
        await self.setup_spread()
        await self.scrub_ctrl(False)
        await self.write_ok(self.regs.IRQ_ENABLE, IRQ_ALL)
        unread = next(index for index in range(PL.WORDS) if index not in self.reads)
        for track in self.UPSET_TRACKS:
            await self.upset(1, self.reads[track], [int(self.rng.integers(0, 39))])
        await self.upset(1, unread, [int(self.rng.integers(0, 39))])
        await self.bench.wait_cycles(SP.CLEAR)
        numbers = await self.run.send_and_wait([self.layout.hits] * self.FRAMES, tail=8)
        await self.drain()
        read_back = await self.read_words(1, [self.reads[0], unread])
        entries = []
        for _ in range(self.FRAMES):
            entries.append((await self.bus.read_ok(self.regs.LOG_HEAD0),
                            await self.bus.read_ok(self.regs.LOG_HEAD1)))
            await self.write_ok(self.regs.LOG_POP, 0)
        counters = await self.bus.sector_counters()
        irq = await self.bus.read_ok(self.regs.IRQ_STATUS)
        self.logger.info(f"POLAR_SEC {counters['POLAR_SEC']}, log entries "
                         f"{[(hex(a), hex(b)) for a, b in entries]}, IRQ_STATUS {irq:#x}, read back "
                         f"{[hex(v) for v in read_back]}")

        expected, _ = await self.check()
        want_words = [int(self.words[self.reads[0]]), int(self.words[unread])]
        assert read_back == want_words, f"read {read_back}, want {want_words}"
        assert counters["POLAR_SEC"] == self.FRAMES * len(self.UPSET_TRACKS), counters
        assert counters["POLAR_DED"] == 0 and irq & IRQ_CORRECTED, (counters, irq)
        assert entries == [(number, LOG_VALID | SUMMARY_POLAR_SEC) for number in numbers], entries
        assert all(track == PL.apply(fitted, int(self.words[index]), self.BINS)
                   for _, _, result in expected.frames if len(result.tracks) == 16
                   for track, fitted, index in zip(result.tracks, result.fitted_tracks, self.reads))


@pyuvm.test()
class test_polar_bus_during_traffic(PR.SpreadTest):
    """Bus reads and writes of refinement words and bin words while frames run.

    Frames of 16 tracks go at one per 32 cycles on bank 1. Meanwhile new words and both bin
    words are written into the shadow bank 0, bin word 1 with every reserved bit set, and read
    back with bank 1's words, and writes to bank 1 are refused with SLVERR and leave it as it
    was. TABLE_SWAP then makes bank 0 active with frames in flight, writes to either bank are
    refused while the swap is pending, and bank 1 takes writes once it is done. Every read must
    return what the model holds and every record must be the model's: the frames before the
    swap refined with bank 1, the frames after it with bank 0's new bins and words.
    """

    SEED = 78
    FRAMES = 64
    SWAP_AFTER = 48
    NEW_BINS = PL.Bins(-4000, -4300, 8, 9)
    RESERVED = 0xFFFFFF00

    async def compare_reads(self, addresses, label):
        problems = []
        for address in addresses:
            value, response = await self.bus.read(address)
            want = self.schedule.registers.read(address)
            if (value, response) != want:
                problems.append(f"{label}: read of {address:#x} gives {value:#x} response "
                                f"{response}, the model {want[0]:#x} response {want[1]}")
        self.logger.info(f"{label}: {len(addresses)} reads compared")
        return problems

    async def body(self):
        await self.setup_spread(rng_codes=True)
        numbers, last = self.run.send([self.layout.hits] * self.FRAMES,
                                      start=self.bench.cycle + LEAD)
        closes = self.closes()[-self.FRAMES:]
        fresh = PR.random_table(self.rng)
        targets = [PR.word_index(p, a, self.NEW_BINS) for _, p, a in self.codes]
        active = [PR.table_address(1, index) for index in self.reads] + \
            [PR.bins_address(1, j) for j in range(2)]
        shadow = [PR.table_address(0, index) for index in targets] + \
            [PR.bins_address(0, j) for j in range(2)]

        # Write the shadow bank, then read both banks
        for index in targets:
            await self.write_ok(PR.table_address(0, index), int(fresh[index]))
        word0, word1 = self.NEW_BINS.words()
        await self.write_ok(PR.bins_address(0, 0), word0)
        await self.write_ok(PR.bins_address(0, 1), word1 | self.RESERVED)
        problems = await self.compare_reads(shadow + active, "after the shadow writes")

        # Try the active bank
        for index in self.reads[:4]:
            await self.write_expect(PR.table_address(1, index), int(fresh[index]) ^ 0x5A5A5A5A,
                                    SLVERR)
        await self.write_expect(PR.bins_address(1, 0), 0x12345678, SLVERR)
        await self.write_expect(PR.bins_address(1, 1), 0x11, SLVERR)
        problems += await self.compare_reads(active, "after the refused writes")

        # Swap between two closes and write while the swap is pending
        swap_close = closes[self.SWAP_AFTER - 1]
        assert self.bench.cycle < swap_close, f"the loads ran past cycle {swap_close}"
        await self.wait_after_close(swap_close)
        await self.swap_tables()
        await self.write_expect(PR.table_address(1, self.reads[0]), 0x1234, SLVERR)
        await self.write_expect(PR.table_address(0, targets[0]), 0x1234, SLVERR)
        await self.write_expect(PR.bins_address(0, 0), 0x1234, SLVERR)
        await self.swap_done()
        for index in self.reads[:4]:
            await self.write_ok(PR.table_address(1, index), int(fresh[index]))
        problems += await self.compare_reads(shadow + active, "after the swap")
        await self.bench.wait_until(last + 1)
        await self.drain()

        expected, _ = await self.check(frames=self.FRAMES + 1)
        by_number = SP.status_by_frame(expected)
        banks = [by_number[number][1].table_bank for number in numbers]
        want = [1] * self.SWAP_AFTER + [0] * (self.FRAMES - self.SWAP_AFTER)
        if banks != want:
            problems.append(f"table banks of the frames {banks}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_scrub_upsets(PR.SpreadTest):
    """A scrub pass over both banks of the refinement store with upsets, during traffic.

    Bank 1 holds the words of the frames' tracks and is active. Single-bit upsets are placed in
    the first and last word of each bank and in six random words that no track reads, and a
    double-bit upset in one more. The scrubber runs at interval 1 for one pass of the store,
    2,048 words, while frames of 16 tracks go. Each single-bit word must be written back
    corrected once, the double-bit word left as it was, SCRUB_SEC and SCRUB_DED must count
    them, and the log must hold one kind 5 entry for each, with RAM index 0 and the row
    {bank, polar bin, azimuth bin}, as the model gives. Every record must be the model's.
    """

    SEED = 79
    # Bins one azimuth bin lower, so that no track reads the first or last word of a bank
    BINS = PL.Bins(-4096, -4352, 8, 8)
    RANDOM_WORDS = 6
    GROUPS = 6
    WATCHDOG = 100_000

    async def body(self):
        await self.setup_spread()
        build = self.build
        await self.scrub_ctrl(False)
        watch = WordWatch(self.bench)

        # Choose the words: ends of both banks and random words that no track reads
        rows = {0, PL.WORDS - 1, PL.WORDS, 2 * PL.WORDS - 1}
        read_rows = {PL.WORDS + index for index in self.reads}
        while len(rows) < 5 + self.RANDOM_WORDS:
            row = int(self.rng.integers(0, 2 * PL.WORDS))
            if row not in read_rows:
                rows.add(row)
        rows = sorted(rows)
        double = rows.pop(len(rows) // 2)
        upsets = {}
        for row in rows + [double]:
            bank, index = divmod(row, PL.WORDS)
            bits = [int(self.rng.integers(0, 39))] if row != double else \
                [int(b) for b in self.rng.choice(39, 2, replace=False)]
            before = self.stored(bank, index)
            await self.upset(bank, index, bits)
            upsets[row] = (bank, index, before, self.stored(bank, index))
            watch.add(self.location(bank, index))

        # Scrub one pass while frames go
        start = await self.scrub_ctrl(True, 1)
        end = start + SC.pass_cycles(build, 1, "polar") + 2 * SC.row_period(1)
        gap = (end - self.bench.cycle) // self.GROUPS
        for _ in range(self.GROUPS):
            await self.run.send_and_wait([self.layout.hits] * 2, tail=8)
            await self.bench.wait_until(min(end, self.bench.cycle + gap - 80))
        await self.bench.wait_until(end)
        await self.scrub_ctrl(False)
        watch.stop()
        await self.drain()

        # Find each write-back and place the double-bit word by the walk's pace
        problems = []
        fixed = {}
        for row in rows:
            bank, index, clean, upset = upsets[row]
            changes = watch.changes[self.location(bank, index)]
            left = self.stored(bank, index)
            if left != clean or len(changes) != 1:
                problems.append(f"row {row}: holds {left:#x} after {changes}, want {clean:#x} once")
            if changes:
                fixed[row] = changes[0][0]
        pass_length = SC.pass_cycles(build, 1, "polar")
        phases = {(cycle - SC.row_period(1) * row) % pass_length for row, cycle in fixed.items()}
        self.logger.info(f"write-backs {sorted(fixed.items())}, walk phases {sorted(phases)}")
        phase = min(phases) if phases else 0
        found = start + (phase + SC.row_period(1) * double - start) % pass_length
        bank, index, _, upset = upsets[double]
        if self.stored(bank, index) != upset or watch.changes[self.location(bank, index)]:
            problems.append(f"double-bit row {double} changed: {watch.changes[self.location(bank, index)]}")
        for row, cycle in sorted(list(fixed.items()) + [(double, found)], key=lambda item: item[1]):
            self.events.append(RP.scrub_error(cycle, "polar", 0, row, row == double))
        counters = await self.bus.sector_counters()
        self.logger.info(f"SCRUB_SEC {counters['SCRUB_SEC']}, SCRUB_DED {counters['SCRUB_DED']} for "
                         f"{len(rows)} single-bit and one double-bit word")
        if (counters["SCRUB_SEC"], counters["SCRUB_DED"]) != (len(rows), 1):
            problems.append(f"SCRUB_SEC {counters['SCRUB_SEC']}, SCRUB_DED {counters['SCRUB_DED']}")
        self.fail_on(problems)
        await self.check()


# Tracks of the shared-word probe: track 5 gets a coefficient error, tracks 12 to 15 share
# track 11's word
NO_READ_TRACK = 5
SHARED_FROM = 11


@pyuvm.test()
class test_polar_reads_per_track(PR.PolarTest):
    """Upset words are seen once for each track that reads them, and never without a read.

    Tracks 11 to 15 of a frame of 16 read one word, which holds a single-bit upset, and track 0
    reads a word with a double-bit upset. Track 5's class has a double-bit coefficient error, so
    its codes are zero, and the word that zero codes would bin into holds a double-bit upset too.
    Two frames go with POLAR_CTRL.EN clear: they read no word, so POLAR_SEC and POLAR_DED stay
    zero and the trailers are clear. Two frames go with it set: POLAR_SEC must count five reads
    a frame and POLAR_DED one, since track 5 reads nothing. CTRL.COUNTER_CLEAR must then zero
    both counters, and one more frame counts them again. Every record, counter and log entry
    is checked with the model.
    """

    SEED = 101
    DED_BITS = (2, 33)
    SEC_BIT = 17
    ZERO_BITS = (9, 24)

    async def counters(self, label):
        counters = await self.bus.sector_counters()
        self.logger.info(f"{label}: POLAR_SEC {counters['POLAR_SEC']}, POLAR_DED "
                         f"{counters['POLAR_DED']}, COEF_DED {counters['COEF_DED']}")
        return counters["POLAR_SEC"], counters["POLAR_DED"]

    async def body(self):
        self.start_polar()
        build = self.build
        layout = PR.CodeLayout(build, self.rng)
        bins = PR.SPREAD_BINS

        # Put tracks 12 to 15 into the bin of track 11
        codes = PR.spread_codes(self.rng)
        _, polar, azimuth = codes[SHARED_FROM]
        polar_low = polar - (polar - bins.polar_base) % (1 << bins.polar_shift)
        azimuth_low = azimuth - (azimuth - bins.azimuth_base) % (1 << bins.azimuth_shift)
        for track in range(SHARED_FROM + 1, PR.CodeLayout.TRACKS):
            inside = self.rng.integers(0, 1 << bins.polar_shift, 2)
            codes[track] = (1000 + 37 * track, polar_low + int(inside[0]),
                            azimuth_low + int(inside[1]))
        reads = [PR.word_index(p, a, bins) for _, p, a in codes]
        shared = reads[SHARED_FROM]
        zero_word = PR.word_index(0, 0, bins)
        assert reads[SHARED_FROM:] == [shared] * (PR.CodeLayout.TRACKS - SHARED_FROM)
        assert len(set(reads[:SHARED_FROM + 1])) == SHARED_FROM + 1 and zero_word not in reads
        words = PR.sparse_table(self.rng, reads)
        assert all(words[reads]), "a track reads a zero word"

        # Load bank 1, swap it in and place the upsets with the scrubber off
        await self.wait_init()
        await self.scrub_ctrl(False)
        tables = layout.tables(codes)
        await self.load_bank(1, tables, words, bins)
        await self.swap_with_frame()
        await self.upset(1, reads[0], self.DED_BITS)
        await self.upset(1, shared, [self.SEC_BIT])
        await self.upset(1, zero_word, self.ZERO_BITS)
        await self.upset(1, (layout.classes[NO_READ_TRACK], 0), COEF_ERROR_BITS, store="coef")
        await self.bench.wait_cycles(SP.CLEAR)

        # Send frames with the enable clear, then set, then after a counter clear
        phases = []
        await self.polar_ctrl(False)
        phases.append(("EN clear", False, await self.run.send_and_wait([layout.hits] * 2, tail=8)))
        await self.drain()
        off = await self.counters("after two frames with EN clear")
        await self.polar_ctrl(True)
        phases.append(("EN set", True, await self.run.send_and_wait([layout.hits] * 2, tail=8)))
        await self.drain()
        on = await self.counters("after two frames with EN set")
        await self.ctrl(RG.COUNTER_CLEAR)
        cleared = await self.counters("after COUNTER_CLEAR")
        phases.append(("after the clear", True, await self.run.send_and_wait([layout.hits],
                                                                             tail=8)))
        await self.drain()
        again = await self.counters("after one more frame")

        expected, packets = await self.check()
        found = PR.trailers(packets)
        records = PR.track_records(packets)
        problems = []
        readers = PR.CodeLayout.TRACKS - SHARED_FROM
        want = {"off": (0, 0), "on": (2 * readers, 2), "cleared": (0, 0), "again": (readers, 1)}
        for label, value in (("off", off), ("on", on), ("cleared", cleared), ("again", again)):
            if value != want[label]:
                problems.append(f"POLAR_SEC, POLAR_DED {label}: {value}, want {want[label]}")
        for label, enable, numbers in phases:
            for number in numbers:
                trailer = found.get(number)
                if trailer != R.Trailer(enable, enable):
                    problems.append(f"{label}: frame {number:#x} trailer {trailer}")
                track = records[number][NO_READ_TRACK]
                if not track["coef_error"] or track["polar"]:
                    problems.append(f"{label}: frame {number:#x} track {NO_READ_TRACK} {track}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_backpressure_near_full(PR.SpreadTest):
    """Frame packets of 4 to 20 beats under back-pressure that keeps the output FIFO near full.

    Frames at one per 32 cycles keep a random share of their inner region's hits, so they carry
    between 0 and 16 tracks, and POLAR_CTRL.EN changes after chosen closes. TREADY is held low
    until the FIFO holds about 60 frame packets and then goes high in a random 35% of the cycles,
    so that packets wait beat by beat and now and then a frame finds the FIFO full, and is high
    again at the end. Every packet must end with its trailer, the only beat with TLAST, carrying
    its frame's enable, the beats must hold under back-pressure, and every frame and gap record
    must be the model's.
    """

    SEED = 102
    FRAMES = 110
    HOLD_FRAMES = 62
    RANDOM_FRAMES = 40
    READY_SHARE = 0.35
    TOGGLES = (6, 15, 30, 44, 61, 70, 83, 95)
    WATCHDOG = 60_000

    async def body(self):
        await self.setup_spread(rng_codes=True)
        build = self.build
        await self.drain()

        # Cut the inner superlayers above a random wire in each frame
        frames = []
        for _ in range(self.FRAMES):
            hits = self.layout.hits.copy()
            cut = int(self.rng.integers(0, build.wires + build.wires // 4))
            hits[0:2, :, min(cut, build.wires):] = False
            frames.append(hits)
        start = self.bench.cycle + LEAD
        numbers, last = self.run.send(frames, start=start)
        closes = self.closes()[-self.FRAMES:]

        # Hold TREADY low, then let it through at random, then high
        hold_end = closes[self.HOLD_FRAMES - 1] + S.LATENCY
        random_end = hold_end + self.RANDOM_FRAMES * PERIOD
        table = np.ones(random_end, dtype=bool)
        table[start:hold_end] = False
        table[hold_end:random_end] = self.rng.random(random_end - hold_end) < self.READY_SHARE
        self.bench.set_ready("table", table)

        # Toggle the enable after chosen closes and watch the FIFO level
        enables = [True] * self.FRAMES
        state = True
        levels = []
        for index in self.TOGGLES:
            await self.wait_after_close(closes[index - 1])
            state = not state
            answered = await self.polar_ctrl(state, settle=0)
            assert answered + MB.APPLY_LEAD <= closes[index], \
                f"POLAR_CTRL answered in cycle {answered}, frame {index} closes in {closes[index]}"
            enables[index:] = [state] * (self.FRAMES - index)
            status = await self.bus.read_ok(self.regs.STATUS)
            levels.append(status >> RG.FIFO_FRAMES_SHIFT & 0x7F)
        await self.bench.wait_until(max(last, random_end) + 1)
        await self.drain()

        expected, packets = await self.check(drops=True)
        by_number = SP.status_by_frame(expected)
        counts = sorted({len(by_number[n][2].tracks) for n in numbers if n in by_number})
        found = PR.trailers(packets)
        self.logger.info(f"track counts {counts}, FIFO levels at the toggles {levels}, "
                         f"{expected.counters['fifo_dropped']} frames dropped, {len(found)} frame "
                         f"packets received")
        problems = []
        for index, number in enumerate(numbers):
            if number in found and found[number].polar_on != enables[index]:
                problems.append(f"frame {index} ({number:#x}): trailer {found[number]}, EN "
                                f"{enables[index]}")
        if max(levels) < S.FIFO_FRAMES - 8:
            problems.append(f"the FIFO reached only {max(levels)} frame packets")
        if len(counts) < 5 or counts[0] != 0 or counts[-1] != P.TRACK_CAP:
            problems.append(f"track counts {counts}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_swap_pending_at_reset(PR.SpreadTest):
    """A table swap still pending, with frames on the old bank in flight, when a reset comes.

    Bank 0 holds other bins and words. TABLE_SWAP is answered just after a close, STATUS must
    show it pending, and rst_ni falls in the hit beats of a later frame, while frames on bank 1
    are still in the pipeline. A STATUS read presented in reset must be accepted in the first
    cycle after it and show no swap pending, bank 0 active and an empty FIFO. Once the
    initializer is done bank 0 must be the active bank, every refinement word read and both
    banks' bin words must read zero, a write to bank 0 must be refused and one to bank 1 taken.
    Bank 1 is then loaded again and swapped in, and frames with the refinement on must be the
    model's. The frames delivered before the reset must be the model's as well.
    """

    SEED = 103
    BEFORE = 8
    SWAP_AFTER = 5
    AFTER = 4
    OTHER_BINS = PL.Bins(-6000, -5000, 9, 7)
    WATCHDOG = 60_000

    async def body(self):
        await self.setup_spread(rng_codes=True)
        bench = self.bench
        build = self.build
        other = PR.sparse_table(
            self.rng, [PR.word_index(p, a, self.OTHER_BINS) for _, p, a in self.codes])
        await self.load_bank(0, self.tables, other, self.OTHER_BINS)

        # Plan the reset in the hit beats of the last frame, in a cycle without an output beat
        numbers, _ = self.run.send([self.layout.hits] * self.BEFORE, start=bench.cycle + LEAD)
        closes = self.closes()[-self.BEFORE:]
        reset_at = self.reset_cycle_in_last_hits()

        # Swap after a close and see it pending
        await self.wait_after_close(closes[self.SWAP_AFTER - 1])
        answered = await self.swap_tables()
        pending = await self.bus.read_ok(self.regs.STATUS)
        self.logger.info(f"TABLE_SWAP answered in cycle {answered}, STATUS {pending:#x}")
        assert bench.cycle < reset_at - 8, f"the swap ran up to cycle {bench.cycle}"
        out = bench.plan_reset(reset_at, 5)
        self.logger.info(f"reset from cycle {reset_at} to {out - 2}, out of reset at {out}")
        before_lanes = [list(items) for items in self.run.lanes]
        before_schedule = self.schedule
        accepted, data = await bench.read_across_reset(self.regs.STATUS)
        self.logger.info(f"STATUS read presented in reset accepted in cycle {accepted}, "
                         f"answer {data}")
        await bench.wait_cycles(2)
        self.bus.master.read_if.r_channel.clear()

        # Look at the banks after the initializer
        self.restart_after_reset()
        await self.wait_init()
        status = await self.bus.read_ok(self.regs.STATUS)
        bins = [await self.read_bins(bank) for bank in range(2)]
        words = [await self.read_words(bank, self.reads[:4]) for bank in range(2)]
        spare = next(index for index in range(PL.WORDS) if not self.words[index])
        refused = await self.write_expect(PR.table_address(0, spare), 0x1234, SLVERR)
        taken = await self.write_expect(PR.table_address(1, spare), 0x1234, OKAY)
        self.logger.info(f"after the initializer: STATUS {status:#x}, bin words {bins}, words "
                         f"{words}, bank 0 write refused in cycle {refused}, bank 1 write taken "
                         f"in cycle {taken}")

        # Load bank 1 again, swap it in and run frames with the refinement on
        await self.load_bank(1, self.tables, self.words, self.BINS)
        await self.swap_with_frame(self.layout.hits)
        await self.polar_ctrl(True)
        after = await self.run.send_and_wait([self.layout.hits] * self.AFTER, tail=8)
        await self.drain()

        problems = []
        if not pending & RG.TABLE_SWAP_PENDING:
            problems.append(f"STATUS {pending:#x} after the swap shows none pending")
        if accepted != out or data is None or data[1] != OKAY:
            problems.append(f"STATUS read accepted in cycle {accepted} with {data}, want cycle "
                            f"{out}")
        elif data[0] & (RG.TABLE_SWAP_PENDING | TABLE_BANK | FIFO_FRAMES_MASK):
            problems.append(f"STATUS {data[0]:#x} in the first cycle after reset")
        if status & (RG.TABLE_SWAP_PENDING | TABLE_BANK) or not status & RG.INIT_DONE:
            problems.append(f"STATUS {status:#x} after the initializer")
        if bins != [[0, 0], [0, 0]] or words != [[0] * 4, [0] * 4]:
            problems.append(f"bin words {bins}, words {words} after the reset")

        # Check the records out before the reset, then the block after it
        board = Scoreboard(build, self.logger)
        early = self.expect(before_lanes, SH.ShareInput(), before_schedule)
        packets, _ = split_packets([b for b in bench.beats if b.cycle < reset_at])
        delivered, missing, _ = board.check_invariants(packets, early, drops_allowed=True,
                                                       lost_allowed=True, label="before reset: ")
        problems += board.failures
        for index in missing:
            released = early.frames[index][0]
            if released.anchor + S.LATENCY < reset_at - 20:
                problems.append(f"frame {released.frame:#x} due well before the reset is missing")
        self.logger.info(f"before reset: {len(delivered)} frames delivered, {len(missing)} lost "
                         f"in flight")
        expected, packets = await self.check(beats=[b for b in bench.beats if b.cycle >= out],
                                             share=self.ports.share_input(start=out), start=out,
                                             label="after reset: ")
        found = PR.trailers(packets)
        by_number = SP.status_by_frame(expected)
        for number in after:
            changed = sum(t.polar != f.polar for t, f in zip(by_number[number][2].tracks,
                                                             by_number[number][2].fitted_tracks))
            if not found[number].polar_on or by_number[number][1].table_bank != 1 or not changed:
                problems.append(f"frame {number:#x} after the reset: trailer {found[number]}, "
                                f"bank {by_number[number][1].table_bank}, {changed} codes changed")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_ded_in_dropped_frames(PR.SpreadTest):
    """Double-bit reads of frames that the full output FIFO drops are still counted and logged.

    Track 15's word holds a double-bit upset. With TREADY held low, 64 frames of 14 tracks fill
    the FIFO without reading that word, then 6 frames of 16 tracks read it and are dropped. The
    spy buffer is armed with SPY_TRIGGER on summary bit 16. POLAR_DED must count 6, the oldest log
    entry must be the first dropped frame with summary bit 16, and the spy must freeze on that
    frame, since a summary is formed whether the FIFO keeps or drops the packet. After TREADY is
    released every frame and gap record must be the model's.
    """

    SEED = 104
    KEPT = 64
    DROPPED = 6
    BITS = (11, 36)
    WATCHDOG = 60_000

    async def body(self):
        await self.setup_spread()
        build = self.build
        await self.scrub_ctrl(False)
        await self.write_ok(self.regs.IRQ_ENABLE, IRQ_ALL)
        await self.write_ok(self.regs.SPY_TRIGGER, SUMMARY_POLAR_DED)
        await self.ctrl(RG.SPY_ARM)
        await self.upset(1, self.reads[-1], self.BITS)
        await self.bench.wait_cycles(SP.CLEAR)
        await self.drain()

        # Cut the last inner segment from the frames that the FIFO keeps
        inner = self.layout.lists[0]
        cut = (inner[-2].wire + inner[-1].wire) // 2 + 1
        short = self.layout.hits.copy()
        short[0:2, :, cut:] = False
        start = self.bench.cycle + LEAD
        numbers, last = self.run.send([short] * self.KEPT + [self.layout.hits] * self.DROPPED,
                                      start=start)
        self.bench.set_ready("windows", [(start, last + 2 * S.LATENCY)])
        await self.bench.wait_until(last + 2 * S.LATENCY)
        head = (await self.bus.read_ok(self.regs.LOG_HEAD0),
                await self.bus.read_ok(self.regs.LOG_HEAD1))
        log_status = await self.bus.read_ok(self.regs.LOG_STATUS)
        counters = await self.bus.sector_counters()
        status = await self.bus.read_ok(self.regs.STATUS)
        frozen = await self.spy.frame()
        spy_status = await self.spy.status_beats()
        self.logger.info(f"with TREADY low: POLAR_DED {counters['POLAR_DED']}, FIFO_DROPPED "
                         f"{counters['FIFO_DROPPED']}, LOG_STATUS {log_status:#x}, head "
                         f"{head[0]:#x} {head[1]:#x}, STATUS {status:#x}, SPY_FRAME {frozen:#x}")
        await self.bench.wait_cycles(S.LATENCY)
        await self.drain()

        expected, _ = await self.check(drops=True)
        by_number = SP.status_by_frame(expected)
        counts = [len(by_number[n][2].tracks) for n in numbers]
        problems = []
        if counts != [P.TRACK_CAP - 2] * self.KEPT + [P.TRACK_CAP] * self.DROPPED:
            problems.append(f"the model's track counts {counts}")
        if (counters["POLAR_DED"], counters["FIFO_DROPPED"]) != (self.DROPPED, self.DROPPED):
            problems.append(f"POLAR_DED {counters['POLAR_DED']}, FIFO_DROPPED "
                            f"{counters['FIFO_DROPPED']}, want {self.DROPPED} each")
        if head != (numbers[self.KEPT], LOG_VALID | SUMMARY_POLAR_DED) or \
                log_status & 0x3F != self.DROPPED:
            problems.append(f"log head {head[0]:#x} {head[1]:#x}, LOG_STATUS {log_status:#x}")
        if not status & RG.SPY_FROZEN or frozen != numbers[self.KEPT] or \
                spy_status != by_number[numbers[self.KEPT]][1].pack():
            problems.append(f"STATUS {status:#x}, SPY_FRAME {frozen:#x} with status {spy_status}, "
                            f"want a freeze on {numbers[self.KEPT]:#x}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_repeats_read_nothing(PR.SpreadTest):
    """Repeat matches of two-frame mode are not refined and read no table word.

    With two-frame mode on, the same 16 tracks go in three consecutive frames, so the second and
    third frames find only repeats and report no track, and so does the first of two frames
    without hits, whose union holds the third frame's hits. The tracks then come once more and
    are new again. The words of tracks 0, 5, 10 and 15 hold single-bit
    upsets. POLAR_SEC must count four reads for each frame that reports its tracks and none for
    the frames of repeats, whose trailers still carry EN. Every record, counter and log entry is
    checked with the model.
    """

    SEED = 105
    UPSET_TRACKS = (0, 5, 10, 15)

    async def body(self):
        await self.setup_spread()
        await self.scrub_ctrl(False)
        await self.write_ok(RG.WINDOW_CTRL, RG.window_ctrl())
        await self.bench.wait_cycles(SP.CLEAR)
        for track in self.UPSET_TRACKS:
            await self.upset(1, self.reads[track], [int(self.rng.integers(0, 39))])
        await self.bench.wait_cycles(SP.CLEAR)
        hits = self.layout.hits
        empty = TS.empty_plane(self.build)
        numbers = await self.run.send_and_wait([hits, hits, hits, empty, empty, hits], tail=8)
        await self.drain()
        counters = await self.bus.sector_counters()

        expected, packets = await self.check()
        by_number = SP.status_by_frame(expected)
        counts = [len(by_number[n][2].tracks) for n in numbers]
        found = PR.trailers(packets)
        reporting = sum(1 for count in counts if count)
        unions = [by_number[n][2].union for n in numbers]
        self.logger.info(f"tracks per frame {counts}, unions {unions}, REPEATS "
                         f"{counters['REPEATS']}, POLAR_SEC {counters['POLAR_SEC']}")
        problems = []
        if counts != [P.TRACK_CAP, 0, 0, 0, 0, P.TRACK_CAP]:
            problems.append(f"the model's tracks per frame {counts}")
        if counters["POLAR_SEC"] != len(self.UPSET_TRACKS) * reporting:
            problems.append(f"POLAR_SEC {counters['POLAR_SEC']} for {reporting} frames with tracks")
        if any(found[n] != R.Trailer(True, False) for n in numbers):
            problems.append(f"trailers {[found[n] for n in numbers]}")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_table_write_across_reset(PR.SpreadTest):
    """Refinement table and bin word writes presented across a reset wait for the initializer.

    Three resets follow one another with no traffic. Across the first a write to a refinement
    word of bank 1 is presented from the release of rst_ni, across the second a write to the
    same word of bank 0, which is active, and across the third a write to bank 1's bin word 0.
    Each must be answered only once STATUS.INIT_DONE is set, the first and third with OKAY and
    the second with SLVERR, and the initializer must not undo a write it answered: the word or
    bin word must read back as written, and bank 0's word zero. Bank 1 is then loaded around the
    bin word and swapped in, and frames with the refinement on must be the model's, with the
    bins that the write across the reset gave.
    """

    SEED = 106
    RESPONSE_LIMIT = 3000

    async def write_across_reset(self, address, value):
        """Present a write from the planned reset release until the block answers it.

        Return the accepting cycle, the response cycle and response, and the first cycle in
        which a STATUS poll saw INIT_DONE.
        """
        bench = self.bench
        release = bench.release_at
        state, writer = bench.present_write_across_reset(address, value)
        await bench.wait_until(release + 4)
        await self.wait_init()
        init_seen = bench.cycle
        while state["response"] is None and bench.cycle < release + self.RESPONSE_LIMIT:
            await bench.wait_cycles(1)
        await bench.wait_cycles(2)
        bench.on_cycle.remove(writer)
        self.bus.master.write_if.b_channel.clear()
        return state["accepted"], state["response"], init_seen

    async def one_reset(self, address, value, want, label):
        """Reset, present one write across it, and record it in a fresh model schedule."""
        out = self.bench.plan_reset(self.bench.cycle + 8, 5)
        accepted, response, init_seen = await self.write_across_reset(address, value)
        self.logger.info(f"{label}: out of reset in cycle {out}, write to {address:#x} accepted "
                         f"in cycle {accepted}, answered {response}, INIT_DONE seen by cycle "
                         f"{init_seen}")
        self.schedule = PR.UpsetSchedule(MB.Schedule(self.build))
        self.events = []
        self.track = 0
        problems = []
        if response is None:
            return None, [f"{label}: no response by {self.RESPONSE_LIMIT} cycles"]
        model = self.schedule.write(response[0], address, value)
        if response[1] != want or model != want:
            problems.append(f"{label}: response {response[1]}, the model says {model}, want {want}")
        if response[0] < init_seen - 2 * 20:
            problems.append(f"{label}: answered in cycle {response[0]}, before the initializer "
                            f"was done (seen by cycle {init_seen})")
        return response[0], problems

    async def body(self):
        self.start_polar()
        build = self.build
        self.layout = PR.CodeLayout(build, self.rng)
        self.codes = PR.spread_codes(self.rng)
        self.tables = self.layout.tables(self.codes)
        self.reads = [PR.word_index(p, a, self.BINS) for _, p, a in self.codes]
        self.words = PR.sparse_table(self.rng, self.reads)
        await self.wait_init()
        index = self.reads[0]
        word = int(self.words[index])
        word0, word1 = self.BINS.words()
        problems = []

        # Bank 1's word, bank 0's word and bank 1's bin word, each across its own reset
        _, found = await self.one_reset(PR.table_address(1, index), word, OKAY, "bank 1 word")
        problems += found
        read_back = await self.read_words(1, [index])
        _, found = await self.one_reset(PR.table_address(0, index), word, SLVERR, "bank 0 word")
        problems += found
        refused = await self.read_words(0, [index])
        _, found = await self.one_reset(PR.bins_address(1, 0), word0, OKAY, "bank 1 bin word 0")
        problems += found
        bins = await self.read_bins(1)
        self.logger.info(f"read back: bank 1 word {read_back}, bank 0 word {refused}, bank 1 bin "
                         f"words {[hex(v) for v in bins]}")
        if read_back != [word] or refused != [0] or bins != [word0, 0]:
            problems.append(f"read back {read_back} and {refused}, bin words {bins}, want "
                            f"[{word:#x}], [0] and [{word0:#x}, 0]")

        # Load the rest of bank 1, swap it in and run frames
        self.run = FrameRun(self, int(self.rng.integers(0, 1 << 32)))
        loader = SP.RecordedLoader(self)
        await loader.load_tables(1, self.tables)
        await self.write_ok(SP.road_mode_address(1), self.tables.road_mode)
        await self.load_polar(1, self.words)
        await self.write_ok(PR.bins_address(1, 1), word1)
        await self.swap_with_frame()
        await self.polar_ctrl(True)
        numbers = await self.run.send_and_wait([self.layout.hits] * 3, tail=8)
        await self.drain()
        self.fail_on(problems)

        expected, _ = await self.check()
        by_number = SP.status_by_frame(expected)
        tracks = [(t, f) for n in numbers for t, f in zip(by_number[n][2].tracks,
                                                          by_number[n][2].fitted_tracks)]
        changed = sum(t != f for t, f in tracks)
        self.logger.info(f"{changed} of {len(tracks)} tracks refined after the resets")
        assert tracks and changed == len(tracks), f"{changed} of {len(tracks)} tracks changed"


@pyuvm.test()
class test_polar_random_banks(PR.PolarTest):
    """Random bin words, tables and track codes over the whole code range, bank after bank.

    Each round loads the shadow bank with a bin word of random bases and shifts, 1,024 random
    words with V and S over their whole range and a tenth of them zero, and coefficient bases
    that give the 16 tracks random codes over the whole signed 16-bit range, then swaps it in
    and sends three frames with the refinement on. Every record is checked with the model, and
    the model's refined codes against the specification's table.
    """

    SEED = 107
    ROUNDS = 4
    WATCHDOG = 200_000

    async def body(self):
        self.start_polar()
        build = self.build
        layout = PR.CodeLayout(build, self.rng)
        await self.wait_init()
        await self.scrub_ctrl(False)
        await self.polar_ctrl(True)
        previous = {}
        round_of = {}
        for number in range(self.ROUNDS):
            bank = 1 - number % 2
            shifts = self.rng.integers(0, PL.SHIFT_MAX + 1, 2)
            bases = self.rng.integers(PR.CODE_MIN, PR.CODE_MAX + 1, 2)
            bins = PL.Bins(int(bases[0]), int(bases[1]), int(shifts[0]), int(shifts[1]))
            codes = [tuple(int(v) for v in self.rng.integers(PR.CODE_MIN, PR.CODE_MAX + 1, 3))
                     for _ in range(PR.CodeLayout.TRACKS)]
            words = PR.random_table(self.rng, value=PR.CODE_MAX, slope=PR.CODE_MAX, zero=0.1)
            tables = layout.tables(codes)
            tables.polar = words
            await self.load_bank(bank, tables, words, bins, previous.get(bank))
            previous[bank] = tables
            await self.swap_with_frame()
            sent = await self.run.send_and_wait([layout.hits] * 3, tail=8)
            self.logger.info(f"round {number}: bank {bank}, bins {bins}")
            round_of.update(dict.fromkeys(sent, (words, bins)))
        await self.drain()

        expected, _ = await self.check()
        problems = []
        saturated = 0
        for released, _, result in expected.frames:
            if released.frame not in round_of:
                continue
            words, bins = round_of[released.frame]
            for fitted, track in zip(result.fitted_tracks, result.tracks):
                where = PR.spec_refine(fitted.polar, fitted.azimuth, False, bins, 0)[2]
                word = int(words[PL.BINS * where[0] + where[1]])
                polar, flag = PR.spec_refine(fitted.polar, fitted.azimuth, fitted.saturated,
                                             bins, word)[:2]
                saturated += flag and not fitted.saturated
                if (track.polar, track.saturated) != (polar, flag):
                    problems.append(f"frame {released.frame:#x}: the model refines {fitted} to "
                                    f"{track}, the specification gives {polar}, {flag}")
        self.logger.info(f"{len(round_of)} frames in {self.ROUNDS} rounds, {saturated} tracks "
                         f"saturated by the refinement")
        self.fail_on(problems)


@pyuvm.test()
class test_polar_scrub_bus_race(BusRaceTest):
    """Bus writes and reads of refinement words in the cycles around their scrub.

    The sweep of the road and coefficient race tests on the refinement store: bank 0 is the
    shadow bank, its words ahead of the walk are written and upset in one bit, two locator words
    give the walk's position and pace, and each further word gets a write of new data, a write
    to the next word or a read, started from 24 cycles before to 3 after the cycle predicted for
    its scrub. A written word must end as the bus write's codeword and an upset word beside it as
    its corrected codeword, a read must return the corrected data with OKAY, and SCRUB_SEC and
    the kind 5 log entries must count exactly the write-backs that the RAM model showed.
    """

    SEED = 108
    STORE = "polar"

    def walk_address(self, word):
        _, _, row = self.walk_location(word)
        return self.loader.polar_address(0, row)

    def word_data(self, word, tag):
        return int(self.rng.integers(0, 1 << 32))


@pyuvm.test()
class test_polar_scrub_frame_race(FrameRaceTest):
    """Frame reads of refinement words in the cycles in which the scrubber corrects them.

    The refinement is on. Each of 60 frames has one track of its own class, whose coefficient
    bases alone give its codes, so that frame j reads refinement word 40 + 4j of bank 0, a random
    non-zero word with a single-bit upset. The anchors lie 16 - 3j cycles after the predicted
    scrub of each word, which sweeps the reads across the scrub. Every record must stay
    bit-exact at the latency, every upset word must be corrected and counted once in SCRUB_SEC,
    and POLAR_SEC must fall strictly between none and all of the words read.
    """

    SEED = 109
    FRAMES = 60
    FIRST_CLASS = 8
    FIRST_WORD = 40
    WORD_STEP = 4
    STORE = "polar"
    COUNTER = "POLAR_SEC"
    QUIET_COUNTERS = ("ROAD_SEC", "COEF_SEC")
    DRIFT = 3
    BINS = PR.SPREAD_BINS

    def classes(self):
        return [self.FIRST_CLASS + index for index in range(self.FRAMES)]

    def word(self, index):
        return self.FIRST_WORD + self.WORD_STEP * index

    def race_coefficients(self):
        coefs = np.zeros((P.CLASSES, P.COEFS), dtype=np.int16)
        for index, class_id in enumerate(self.classes()):
            polar_bin, azimuth_bin = divmod(self.word(index), PL.BINS)
            coefs[class_id, 0] = 1000 + index
            coefs[class_id, 7] = self.BINS.polar_base + (polar_bin << self.BINS.polar_shift) + 100
            coefs[class_id, 14] = (self.BINS.azimuth_base + (azimuth_bin << self.BINS.azimuth_shift)
                                   + 50)
        return coefs

    def row_words(self, index, middle, outer):
        words = [0] * P.ROAD_ENTRIES
        words[0] = F.encode_road(middle, 1, outer, 1, self.FIRST_CLASS + index)
        return words

    def scrubbed_row(self, index, key):
        return SC.polar_row(0, *divmod(self.word(index), PL.BINS))

    async def swap(self, cfg, tables, bank, ctrl=0):
        """Give bank 0 its refinement words and bins and turn the refinement on before its swap."""
        if bank == 0:
            words = PL.empty_table()
            for index in range(self.FRAMES):
                while not words[self.word(index)]:
                    words[self.word(index)] = int(self.rng.integers(1, 1 << 32))
            await self.loader.load_polar(0, words, self.BINS)
            await self.write_reg(PR.POLAR_CTRL, PR.POLAR_EN)
            cfg = dict(cfg, polar_on=True)
            tables.polar = words
            tables.polar_bins = self.BINS
        await super().swap(cfg, tables, bank, ctrl)
