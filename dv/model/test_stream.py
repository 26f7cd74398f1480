# =============================================================================
# test_stream.py : self-checks of the STREAM model
# =============================================================================

import glob
import os
import random
import tempfile
import unittest

import yaml

import command
import event as ev
import frame as fr
import gen_stream
import params
from stream import DROP, LOST, SENT, SORT_RELEASE, WIPE, ResetSpan, StreamHit, StreamModel

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "stream")


def single(crossing, bcid, pixels, flags=0, tot_drop=False):
    return fr.Frame(crossing, bcid, flags, tot_drop, fr.split_groups(fr.entries_of_hits(pixels)))


def random_frame(rng, crossing, bcid, geometry, entries):
    pixels = {}
    for _ in range(entries):
        pixels[(rng.randrange(geometry.cols), rng.randrange(geometry.rows))] = rng.randrange(1, 16)
    hits = [(c, r, t) for (c, r), t in pixels.items()]
    entry_list = fr.entries_of_hits(hits)
    rng.shuffle(entry_list)
    return fr.Frame(crossing, bcid, 0, False, fr.split_groups(entry_list)), hits


# =============================================================================
# Frame format
# =============================================================================
class FrameFormat(unittest.TestCase):
    def test_full_header_by_hand(self):
        # One pixel at (0, 0) of core (0, 0): three child masks 0001, each "00"
        bits = fr.FrameEncoder().encode(single(100, 7, [(0, 0, 5)]))
        expected = ("0" + "0" + "0" + format(100, "016b") + format(7, "012b") + "0000"
                    + "1" + "000000" + "000000" + "000000" + "0101" + "0")
        self.assertEqual(bits, expected)

    def test_increment_header(self):
        encoder = fr.FrameEncoder()
        encoder.encode(single(100, 7, [(0, 0, 5)]))
        bits = encoder.encode(single(101, 8, [(9, 9, 3)]))
        # "0" start, "1" increment, EG0(0) = "1", core 1,1 pixel (1,1) of the core
        self.assertEqual(bits[:3], "011")
        self.assertEqual(bits[3:16], "1" + "000001" + "000001")
        bits = encoder.encode(single(104, 11, [(9, 9, 3)]))
        self.assertEqual(bits[:2 + len(ev.exp_golomb(2, 0))], "01" + ev.exp_golomb(2, 0))

    def test_full_header_rules(self):
        cases = [
            ("gap over 255", single(400, 307, [(0, 0, 1)])),
            ("BCID break", single(101, 0, [(0, 0, 1)])),
            ("flag", single(101, 8, [(0, 0, 1)], flags=fr.LATE)),
            ("bcid_err", single(101, 8, [(0, 0, 1)], flags=fr.BCID_ERR)),
            ("tot_drop", single(101, 8, [(0, 0, 1)], tot_drop=True)),
        ]
        for name, item in cases:
            encoder = fr.FrameEncoder()
            encoder.encode(single(100, 7, [(0, 0, 5)]))
            self.assertEqual(encoder.encode(item)[:2], "00", name)
        encoder = fr.FrameEncoder()
        self.assertEqual(encoder.encode(single(100, 7, [(0, 0, 5)]))[:2], "00")
        self.assertEqual(encoder.encode(single(355, 262, [(0, 0, 5)]))[:2], "01")

    def test_bcid_err_leads_the_flags(self):
        bits = fr.FrameEncoder().encode(single(100, 7, [(0, 0, 5)], flags=fr.BCID_ERR | fr.HITS_LOST))
        self.assertEqual(bits[31:35], "1001")
        self.assertEqual(fr.decode_stream(bits)[0][0], "FRAME 100 7 9")

        # The frame after a flagged one may take an increment header
        encoder = fr.FrameEncoder()
        encoder.encode(single(100, 7, [(0, 0, 5)], flags=fr.BCID_ERR))
        self.assertEqual(encoder.encode(single(101, 8, [(0, 0, 5)]))[:2], "01")

    def test_full_header_every_32nd_frame(self):
        encoder = fr.FrameEncoder()
        kinds = []
        for k in range(100):
            kinds.append(encoder.encode(single(1000 + k, k, [(1, 1, 2)]))[1])
        fulls = [k for k, kind in enumerate(kinds) if kind == "0"]
        self.assertEqual(fulls, [0, 32, 64, 96])

    def test_crossing_wraps(self):
        encoder = fr.FrameEncoder()
        encoder.encode(single(65535, 4095, [(0, 0, 5)]))
        bits = encoder.encode(single(0, 0, [(0, 0, 5)]))
        self.assertEqual(bits[:3], "011")
        decoded = fr.decode_stream(fr.FrameEncoder().encode(single(65535, 4095, [(0, 0, 5)])) + bits)
        self.assertEqual(decoded[1][0], "FRAME 0 0 0")

    def test_round_trip_with_fill_and_groups(self):
        rng = random.Random(3)
        geometry = params.Geometry(3, 4)
        encoder = fr.FrameEncoder()
        stream = ""
        expected = []
        crossing = 60000
        bcid = 5
        for _ in range(400):
            step = rng.choice([1, 1, 2, 7, 255, 256, 3000])
            crossing = (crossing + step) % fr.BX_MOD
            bcid = (bcid + step) % params.BCID_MOD if rng.random() > 0.05 else rng.randrange(4096)
            item, hits = random_frame(rng, crossing, bcid, geometry, rng.choice([1, 3, 20, 70]))
            item.flags = rng.choice([0] * 8 + [1, 2, 4, 6, 8, 12, 15])
            item.tot_drop = rng.random() < 0.05
            stream += encoder.encode(item)
            if rng.random() < 0.3:
                stream += "1" * (64 - len(stream) % 64)
            shown = [(c, r, None if item.tot_drop else t) for c, r, t in hits]
            expected.append(fr.text_lines(crossing, bcid, item.flags, shown))
        decoded = fr.decode_stream(stream, geometry.n_ccol, geometry.n_crow)
        self.assertEqual(decoded, expected)
        self.assertGreater(sum(1 for item in expected if len(item) > 17), 50)

    def test_group_split(self):
        pixels = [(c, r, 1) for c in range(8) for r in range(8)]
        entries = fr.entries_of_hits(pixels)
        groups = fr.split_groups(entries)
        self.assertEqual([len(g) for g in groups], [16])
        pixels = [(c, r, 1) for c in range(16) for r in range(8)]
        groups = fr.split_groups(fr.entries_of_hits(pixels))
        self.assertEqual([len(g) for g in groups], [16, 16])


# =============================================================================
# Fine time in frames
# =============================================================================
def timed(crossing, bcid, pixels, ft_bits=3, tot_drop=False):
    item = single(crossing, bcid, pixels, tot_drop=tot_drop)
    item.ft_bits = ft_bits
    return item


class FineTime(unittest.TestCase):
    def test_full_header_with_options_by_hand(self):
        # Pixel (0, 0) of core (0, 0) with ToT 5 and bin 6
        bits = fr.FrameEncoder().encode(timed(100, 7, [(0, 0, 5, 6)]))
        expected = ("0" + "1" + "00000000" + "0011" + "0" + format(100, "016b") + format(7, "012b")
                    + "0000" + "1" + "000000" + "000000" + "000000" + "0101" + "110" + "0")
        self.assertEqual(bits, expected)
        self.assertEqual(fr.decode_stream(bits), [["FRAME 100 7 0 3", "HIT 0 0 5 6"]])

    def test_tot_drop_leaves_the_bin_alone(self):
        bits = fr.FrameEncoder().encode(timed(100, 7, [(0, 0, 5, 2)], ft_bits=2, tot_drop=True))
        self.assertEqual(bits[1:14], "1" + "00000000" + "0010")
        self.assertEqual(bits[14], "1")
        self.assertEqual(bits[-3:], "100")
        self.assertEqual(fr.decode_stream(bits), [["FRAME 100 7 0 2", "HIT 0 0 - 2"]])

    def test_increment_inherits_the_options(self):
        encoder = fr.FrameEncoder()
        stream = encoder.encode(timed(100, 7, [(0, 0, 5, 6)]))
        bits = encoder.encode(timed(101, 8, [(9, 9, 3, 1)]))
        self.assertEqual(bits[:3], "011")
        self.assertEqual(bits[-8:], "0011" + "001" + "0")
        decoded = fr.decode_stream(stream + bits)
        self.assertEqual(decoded[1], ["FRAME 101 8 0 3", "HIT 9 9 3 1"])

    def test_ft_change_forces_a_full_header(self):
        for before, after in ((0, 3), (3, 0), (2, 3)):
            encoder = fr.FrameEncoder()
            stream = encoder.encode(timed(100, 7, [(0, 0, 5, 1)], ft_bits=before))
            bits = encoder.encode(timed(101, 8, [(0, 0, 5, 1)], ft_bits=after))
            self.assertEqual(bits[1:10] if after else bits[1], "100000000" if after else "0")
            self.assertEqual(fr.decode_stream(stream + bits)[1][0], "FRAME 101 8 0" + (f" {after}" if after else ""))

    def test_options_never_look_like_an_increment(self):
        # EG0(delta - 1) for every delta an increment header may carry
        for delta in range(1, fr.FRAME_DELTA_MAX + 1):
            self.assertNotEqual(ev.exp_golomb(delta - 1, 0)[:8], "00000000")

    def test_bad_options_are_rejected(self):
        for options in ("0000", "0100", "1011", "1000"):
            bits = ("0" + "1" + "00000000" + options + "0" + format(100, "016b") + format(7, "012b")
                    + "0000" + "0")
            with self.assertRaises(ValueError, msg=options):
                fr.decode_stream(bits)

    def test_round_trip_with_fine_time(self):
        rng = random.Random(5)
        geometry = params.Geometry(2, 3)
        encoder = fr.FrameEncoder()
        stream = ""
        expected = []
        crossing = 1000
        for _ in range(300):
            step = rng.choice([1, 1, 3, 300])
            crossing = (crossing + step) % fr.BX_MOD
            ft_bits = rng.choice([0, 3, 3, 3, 1, 2])
            pixels = {}
            for _ in range(rng.choice([1, 4, 30])):
                pixels[(rng.randrange(geometry.cols), rng.randrange(geometry.rows))] = (
                    rng.randrange(1, 16), rng.randrange(1 << max(ft_bits, 1)) if ft_bits else 0)
            hits = [(c, r, t, f) for (c, r), (t, f) in pixels.items()]
            item = fr.Frame(crossing, crossing % params.BCID_MOD, 0, rng.random() < 0.2,
                            fr.split_groups(fr.entries_of_hits(hits)), ft_bits=ft_bits)
            stream += encoder.encode(item)
            if rng.random() < 0.2:
                stream += "1" * (64 - len(stream) % 64)
            shown = [(c, r, None if item.tot_drop else t, f) for c, r, t, f in hits]
            expected.append(fr.text_lines(crossing, item.bcid, 0, shown, ft_bits))
        self.assertEqual(fr.decode_stream(stream, geometry.n_ccol, geometry.n_crow), expected)
        self.assertLess(encoder.full_headers, 250)

    def test_either_mode_text(self):
        item = timed(100, 7, [(1, 0, 5, 6)])
        item.ft_either = True
        self.assertEqual(fr.frame_text(item), ["FRAME 100 7 0 *", "HIT 1 0 5 *"])


class FineTimeModel(unittest.TestCase):
    def builder(self, **extra):
        case = {"name": "ft", "seed": 4, "geometry": {"n_ccol": 1, "n_crow": 1, "tag_bits": 6}}
        case["geometry"].update(extra)
        return gen_stream.StreamBuilder(case)

    def bins_of(self, b, pulses, masked=None):
        """Hit bins as run_stream finds them, and the bin of each pulse start."""
        waveforms = {}
        for n, col, row, length, *chosen in pulses:
            b.pulse(n, col, row, length, *chosen)
            waveforms.setdefault((col, row), []).append((n, n + length - 1))
        hits = gen_stream.pixel_hits(waveforms, masked or {}, b.ignored, b.leading_bins([]))
        bins = {(n, col, row): ft for (n, col, row, _), ft in b.pulse_bins()}
        return {(h.crossing, h.col, h.row): h.ft for h in hits}, bins

    def test_leading_edge_carries_its_bin(self):
        b = self.builder()
        found, bins = self.bins_of(b, [(200, 1, 1, 3), (210, 1, 1, 2), (200, 2, 2, 5)])
        self.assertEqual(found[(200, 1, 1)], bins[(200, 1, 1)])
        self.assertEqual(found[(210, 1, 1)], bins[(210, 1, 1)])
        self.assertEqual(found[(200, 2, 2)], bins[(200, 2, 2)])
        self.assertTrue(all(0 <= v < 8 for v in bins.values()))

    def test_input_high_before_gives_bin_0(self):
        # Unmasked while high: masked to edge 204, high from 200 to 220
        b = self.builder()
        found, _ = self.bins_of(b, [(200, 3, 3, 21, 5)], {(3, 3): [(100, 204)]})
        self.assertEqual(found, {(205, 3, 3): 0})

    def test_first_sample_after_matrix_reset_gives_bin_0(self):
        b = self.builder()
        end = b.reset_matrix(300, 4)
        first = end - 1 + params.BX_RESET_EDGES + 1
        found, _ = self.bins_of(b, [(290, 0, 0, 40, 3), (first, 1, 1, 3, 6), (first + 1, 2, 1, 3, 7)])
        self.assertEqual(found[(first, 0, 0)], 0)
        self.assertEqual(found[(first, 1, 1)], 0)
        self.assertEqual(found[(first + 1, 2, 1)], 7)

    def test_adjacent_pulses_make_one_hit(self):
        b = self.builder()
        found, bins = self.bins_of(b, [(400, 4, 4, 3), (403, 4, 4, 3)])
        self.assertEqual(found, {(400, 4, 4): bins[(400, 4, 4)]})

    def test_no_fine_time_build(self):
        b = self.builder(ft_bits=0)
        found, bins = self.bins_of(b, [(200, 1, 1, 3)])
        self.assertEqual((found, bins), ({(200, 1, 1): 0}, {(200, 1, 1): 0}))
        b.write(b.lock_edge, "CTRL", 3)
        self.assertEqual(b.regs["CTRL"], 1)
        self.assertEqual(b.ft_changes[-1][2], False)

    def test_modes_near_a_write(self):
        model = StreamModel(params.Geometry(1, 1), [], [], [(0, 0)], ft_bits=3,
                            ft_changes=[(1000, 1008, True), (3000, 3008, False)])
        self.assertEqual(model.ft_modes(900, 900), [0])
        self.assertEqual(model.ft_modes(1000 - SORT_RELEASE - 8, 0), [0, 3])
        self.assertEqual(model.ft_modes(1008 - SORT_RELEASE, 0), [3])
        self.assertEqual(model.ft_modes(2000, 2000), [3])
        # A late entry holds the frame start back
        self.assertEqual(model.ft_modes(2800, 3000), [0, 3])
        self.assertEqual(model.ft_modes(3100, 0), [0])


# =============================================================================
# Behaviour
# =============================================================================
class Behaviour(unittest.TestCase):
    geometry = params.Geometry(2, 2)

    def model(self, hits, bcr=(), epochs=((10, -9),), **kwargs):
        return StreamModel(self.geometry, hits, list(bcr), list(epochs), **kwargs)

    def test_count_and_bcid(self):
        model = self.model([], bcr=[100, 3664])
        self.assertEqual(model.count(10), 1)
        self.assertEqual(model.bcid(50), 41)
        self.assertEqual(model.bcid(100), 0)
        self.assertEqual(model.bcid(3663), 3563)
        self.assertEqual(model.bcid(3664), 0)

    def test_periphery_reset_epoch(self):
        builder = gen_stream.StreamBuilder({"name": "t", "geometry": {"n_ccol": 2, "n_crow": 2}})
        builder.reset_periphery(2000, 20)
        first, offset = builder.epochs()[1]
        self.assertEqual(first, 2000 + 19 + 3)
        before = (first - 9) % fr.BX_MOD
        self.assertEqual(first + offset, (before - 1) % 512 + 1)
        self.assertEqual((offset - (-9)) % 512, 0)

        # Before the first BCR of an epoch the reference count is 0
        model = self.model([], bcr=[100], epochs=builder.epochs())
        self.assertEqual(model.bcid(first + 10), (first + 10 + offset) % 4096)

    def test_held_periphery_reset(self):
        """A reset of fewer than eight edges ends at its seventh edge, and
        hits from e + 3 are recorded under hist_lost."""
        for length, last in ((1, 2007), (4, 2007), (7, 2007), (8, 2007), (12, 2011)):
            with self.subTest(length=length):
                builder = gen_stream.StreamBuilder({"name": "t", "geometry": {"n_ccol": 2, "n_crow": 2}})
                end = builder.reset_periphery(2000, length)
                self.assertEqual(end, last + 1)
                self.assertEqual(builder.per_spans[-1], ResetSpan(2000, last + 1))
                self.assertEqual(builder.epochs()[1][0], last + 3)
                self.assertEqual(builder.relock_after(end), builder._lock_after(last + 3))
                model = self.model([], epochs=builder.epochs(), per_resets=builder.per_spans)
                self.assertEqual(model.hist_lost_range(last + 3), (True, True))
                self.assertEqual(model.hist_lost_range(last + 2), (False, False))

    def test_hist_lost_range(self):
        model = self.model([], bx_resets=[ResetSpan(1000, 1004)])
        self.assertEqual(model.hist_lost_range(1000 - 385), (False, False))
        self.assertEqual(model.hist_lost_range(1000 - 384), (True, False))
        self.assertEqual(model.hist_lost_range(990), (True, True))
        self.assertEqual(model.hist_lost_range(1007), (True, True))
        self.assertEqual(model.hist_lost_range(1008), (False, False))

    def test_crowded_region_drops(self):
        hits = [StreamHit(100 + k, 0, 0, 15, 15) if k % 2 == 0 else StreamHit(100 + k, 1, 0, 15, 15)
                for k in range(6)]
        model = self.model(hits)
        model.classify(exact=False)
        self.assertEqual([h.fate for h in model.hits], [SENT] * 4 + [DROP] * 2)

    def test_sparse_hits_are_exact(self):
        hits = [StreamHit(100 + 50 * k, k % 16, k % 16, 3, 3) for k in range(20)]
        frames, flags = self.model(hits, bcr=[50]).classify(exact=True)
        self.assertEqual(len(frames), 20)
        self.assertTrue(all(may == must == 0 for may, must in flags.values()))

    def test_certain_late_entries(self):
        # 64 saturated entries in one DC over four crossings: the last grants
        # come too late for their slots whatever the order
        hits = [StreamHit(100 + k, p % 2, 2 * r + p // 2, 15, 15) for k in range(4) for r in range(8)
                for p in [(k + r) % 4]]
        model = self.model(hits)
        keys = list(model.entries())
        self.assertEqual(model.min_late_entries(keys), 0)
        hits = [StreamHit(100 + k, 2 * dc + p % 2, 2 * r + p // 2, 15, 15) for dc in range(1)
                for k in range(4) for r in range(16) for p in [(k + r) % 4]]
        model = StreamModel(params.Geometry(1, 4), hits, [], [(6, -5)])
        self.assertEqual(model.min_late_entries(list(model.entries())), 3)


# =============================================================================
# Cases
# =============================================================================
class Cases(unittest.TestCase):
    def test_every_case_generates(self):
        paths = sorted(glob.glob(os.path.join(CASES, "*.yaml")))
        self.assertGreaterEqual(len(paths), 10)
        for path in paths:
            with open(path) as f:
                case = yaml.safe_load(f)
            if case["name"] in ("wrap", "overload"):
                continue
            with tempfile.TemporaryDirectory() as out:
                builder, frames, _ = gen_stream.generate(case, out)
                fates = {h.fate for h in builder.model.hits}
                if case.get("exact", True):
                    self.assertEqual(fates, {SENT}, case["name"])
                    self.assertEqual(len(frames), len(builder.model.by_crossing))
                with open(os.path.join(out, "hits.txt")) as f:
                    self.assertIn("ACCOUNT", f.read())

    def test_counters_across_clear(self):
        with open(os.path.join(CASES, "cnt_clear.yaml")) as f:
            case = yaml.safe_load(f)
        with tempfile.TemporaryDirectory() as out:
            builder, _, _ = gen_stream.generate(case, out)
        self.assertEqual(len(builder.clears), 1)
        clear = builder.clears[0]
        reads = [(edge, addr, value(builder, edge) if callable(value) else value)
                 for edge, addr, value in sorted(builder.reads, key=lambda r: r[0])]
        accepted = [(edge, value) for edge, addr, value in reads
                    if addr == gen_stream.STREAM_ADDRESS["HITS_ACCEPTED"]]
        hits = builder.model.hits
        self.assertEqual(accepted[0][1], len([h for h in hits if h.crossing < clear]))
        self.assertGreater(accepted[0][1], 0)
        self.assertEqual(accepted[1][1], 0)
        self.assertEqual(accepted[2][1], len([h for h in hits if h.crossing >= clear]))
        self.assertGreater(accepted[2][1], 0)
        block = [value for edge, addr, value in reads if clear < edge < accepted[2][0]]
        self.assertEqual(len(block), 10)
        self.assertEqual(block, [0] * 10)
        self.assertFalse([line for line in builder.checks if line.startswith("FRAME_COUNT")])

    def test_reset_fates(self):
        with open(os.path.join(CASES, "reset_per.yaml")) as f:
            case = yaml.safe_load(f)
        with tempfile.TemporaryDirectory() as out:
            builder, _, _ = gen_stream.generate(case, out)
        span = builder.per_spans[0]
        for hit in builder.model.hits:
            if span.start - SORT_RELEASE < hit.crossing <= span.end + 1:
                self.assertEqual(hit.fate, LOST)
            if hit.crossing > span.end + 1:
                self.assertEqual(hit.fate, SENT)
        self.assertTrue([h for h in builder.model.hits if h.crossing == span.end + 1])
        self.assertTrue([h for h in builder.model.hits if h.crossing == span.end + 2])
        with open(os.path.join(CASES, "reset_bx.yaml")) as f:
            case = yaml.safe_load(f)
        with tempfile.TemporaryDirectory() as out:
            builder, _, _ = gen_stream.generate(case, out)
        span = builder.bx_spans[0]
        self.assertFalse([h for h in builder.model.hits if span.start <= h.crossing <= span.end + 3])
        self.assertTrue(all(h.fate in (SENT, WIPE) for h in builder.model.hits))

    def test_reset_bx_leaf(self):
        with open(os.path.join(CASES, "reset_bx_leaf.yaml")) as f:
            case = yaml.safe_load(f)
        with tempfile.TemporaryDirectory() as out:
            builder, _, _ = gen_stream.generate(case, out)
            with open(os.path.join(out, "hits.txt")) as f:
                flags = {int(x[1]): (int(x[3], 16), int(x[4], 16)) for x in (l.split() for l in f) if x[0] == "X"}
        span = builder.bx_spans[0]
        release = span.end + 4
        self.assertFalse([h for h in builder.model.hits if span.start <= h.crossing < release])
        for c in (release, release + 1, release + 2):
            self.assertTrue(builder.model.by_crossing[c])
            self.assertTrue(all(h.fate == SENT for h in builder.model.by_crossing[c]))
            self.assertEqual(flags[c], (0, 0))
        before = [c for c in flags if span.start - 56 <= c < span.start]
        self.assertTrue(before)
        self.assertTrue(all(flags[c][1] & fr.HIST_LOST for c in before))
        self.assertIn((release + 2, 5, 6, 3), builder.pulses)
        self.assertEqual(sorted((h.col, h.row) for h in builder.model.by_crossing[release + 2]
                                if (h.col, h.row) in ((4, 6), (5, 6))), [(4, 6)])

    def test_short_resets(self):
        with open(os.path.join(CASES, "reset_per_short.yaml")) as f:
            case = yaml.safe_load(f)
        with tempfile.TemporaryDirectory() as out:
            builder, _, _ = gen_stream.generate(case, out)
        model = builder.model
        self.assertEqual([length for n, domain, length in builder.resets if domain == "per" and n > 0],
                         list(range(1, 8)))
        self.assertEqual([span.end - span.start for span in builder.per_spans], [gen_stream.gen.RESET_HOLD] * 7)
        nibbles = list(builder.stream.nibble_stream(builder.stream.slot_at(builder.final_edge)))
        spans = builder.per_spans + [ResetSpan(builder.final_edge, builder.final_edge)]
        for span, following in zip(spans, spans[1:]):
            last = span.end - 1
            for hit in model.hits:
                if span.start - SORT_RELEASE < hit.crossing <= last + 2:
                    self.assertEqual(hit.fate, LOST)
            self.assertTrue([h for h in model.hits if h.crossing == last + 2])
            recorded = [h for h in model.hits if h.crossing == last + 3]
            self.assertEqual({h.fate for h in recorded}, {SENT})
            self.assertEqual(model.hist_lost_range(last + 3), (True, True))

            # The decoder, out of reset from edge e + 3, locks at the second
            # sync, and the read after it is the first symbol that acts
            decoder = command.Decoder().run([(e, v) for e, v in nibbles if last + 3 <= e < following.start])
            relock = builder.relock_after(span.end)
            self.assertEqual(decoder.locks[0], relock - 1)
            acted = [(kind, data) for _, kind, data in decoder.acted if kind != "sync"]
            self.assertEqual(acted[0], ("read", (gen_stream.STREAM_ADDRESS["STORM_THR"], None)))

    def test_chip_load_within_budget(self):
        result = gen_stream.chip_load(crossings=500)
        self.assertGreater(result["pixel hits"], 3000)
        self.assertLess(result["load"], 0.85)


if __name__ == "__main__":
    unittest.main()
