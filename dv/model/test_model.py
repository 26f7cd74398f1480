# =============================================================================
# test_model.py : self-checks of the reference model
# =============================================================================

import os
import random
import tempfile
import unittest

import numpy as np
import yaml

import command
import event as ev
import gen
import link
import params
import stimulus
from trig import FLAG_NAMES, Event, Hit, HistoryPoint, Trigger, TrigModel, Unpredictable, check_stuck, pixel_hits

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")


def generate_case(name):
    with open(os.path.join(CASES, name + ".yaml")) as f:
        case = yaml.safe_load(f)
    out = tempfile.mkdtemp(prefix="erc_model_")
    builder, events, _ = gen.generate(case, out)
    return builder, events, out


def random_event(rng, geometry, window, tot_drop=False):
    flags = {name: rng.random() < 0.1 for name in FLAG_NAMES}
    event = Event(label=rng.randrange(256), bcid=rng.randrange(4096), trig_cnt=rng.randrange(65536),
                  crossing=0, window=window, flags=flags, evq_lost=rng.choice([0, 0, 3]))
    event.dropped = rng.choice([0, 0, 17])
    for _ in range(window):
        pixels = {(rng.randrange(geometry.cols), rng.randrange(geometry.rows))
                  for _ in range(rng.choice([0, 1, 5, 40]))}
        event.frames.append([Hit(0, c, r, rng.randrange(1, 16)) for c, r in pixels])
    return event


# =============================================================================
# Command code
# =============================================================================
class CommandCode(unittest.TestCase):
    def test_distance_of_all_codewords(self):
        words = np.array([command.codeword(d) for d in range(2048)], dtype=np.uint32)
        xor = words[:, None] ^ words[None, :]
        weight = np.zeros_like(xor)
        for bit in range(16):
            weight += (xor >> bit) & 1
        np.fill_diagonal(weight, 99)
        self.assertGreaterEqual(int(weight.min()), 4)
        self.assertEqual(len(set(words.tolist())), 2048)

    def test_named_symbols(self):
        self.assertEqual(command.IDLE, 0x0213)
        self.assertEqual(command.SYNC, 0x04BF)
        self.assertEqual(command.BCR, 0x0816)
        self.assertEqual(command.ECR, 0x0A05)
        self.assertEqual(command.WRITE, 0x0C03)
        self.assertEqual(command.READ, 0x0E10)
        self.assertEqual(command.data_byte(0xA5), 0x54BA)
        self.assertEqual(command.trigger(1, 0), 0x8809)

    def test_single_and_double_errors_are_not_codewords(self):
        for symbol in (command.IDLE, command.SYNC, command.trigger(0xF, 63), command.data_byte(0x5A)):
            for i in range(16):
                self.assertFalse(command.is_codeword(symbol ^ (1 << i)))
                for j in range(i + 1, 16):
                    self.assertFalse(command.is_codeword(symbol ^ (1 << i) ^ (1 << j)))

    def test_crc(self):
        self.assertEqual(command.crc16(b"123456789"), 0x29B1)
        self.assertEqual(command.crc16([0x00, 0x01, 0x00, 0x00, 0x01, 0xF4]), 0x38EB)
        frame = command.write_frame(0x1234, 0xDEADBEEF)
        self.assertEqual(len(frame), 9)
        body = [command.data_of(s) & 0xFF for s in frame[1:]]
        self.assertEqual(command.crc16(body), 0)
        self.assertEqual(command.crc16([command.data_of(s) & 0xFF for s in command.read_frame(0xFF)[1:]]), 0)

    def test_sync_every_32_symbols(self):
        stream = command.CommandStream(16)
        stream.place(16, [command.BCR] * 40, ("bcr",))
        symbols = {}
        for edge, nibble in stream.nibble_stream(70):
            slot = (edge - 16) // 4
            symbols[slot] = symbols.get(slot, 0) << 4 | nibble
        for slot, symbol in symbols.items():
            self.assertEqual(symbol == command.SYNC, slot % 32 == 0)


def symbol_stream(slots):
    """Nibbles from edge 6, slot 0 at edge 16, with symbols in the given slots."""
    stream = command.CommandStream(16)
    for slot, symbol in slots.items():
        stream.slots[slot] = (symbol, ("test",))
    return [(e, 0) for e in range(6, 16)] + list(stream.nibble_stream(32 * 12))


class Decoder(unittest.TestCase):
    def _stream(self, slots):
        return symbol_stream(slots)

    def test_lock_after_two_syncs_and_clean_symbols(self):
        nibbles = self._stream({100: command.trigger(0x5, 9), 101: command.BCR})
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(decoder.locks, [16 + 4 * 32 + 3])
        kinds = [kind for _, kind, _ in decoder.acted if kind != "sync"]
        self.assertEqual(kinds, ["trigger", "bcr"])
        self.assertEqual(set(decoder.count.values()), {0})

    def test_two_missed_syncs_lose_and_relock_one_interval_later(self):
        nibbles = self._stream({})
        for slot in (128, 160):
            index = [e for e, _ in nibbles].index(16 + 4 * slot)
            edge, value = nibbles[index + 1]
            nibbles[index + 1] = (edge, value ^ 0b0110)
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(len(decoder.losses), 1)
        self.assertEqual(decoder.locks[1] - decoder.losses[0], 4 * 32 - 1)
        self.assertEqual(decoder.count["invalid"], 2)

    def test_lost_nibble_moves_the_lock(self):
        nibbles = self._stream({})
        values = [v for _, v in nibbles]
        del values[16 + 4 * 100 - 6]
        nibbles = [(6 + i, v) for i, v in enumerate(values)]
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(decoder.count["lock_loss"], 1)
        self.assertEqual(decoder.losses, [])


class HeldLock(unittest.TestCase):
    """Slip reports of an interval whose lock holds at the closing sync. The
    interval opens with the sync of slot 96 and is judged at slot 128."""

    OPEN  = 16 + 4 * 96
    JUDGE = 16 + 4 * 128 + 4

    # Trigger(3, 40) with the first nibble of IDLE behind it reads as
    # trigger(10, 5) one nibble late
    SENT       = command.trigger(3, 40)
    MISALIGNED = (10, 5)

    def _nibbles(self, slots, drop=None, repeat=None, flips=()):
        """Symbol stream with one nibble lost at edge drop, one nibble
        repeated at edge repeat, and (edge, mask) bit flips."""
        nibbles = symbol_stream(slots)
        start = nibbles[0][0]
        values = [v for _, v in nibbles]
        for edge, mask in flips:
            values[edge - start] ^= mask
        if drop is not None:
            del values[drop - start]
            values.append(values[-4])
        if repeat is not None:
            values.insert(repeat - start, values[repeat - start])
            del values[-1]
        return [(start + i, v) for i, v in enumerate(values)]

    def _held(self, decoder):
        return [s for s in decoder.slips if s["held"]]

    def test_slip_and_slip_back_around_a_trigger_give_one_held_report(self):
        nibbles = self._nibbles({110: self.SENT}, drop=16 + 4 * 100 + 1, repeat=16 + 4 * 120 + 1)
        decoder = command.Decoder().run(nibbles)
        triggers = [detail for _, kind, detail in decoder.acted if kind == "trigger"]
        self.assertEqual(triggers, [self.MISALIGNED])
        self.assertEqual(decoder.count["lock_loss"], 0)
        self.assertGreater(decoder.count["invalid"], 0)
        self.assertEqual(len(decoder.slips), 1)
        slip = decoder.slips[0]
        self.assertEqual((slip["held"], slip["loss"]), (True, False))
        self.assertEqual((slip["edge"], slip["first"], slip["span"]), (self.JUDGE, self.OPEN, 129))
        self.assertEqual(slip["kinds"], {"trig"})

    def test_slip_and_slip_back_without_a_command_give_no_report(self):
        nibbles = self._nibbles({}, drop=16 + 4 * 100 + 1, repeat=16 + 4 * 120 + 1)
        decoder = command.Decoder().run(nibbles)
        self.assertGreater(decoder.count["invalid"], 0)
        self.assertEqual(decoder.count["lock_loss"], 0)
        self.assertEqual(decoder.slips, [])

    def test_single_bit_error_with_a_trigger_gives_a_held_report(self):
        slots = {105: command.trigger(0x5, 9), 130: command.trigger(0x1, 2)}
        nibbles = self._nibbles(slots, flips=[(16 + 4 * 112 + 2, 0b0100)])
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(decoder.count["invalid"], 1)
        self.assertEqual(len(decoder.slips), 1)
        slip = decoder.slips[0]
        self.assertEqual((slip["held"], slip["loss"], slip["edge"], slip["span"]), (True, False, self.JUDGE, 129))
        self.assertEqual(slip["kinds"], {"trig"})

        # Without the trigger, or with the error in the next interval, nothing
        decoder = command.Decoder().run(self._nibbles({}, flips=[(16 + 4 * 112 + 2, 0b0100)]))
        self.assertEqual((decoder.count["invalid"], decoder.slips), (1, []))
        decoder = command.Decoder().run(self._nibbles({105: command.trigger(0x5, 9)},
                                                      flips=[(16 + 4 * 140 + 2, 0b0100)]))
        self.assertEqual((decoder.count["invalid"], decoder.slips), (1, []))

    def test_inexact_slot_sync_marks_the_interval_it_ends(self):
        nibbles = self._nibbles({105: command.BCR}, flips=[(16 + 4 * 128 + 1, 0b0010)])
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(decoder.count["invalid"], 1)
        self.assertEqual([(s["held"], s["edge"], s["kinds"]) for s in decoder.slips],
                         [(True, self.JUDGE, {"bcr"})])

    def test_missed_slot_reports_at_the_next_sync_with_span_257(self):
        nibbles = self._nibbles({105: command.ECR}, flips=[(16 + 4 * 128 + 1, 0b0110)])
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(decoder.count["lock_loss"], 0)
        self.assertEqual([(s["held"], s["first"], s["span"], s["kinds"]) for s in decoder.slips],
                         [(True, self.OPEN, 257, {"ecr"})])

    def test_move_has_held_clear_and_clears_the_mark(self):
        slots = {105: command.trigger(0x5, 9), 140: command.trigger(0x2, 3)}
        nibbles = self._nibbles(slots, drop=16 + 4 * 110 + 1, flips=[(16 + 4 * 100 + 2, 0b0100)])
        decoder = command.Decoder().run(nibbles)
        self.assertEqual(decoder.count["lock_loss"], 1)
        self.assertEqual([(s["held"], s["loss"], s["span"]) for s in decoder.slips], [(False, False, 129)])


# =============================================================================
# Event format
# =============================================================================
class EventFormat(unittest.TestCase):
    def test_worked_example(self):
        event = Event(label=9, bcid=100, trig_cnt=7, crossing=0, window=1,
                      flags=dict.fromkeys(FLAG_NAMES, False))
        event.frames = [[Hit(0, 7, 1, 6), Hit(0, 6, 0, 3), Hit(0, 6, 1, 5), Hit(0, 7, 0, 4)]]
        expected = ("0" "0" "00001001" "000001100100" "0000000000000111" "1" "110"
                    "100100111111" "0011010001010110" "00" "0" "0")
        self.assertEqual(ev.encode(event), expected)
        self.assertEqual(ev.text(event), ["EVENT 9 100 7", "FRAME 0", "HIT 6 0 3", "HIT 7 0 4",
                                          "HIT 6 1 5", "HIT 7 1 6", "END 4 0 0 000"])

    def test_bcid_err_trailer(self):
        event = Event(label=9, bcid=100, trig_cnt=7, crossing=0, window=1,
                      flags=dict.fromkeys(FLAG_NAMES, False))
        event.frames = [[Hit(0, 6, 0, 3)]]
        clean = ev.encode(event)
        event.flags["bcid_err"] = True
        flagged = ev.encode(event)
        self.assertEqual(flagged, clean[:-1] + "1" + "10000000000" + "0" * 32)
        self.assertEqual(ev.text(event)[-1], "END 1 0 0 400")
        self.assertEqual(ev.decode(ev.BitReader(flagged)), ev.text(event))

        # Every other flag keeps its bit
        event.flags = dict.fromkeys(FLAG_NAMES, False)
        event.flags["cmd_slip"] = True
        self.assertEqual(ev.text(event)[-1], "END 1 0 0 200")
        event.flags["timeout"] = True
        self.assertEqual(ev.encode(event)[-43:-32], "01000000001")

    def test_code_tables(self):
        self.assertEqual([ev.exp_golomb(v, 0) for v in (0, 1, 2, 3, 6)], ["1", "010", "011", "00100", "00111"])
        self.assertEqual([ev.exp_golomb(v, 1) for v in (0, 1, 2, 3, 6)], ["10", "11", "0100", "0101", "001000"])
        codes = [ev.mask_code(m) for m in range(1, 16)]
        for a in codes:
            for b in codes:
                if a != b:
                    self.assertFalse(b.startswith(a), f"{a} is a prefix of {b}")

    def test_full_core_tree_is_126_bits(self):
        code, order = ev.tree_code({(x, y): 1 for x in range(8) for y in range(8)})
        self.assertEqual(len(code), 126)
        self.assertEqual(len(order), 64)

    def test_round_trip(self):
        rng = random.Random(7)
        geometry = params.Geometry(6, 48)
        for trial in range(300):
            tot_drop = trial % 5 == 0
            event = random_event(rng, geometry, rng.randrange(1, 9), tot_drop)
            if trial % 7 == 0:
                event.flags = {name: name == "rej_capacity" for name in FLAG_NAMES}
                event.frames = []
            stream = ev.encode(event, tot_drop)
            reader = ev.BitReader(stream)
            self.assertEqual(ev.decode(reader), ev.text(event, tot_drop))
            self.assertEqual(reader.position, len(stream))


# =============================================================================
# Lanes
# =============================================================================
class Lanes(unittest.TestCase):
    def test_scrambler_round_trip(self):
        tx, rx = link.Scrambler(), link.Scrambler()
        rng = random.Random(3)
        for _ in range(50):
            payload = rng.getrandbits(64)
            self.assertEqual(rx.descramble(tx.scramble(payload)), payload)

    def test_scrambler_recovers_after_58_bits(self):
        tx, rx = link.Scrambler(), link.Scrambler()
        rng = random.Random(4)
        rx.history = [0] * 58
        first = rng.getrandbits(64)
        rx.descramble(tx.scramble(first))
        second = rng.getrandbits(64)
        self.assertEqual(rx.descramble(tx.scramble(second)), second)

    def test_lane_round_trip(self):
        rng = random.Random(5)
        geometry = params.Geometry(2, 2)
        lanes = link.LinkModel(align_period=40, ctrl_cap=4)
        sent, reads = [], []
        words = [[] for _ in range(params.LANES)]
        for t in range(1500):
            if rng.random() < 0.05:
                event = random_event(rng, geometry, rng.randrange(1, 4))
                sent.append(ev.text(event))
                lanes.offer_event(ev.encode(event))
            if rng.random() < 0.01:
                reads.append((rng.randrange(1 << 16), rng.getrandbits(32)))
                lanes.offer_readback(*reads[-1])
            for lane, word in enumerate(lanes.crossing()):
                words[lane].append(word)
        for t in range(300):
            for lane, word in enumerate(lanes.crossing()):
                words[lane].append(word)
        self.assertTrue(lanes.idle())
        events, readbacks, markers = link.receive(words)
        self.assertEqual(events, sent)
        self.assertEqual(readbacks, reads)
        self.assertEqual([m[0] for m in markers[::4]], list(range(0, 40 * len(markers) // 4, 40)))
        self.assertEqual(lanes.index * link.BLOCK_W, 33 * 32 * lanes.index // 16)


# =============================================================================
# Stimulus
# =============================================================================
class Stimulus(unittest.TestCase):
    def test_cluster_mean_and_rate(self):
        self.assertAlmostEqual(stimulus.MEAN_CLUSTER, 4.0)
        geometry = params.Geometry(6, 48)
        rng = np.random.default_rng(2)
        pulses = stimulus.draw_clusters(rng, geometry, 0, 1999)
        rate = len(pulses) / 2000 / geometry.pixels
        self.assertAlmostEqual(rate / params.HITS_PER_PIXEL, 1.0, delta=0.03)
        lengths = np.array([p[3] for p in pulses])
        self.assertGreaterEqual(lengths.min(), 1)
        self.assertAlmostEqual(float((lengths >= 15).mean()), stimulus.TOT_SAT_FRACTION, delta=0.01)

    def test_trigger_rate(self):
        rng = np.random.default_rng(3)
        triggers = stimulus.draw_trigger_crossings(rng, 0, 99999)
        self.assertAlmostEqual(len(triggers) / 100000, 0.025, delta=0.002)


# =============================================================================
# Behaviour model
# =============================================================================
class HeldReset(unittest.TestCase):
    # Pin low for length edges from edge 2000, and the edge e it ends at
    ENDS = {1: 2007, 4: 2007, 7: 2007, 8: 2007, 12: 2011}

    def _builder(self):
        return gen.Builder({"name": "t", "geometry": {"n_ccol": 2, "n_crow": 2}})

    def test_end_edge(self):
        for length, last in self.ENDS.items():
            with self.subTest(length=length):
                b = self._builder()
                end = b.reset_per(2000, length)
                self.assertEqual(end, last + 1)
                self.assertEqual(b.per_resets[-1], (2000, last + 1))
                self.assertEqual(b.epochs()[1][0], last + 3)
                self.assertEqual(b.history[-1].lo, last + 5)
                self.assertEqual(b.first_recorded(end), last + 5)
                self.assertEqual(b.relock_after(end), b._lock_after(last + 3))
                self.assertEqual(b.resets[-1], (2000, "per", length))

    def test_counted_hits(self):
        """HITS_ACCEPTED from e - 3 and DROP_FLUSH from e - 4 to e + 4."""
        for length, last in self.ENDS.items():
            with self.subTest(length=length):
                b = self._builder()
                b.reset_per(2000, length)
                b.model = TrigModel(b.geometry, {"LATENCY": 500})
                b.model.hits = [Hit(x, 0, 0, 1) for x in range(1990, 2030)]
                b.pairs = []
                self.assertEqual(gen._hits_since_reset(b, 2100), 2030 - (last - 3))
                self.assertEqual(gen._flushed(b, 2100), 9)

    def test_power_up_reset(self):
        b = self._builder()
        self.assertEqual(b.epochs()[0][0], gen.RESET_EDGES + 2)

    def test_reset_while_held(self):
        b = self._builder()
        b.reset_per(2000, 2)
        with self.assertRaises(gen.CaseError):
            b.reset_per(2005, 2)
        b = self._builder()
        b.reset_per(2000, 2)
        b.reset_per(2008, 2)
        self.assertEqual(b.per_resets[-1], (2008, 2016))

    def test_two_high_edges_between_resets(self):
        for start, refused in ((2012, True), (2013, True), (2014, False)):
            with self.subTest(start=start):
                b = self._builder()
                b.reset_per(2000, 12)
                if refused:
                    with self.assertRaises(gen.CaseError):
                        b.reset_per(start, 2)
                else:
                    b.reset_per(start, 2)
                    self.assertEqual(b.per_resets[-1], (start, start + 8))


class MatrixReset(unittest.TestCase):
    def _builder(self):
        return gen.Builder({"name": "t", "geometry": {"n_ccol": 2, "n_crow": 2}}, 8)

    def test_power_up_count(self):
        """C(e + 3) after both resets at power-up, the periphery pin low at
        edges 0 to 7 (e = 7) and the matrix pin low from edge 0 for length
        edges, by the cases of the interface."""
        for length, count in ((8, 1), (10, 1), (7, 512), (6, 1), (5, 2), (2, 5)):
            with self.subTest(length=length):
                b = self._builder()
                b.resets = [(0, "per", 8), (0, "bx", length)]
                first, offset = b.epochs()[0]
                self.assertEqual(first, 10)
                self.assertEqual(first + offset, count)

    def test_later_count_of_both_resets(self):
        """C(e + 3) after both resets later in a run, the periphery pin low
        from edge 2000, by the cases of the interface: ending together,
        the matrix later, the matrix earlier, and the matrix at b = e - 1."""
        for bx, per, count in (((2000, 10), (2000, 10), 1), ((1997, 27), (2000, 8), 1),
                               ((2000, 12), (2000, 30), 17), ((2000, 9), (2000, 10), 512)):
            with self.subTest(bx=bx, per=per):
                b = self._builder()
                b.reset_bx(*bx)
                b.reset_per(*per)
                first, offset = b.epochs()[-1]
                self.assertEqual(first, per[0] + per[1] + 2)
                self.assertEqual(first + offset, count)

    def test_release(self):
        """Inputs ignored from the first low edge to b + 4, a pulse that runs
        past b + 4 giving a hit at b + 5, and the count unchanged."""
        b = self._builder()
        epochs = b.epochs()
        end = b.reset_bx(2000, 3)
        self.assertEqual(end, 2003)
        self.assertEqual(b.ignored[-1], (2000, 2006))
        self.assertEqual(b.epochs(), epochs)
        hits = pixel_hits({(0, 0): [(2004, 2007)], (1, 0): [(2007, 2008)], (0, 1): [(2005, 2006)]},
                          {}, b.ignored)
        self.assertEqual([(h.crossing, h.col, h.row, h.tot) for h in hits], [(2007, 0, 0, 1), (2007, 1, 0, 2)])


class Behaviour(unittest.TestCase):
    def test_pixel_edges(self):
        pulses = {(0, 0): [(10, 12), (13, 14)], (1, 0): [(10, 40)], (2, 0): [(10, 20)], (3, 0): [(5, 5)]}
        hits = pixel_hits(pulses, {(2, 0): [(14, 100)]}, [(4, 6)])
        found = {(h.col, h.crossing): h.tot for h in hits}
        self.assertEqual(found, {(0, 10): 5, (1, 10): 15, (2, 10): 4})

    def _model(self, triggers, hits=(), tags=6):
        model = TrigModel(params.Geometry(2, 2, tags), {"LATENCY": 500})
        model.hits = list(hits)
        model.triggers = triggers
        model.bcr_edges = [0]
        return model

    def test_spacing(self):
        triggers = [Trigger(arrival=x + 492, crossing=x, trig_id=0, bit=0, window=1, spacing=3)
                    for x in (100, 101, 102, 103, 106)]
        events = self._model(triggers).run()
        self.assertEqual([e.flags["rej_spacing"] for e in events], [False, True, True, False, False])

    def test_capacity_is_certain_or_refused(self):
        hits = [Hit(100 + f, (f % 4) % 2, 2 * r + (f % 4) // 2, 1) for f in range(8) for r in range(8)]
        triggers = [Trigger(arrival=100 + k + 492, crossing=100 + k, trig_id=0, bit=0, window=8, spacing=1)
                    for k in range(70)]
        events = self._model(triggers, hits).run()
        self.assertEqual(sum(e.flags["rej_capacity"] for e in events), 6)
        self.assertEqual(events[0].hits, 64)
        self.assertEqual(events[63].hits, 0)

        # Without the slow sweeps the outcome of trigger 65 depends on timing
        with self.assertRaises(Unpredictable):
            self._model(triggers).run()

    def test_history_lost(self):
        model = self._model([Trigger(arrival=1492, crossing=1000, trig_id=0, bit=0, window=1, spacing=1),
                             Trigger(arrival=1592, crossing=1100, trig_id=1, bit=0, window=1, spacing=1)])
        model.history = [HistoryPoint(1050, 1060, 1070)]
        events = model.run()
        self.assertEqual([e.flags["hist_lost"] for e in events], [True, False])
        model.history = [HistoryPoint(1490, 1500, 1510)]
        with self.assertRaises(Unpredictable):
            model.run()

    def test_guard_bound_leaves_out_hits_while_off(self):
        model = TrigModel(params.Geometry(2, 2), {"LATENCY": 40, "RATE_THR": 5, "GUARD_WINDOW": 128})
        model.hits = [Hit(100 + 15 * k, 0, 0, 1) for k in range(20)]
        model.storm = set()
        with self.assertRaises(Unpredictable):
            model.check_guard()
        model.check_guard(off=[(0, 1000)])
        model.check_guard(expected_hot=[(0, 0)])
        with self.assertRaises(Unpredictable):
            model.check_guard(off=[(0, 300)])

    def test_stuck_bound_takes_whole_levels(self):
        geometry = params.Geometry(2, 2)
        check_stuck([(100, 3, 4, 63)], geometry, 64)
        with self.assertRaises(Unpredictable):
            check_stuck([(100, 3, 4, 64)], geometry, 64)

        # Touching pulses make one level, a gap of one crossing two
        with self.assertRaises(Unpredictable):
            check_stuck([(100, 3, 4, 30), (130, 3, 4, 34)], geometry, 64)
        with self.assertRaises(Unpredictable):
            check_stuck([(100, 3, 4, 40), (120, 3, 4, 44)], geometry, 64)
        check_stuck([(100, 3, 4, 30), (131, 3, 4, 34)], geometry, 64)
        check_stuck([(100, 3, 4, 40), (100, 2, 4, 40)], geometry, 64)

        # Expected stuck region and guard off
        check_stuck([(100, 3, 4, 500)], geometry, 64, expected_stuck=[(1, 2)])
        with self.assertRaises(Unpredictable):
            check_stuck([(100, 3, 4, 500)], geometry, 64, expected_stuck=[(0, 2)])
        check_stuck([(100, 3, 4, 500)], geometry, 64, off=[(150, 560)])
        with self.assertRaises(Unpredictable):
            check_stuck([(100, 3, 4, 500)], geometry, 64, off=[(200, 560)])
        check_stuck([(100, 3, 4, 500)], geometry, 0)

    def test_overflow_marks_risk(self):
        hits = [Hit(100 + 2 * k, 0, 0, 1) for k in range(9)]
        model = self._model([], hits)
        model.check_occupancy(set())
        self.assertEqual(model.risk, {116})

    def test_full_core_certainly_drops(self):
        # Every region of core 0 holds 8 entries, so the pool of 4 cannot take
        # the 16 groups of the ninth crossing
        hits = [Hit(100 + 2 * k, x, y, 1) for k in range(9) for x in range(8) for y in range(8)]
        model = self._model([], hits)
        model.check_occupancy(set())
        self.assertEqual(model.risk, {116})
        self.assertEqual(model.certain_drop, {116})

        # Six full regions in one core are more than the pool takes, four
        # are not
        hits = [Hit(100 + 2 * k, x, y, 1) for k in range(9) for x in (0, 2, 4) for y in (0, 2)]
        model = self._model([], hits)
        model.check_occupancy(set())
        self.assertEqual(model.certain_drop, {116})
        hits = [Hit(100 + 2 * k, x, 0, 1) for k in range(9) for x in range(0, 8, 2)]
        model = self._model([], hits)
        model.check_occupancy(set())
        self.assertEqual((model.risk, model.certain_drop), ({116}, set()))

    def test_storm_crossings(self):
        hits = [Hit(c, x, y, 1) for c in (100, 102, 130) for x in range(16) for y in range(16)]
        model = self._model([], hits)
        model.regs.update({"STORM_THR": 200, "STORM_HOLDOFF": 4})
        model.find_storms()
        self.assertEqual(model.storm, set(range(100, 107)) | set(range(130, 135)))
        self.assertEqual(model.storm_starts, [(100, 256), (130, 256)])

    def test_column_and_hit_limits(self):
        # One entry per DC slice: DC 0 rows 0 and 4 (two core rows), DC 1 row 0
        frame = [Hit(100, 0, 0, 3), Hit(100, 1, 0, 3), Hit(100, 0, 8, 3), Hit(100, 0, 9, 3),
                 Hit(100, 2, 0, 3)]
        triggers = [Trigger(arrival=592, crossing=100, trig_id=0, bit=0, window=1, spacing=1)]
        model = self._model(triggers, frame)
        model.regs.update({"COL_LIMIT": 3, "HIT_LIMIT": 0xFFFF})
        event = model.run()[0]
        self.assertEqual((event.hits, event.dropped, event.flags["col_ovf"]), (3, 2, True))
        model = self._model(triggers, frame)
        model.regs.update({"COL_LIMIT": 0x3FFF, "HIT_LIMIT": 2})
        event = model.run()[0]
        self.assertEqual((event.hits, event.dropped, event.flags["trunc"]), (2, 3, True))


# =============================================================================
# Generated cases
# =============================================================================
class Cases(unittest.TestCase):
    def _generate(self, name):
        return generate_case(name)

    def _symbols(self, path, start):
        nibbles = {}
        for line in open(path):
            if line.startswith("C "):
                _, n, value = line.split()
                nibbles[int(n)] = int(value, 16)
        edges = sorted(nibbles)
        self.assertEqual(edges, list(range(edges[0], edges[-1] + 1)))
        symbols = []
        for first in range(start, edges[-1] - 2, 4):
            word = 0
            for k in range(4):
                word = word << 4 | nibbles[first + k]
            symbols.append((first, word))
        return symbols

    def test_every_case_generates(self):
        for name in ("nominal", "overlap", "spacing_capacity", "reset_bx", "reset_per", "reset_per_windows",
                     "reset_per_flush", "reset_per_counts", "reset_per_short", "reset_per_short_groups",
                     "flush_wrap", "reset_bx_wrap", "reset_bx_leaf", "regs", "pixcfg",
                     "tot_drop", "expiry_trigger", "mask_wait", "latency_change", "storm", "storm_reset_bx",
                     "storm_reset_per", "sweep_lag", "timeout", "truncation", "col_limit", "noisy_stuck",
                     "lanes_reset_bx", "reset_both", "cmd_errors", "bcr_burst", "ft_nominal", "ft_switch", "ft_tot_drop",
                     "ft_unmask", "ft_reset_high", "ft_storm", "ft_spill", "ft_none", "clear_hold",
                     "guard_off"):
            if not os.path.exists(os.path.join(CASES, name + ".yaml")):
                self.fail(f"case {name} is missing")
            with self.subTest(case=name):
                builder, events, out = self._generate(name)
                for kind in ("stim.txt", "events.txt", "ctrl.txt", "blocks.txt", "relations.txt", "lanes.txt",
                             "summary.txt"):
                    self.assertTrue(os.path.exists(os.path.join(out, kind)))
                lines = [l.split() for l in open(os.path.join(out, "stim.txt")) if not l.startswith("#")]
                self.assertEqual(lines[0][0], "P")
                edges = [int(l[1]) for l in lines[1:]]
                self.assertEqual(edges, sorted(edges))
                self.assertEqual(lines[-1][0], "E")

    def test_stream_runs_to_the_end(self):
        for name in ("nominal", "cmd_slip", "cmd_slip_back"):
            with self.subTest(case=name):
                builder, _, out = self._generate(name)
                with open(os.path.join(out, "stim.txt")) as f:
                    records = [line.split() for line in f if not line.startswith("#")]
                keep = [int(r[1]) for r in records if r[0] == "K"]
                self.assertEqual(len(keep), 1)
                self.assertFalse([r for r in records if r[0] == "C" and int(r[1]) >= keep[0]])
                self.assertEqual((keep[0] + builder.nibble_shift - gen.STREAM_START)
                                 % (params.SYNC_INTERVAL * params.NIBBLES), 0)
                with open(os.path.join(out, "blocks.txt")) as f:
                    values = [int(line.split()[1], 16) for line in f if line.startswith("ERR ")]
                losses = [v for v in values if v >> 52 == gen.ERR_CMD_SLIP and v >> 10 & 1]
                self.assertEqual(losses, [])

    def test_guard_off_hits(self):
        builder, events, _ = self._generate("guard_off")
        hot = tuple(builder.case["hot_pixel"])
        second = (hot[0] ^ 1, hot[1])
        seen = [(h.col, h.row) for e in events for frame in e.frames for h in frame]
        self.assertEqual(seen.count(hot), builder.case["off_pulses"])
        self.assertEqual(seen.count(tuple(builder.case["held_pixel"])), 2)
        self.assertEqual(seen.count(second), builder.regs["RATE_THR"])
        self.assertEqual(builder.expected_hot, (builder.geometry.region(*hot),))

    def test_guard_restart_timing(self):
        """Edges of the restart cases from the end e of the first periphery
        reset, whose pin is low for two edges."""
        for name, length in (("guard_restart_reset", 44), ("guard_restart_write", 120)):
            with self.subTest(case=name):
                builder, events, _ = self._generate(name)
                n, end = builder.per_resets[0]
                e = end - 1
                self.assertEqual(e - n, 7)
                self.assertEqual([r for r in builder.resets if r[0] == n], [(n, "per", 2)])
                pixel = tuple(builder.case["pixel"])
                pulses = sorted((p[0] - e, p[3]) for p in builder.pulses)
                self.assertEqual(pulses[0], (4090, length))
                self.assertEqual({(p[1], p[2]) for p in builder.pulses}, {pixel})
                seen = [h for event in events for frame in event.frames for h in frame]
                self.assertEqual(len(seen), 2)
                self.assertTrue(all(h.crossing > e + 4090 + length for h in seen))
                self.assertEqual(builder.expected_stuck, ())
                if name == "guard_restart_reset":
                    self.assertEqual([(m - e, stop - 1 - e) for m, stop in builder.per_resets[1:]],
                                     [(4103, 4110)])
                else:
                    writes = [(act - e, value) for _, act, reg, value in builder.reg_log
                              if reg == "GUARD_WINDOW"]
                    self.assertEqual(writes, [(4140, 0), (4176, 4096)])

    def test_cmd_slip_back_held_report(self):
        builder, _, out = self._generate("cmd_slip_back")
        with open(os.path.join(out, "blocks.txt")) as f:
            values = [int(line.split()[1], 16) for line in f if line.startswith("ERR ")]
        self.assertEqual([(v >> 52, v >> 11 & 0x1FF, v >> 4 & 0x7F) for v in values],
                         [(gen.ERR_CMD_SLIP, 129, 0b0100001)])
        open_edge = builder.stream.edge(gen.sync_slot_at(builder, builder.triggers[0].arrival))
        close_edge = open_edge + params.SYNC_INTERVAL * params.NIBBLES
        inside = [(trig, event) for trig, event in builder.pairs
                  if open_edge < trig.arrival - trig.bit < close_edge]
        outside = [event for trig, event in builder.pairs if (trig, event) not in inside]
        certain = [event for _, event in inside if "cmd_slip" not in event.loss]
        self.assertEqual((len(inside), len(outside), len(certain)), (6, 2, 2))
        self.assertTrue(all(event.flags["cmd_slip"] for _, event in inside))
        self.assertFalse(any(event.flags["cmd_slip"] or "cmd_slip" in event.loss for event in outside))

    def test_periphery_reset_outcome(self):
        builder, events, out = self._generate("reset_per")
        n, end = builder.per_resets[0]
        first = builder.first_recorded(end)
        epoch = builder.epochs()[-1]
        self.assertEqual(first, end + 4)
        seen = set()
        for trig, event in builder.pairs:
            if not n - 100 <= trig.crossing < builder.lock_edge:
                continue
            seen.add(trig.crossing >= first)
            self.assertEqual(event.flags["hist_lost"], trig.crossing < first, trig.crossing)
            if trig.crossing < first:
                self.assertEqual(event.hits, 0)
            self.assertEqual(event.bcid, (trig.crossing + epoch[1]) % params.BCID_MOD)
        self.assertEqual(seen, {False, True})
        self.assertTrue([h for h in builder.model.hits if n <= h.crossing < first])
        self.assertTrue([h for h in builder.model.hits if h.crossing in (first, first + 1)])

    def test_periphery_reset_windows(self):
        windows = set()
        for name in ("reset_per_windows", "reset_per_flush", "reset_per_counts", "reset_per_short",
                     "reset_per_short_groups"):
            with self.subTest(case=name):
                windows |= self._check_reset_windows(name)
        self.assertEqual(windows, {1, 3, 4, 8})

    def test_short_reset_relock(self):
        """Resets of 1 to 7 edges, and a register access from the slot after
        the confirming sync of the decoder that leaves reset at edge e + 3."""
        for name in ("reset_per_short", "reset_per_short_groups"):
            with self.subTest(case=name):
                self._check_relock(name)

    def _check_relock(self, name):
        builder, _, _ = self._generate(name)
        resets = builder.per_resets
        self.assertEqual([length for n, domain, length in builder.resets if domain == "per" and n > 0],
                         list(range(1, 8)))
        self.assertEqual([end - n for n, end in resets], [gen.RESET_HOLD] * 7)
        nibbles = list(builder.stream.nibble_stream(max(builder.stream.slots)))
        stops = [n for n, _ in resets[1:]] + [nibbles[-1][0] + 1]
        for (n, end), stop in zip(resets, stops):
            decoder = command.Decoder().run([(e, v) for e, v in nibbles if end + 2 <= e < stop])
            self.assertEqual(decoder.locks[0], builder.relock_after(end) - 1)
            first, kind, _ = next(a for a in decoder.acted if a[1] != "sync")
            self.assertIn(kind, ("write", "read"))
            self.assertLess(first, builder.relock_after(end) + 9 * params.NIBBLES)

    def _check_reset_windows(self, name):
        """Lost tags before each reset, hist_lost and no hits for windows
        across it, and DROP_FLUSH from edge e - 4 to the first recorded edge
        or to the flush of a window write after the reset."""
        builder, events, out = self._generate(name)
        latency = gen.RESET_REGS["LATENCY"]
        with open(os.path.join(out, "events.txt")) as f:
            written = sum(line.startswith("EVENT ") for line in f)
        self.assertEqual(written, sum(e.queue != "lost" for e in events))
        with open(os.path.join(out, "ctrl.txt")) as f:
            flushed = [int(line.split()[2], 16) for line in f if line.split()[1] == "0124"]
        resets = builder.per_resets
        self.assertEqual(len(flushed), len(resets))
        windows = set()
        for (n, end), counted in zip(resets, flushed):
            first = builder.first_recorded(end)
            lost = [t for t, e in builder.pairs if e.queue == "lost" and n - 20 < t.arrival < n]
            self.assertEqual(len(lost), 2)
            for trig in lost:
                self.assertGreaterEqual(trig.crossing + trig.window - 1 + latency, n + 2)
            after = [(t, e) for t, e in builder.pairs if end <= t.arrival and n - 20 < t.crossing < first]
            spans = [(t.crossing, t.crossing + t.window - 1) for t, _ in after]
            window = after[0][0].window
            windows.add(window)
            if window > 1:
                self.assertTrue([s for s in spans if s[0] < n <= s[1]])
                self.assertTrue([s for s in spans if s[0] < first <= s[1]])
            for trig, event in after:
                self.assertTrue(event.flags["hist_lost"])
                self.assertEqual(event.hits, 0)
            self.assertTrue([h for h in builder.model.hits if any(lo <= h.crossing <= hi for lo, hi in spans)])
            wrap = [t for t, e in builder.pairs if t.crossing == end + 3 + (1 << params.TS_W)]
            self.assertEqual(len(wrap), int(builder.case.get("wrap_trigger", True)))

            self.assertTrue([h for h in builder.model.hits if h.crossing == end - 6])
            writes = [p for p in builder.history if p.flush and end <= p.start < end + 1000]
            limit = writes[0].lo if writes else first
            if writes:
                self.assertFalse([h for h in builder.model.hits if limit <= h.crossing <= writes[0].hi + 2])
            else:
                self.assertTrue([h for h in builder.model.hits if h.crossing in (first - 1, first)])
            self.assertEqual(counted, len([h for h in builder.model.hits if end - 5 <= h.crossing < limit]))
        return windows

    def test_flush_wrap_triggers(self):
        builder, events, out = self._generate("flush_wrap")
        crossings = {t.crossing for t in builder.triggers}
        writes = [p for p in builder.history if p.flush and p.start > builder.bcr_edges[0] + 400]
        self.assertEqual(len(writes), 3)
        for point in writes:
            for c in range(point.lo - 2 * gen.POINT_MARGIN, point.hi + 2 * gen.POINT_MARGIN):
                self.assertTrue([h for h in builder.model.hits if h.crossing == c], c)
                self.assertIn(c + (1 << params.TS_W), crossings)
        for trig, event in builder.pairs:
            self.assertTrue(event.accepted)
            self.assertFalse(event.flags["hist_lost"])

    def test_reset_bx_wrap_triggers(self):
        builder, events, out = self._generate("reset_bx_wrap")
        crossings = {t.crossing for t in builder.triggers}
        resets = [(n, n + length - 1) for n, domain, length in builder.resets if domain == "bx" and n > 0]
        self.assertEqual(len(resets), 2)
        for n, last in resets:
            for c in range(last + 5, last + 41):
                self.assertTrue([h for h in builder.model.hits if h.crossing == c], c)
                self.assertIn(c + (1 << params.TS_W), crossings)
            self.assertFalse([h for h in builder.model.hits if n <= h.crossing <= last + 4])

    def test_reset_bx_leaf_release(self):
        """Events of the crossings from b + 1 to b + 7 around the release
        after edge b + 4, whose flush frees the hits of b + 5, the held mask
        and the read of PIXCFG."""
        builder, events, out = self._generate("reset_bx_leaf")
        n, length = [(n, length) for n, domain, length in builder.resets if domain == "bx" and n > 0][0]
        release = n + length + 4
        hits = {(h.crossing, h.col, h.row) for h in builder.model.hits}
        self.assertFalse([h for h in builder.model.hits if n <= h.crossing < release])
        self.assertEqual({(c, col, row) for c, col, row, _ in builder.pulses if release - 3 <= c < release},
                         {(release - 3, 0, 1), (release - 2, 4, 1), (release - 1, 8, 1)})
        self.assertIn((release, 4, 6), hits)
        events = {trig.crossing: event for trig, event in builder.pairs}
        for c in range(release - 4, release + 3):
            self.assertEqual(events[c].flags["hist_lost"], c <= release, c)
            self.assertEqual(events[c].loss, ())
            for f, frame in enumerate(events[c].frames):
                expected = [] if c + f <= release else builder.model.by_crossing.get(c + f, [])
                self.assertEqual(sorted((h.col, h.row) for h in frame), sorted((h.col, h.row) for h in expected))
        self.assertIn((release + 2, 5, 6, 3), builder.pulses)
        self.assertNotIn((release + 2, 5, 6), hits)
        self.assertIn((release + 2, 4, 6), hits)
        reads = sorted(builder.reads, key=lambda r: r[0])
        self.assertEqual([(addr, value) for _, addr, value in reads[:2]],
                         [(0x0010, 2 << 17 | 3 << 8 | 1 << 5), (0x0011, 1 << 31 | 1 << 5)])

    def test_reset_bx_idle_first_sweeps(self):
        """Matrix resets with no tag in flight. The first event after three
        of them holds hits, and after the other one every event of a
        crossing up to b + 5 carries hist_lost with no hits. Both widths see
        the same hits."""
        seen = {}
        for name, ft_bits in (("reset_bx_idle", 3), ("reset_bx_idle_ft0", 0)):
            builder, events, out = self._generate(name)
            latency = builder.regs["LATENCY"]
            resets = [(n, n + length - 1) for n, domain, length in builder.resets if domain == "bx" and n > 0]
            self.assertEqual([last - n + 1 for n, last in resets], [10, 3, 10, 64])
            firsts = []
            for n, last in resets:
                self.assertFalse([t for t, e in builder.pairs if t.arrival < n <= t.crossing + latency])
                after = [(t, e) for t, e in builder.pairs if t.arrival >= n]
                trig, event = after[0]
                firsts.append(event.flags["hist_lost"])
                if not event.flags["hist_lost"]:
                    self.assertTrue(event.hits)
                    self.assertFalse(any(event.flags.values()))
                for trig, event in after:
                    if trig.crossing > last + latency:
                        break
                    self.assertEqual(event.flags["hist_lost"], trig.crossing <= last + 5, trig.crossing)
                    if trig.crossing <= last + 5:
                        self.assertEqual(event.hits, 0)
            self.assertEqual(firsts, [False, False, True, False])
            self.assertTrue(all(e.ft_bits == ft_bits for e in events))
            seen[name] = [(t.crossing, [(h.col, h.row, h.tot) for f in e.frames for h in f]) for t, e in builder.pairs]
        self.assertEqual(seen["reset_bx_idle"], seen["reset_bx_idle_ft0"])

    def test_reset_both_first_sweeps(self):
        """Every reset of both pins follows exactly one sweep since the last
        periphery reset. The first event after it holds hits, no flag, and
        the BCID of its crossing count by the table of the interface."""
        builder, events, out = self._generate("reset_both")
        bx = [(n, n + length - 1) for n, domain, length in builder.resets if domain == "bx" and n > 0]
        per = [(n, n + gen.held_length(n, length) - 1) for n, domain, length in builder.resets
               if domain == "per" and n > 0]
        combined = [(min(n, m), e, b) for n, e in per for m, b in bx if m <= e and b >= n]
        self.assertEqual([b - e for _, e, b in combined], [0, 13, 52, -18, -1])
        accepted = [t for t, e in builder.pairs if e.accepted]
        events = {id(t): e for t, e in builder.pairs}
        for start, e, b in combined:
            begin = max([last for _, last in per if last < start], default=0)
            self.assertEqual(len([t for t in accepted if begin < t.arrival < start]), 1)
            trig = [t for t in accepted if t.arrival > start][0]
            event = events[id(trig)]
            if b >= e:
                count = trig.crossing - e - 2
            elif b == e - 1:
                count = trig.crossing - b + 508
            else:
                count = trig.crossing - b - 4
            self.assertEqual(event.bcid, count % params.BCID_MOD)
            self.assertTrue(event.hits)
            self.assertFalse(any(event.flags.values()) or event.loss)

    def test_nominal_triggers_decode_to_their_crossings(self):
        builder, events, out = self._generate("nominal")
        latency = builder.regs["LATENCY"]
        found = []
        for first, word in self._symbols(os.path.join(out, "stim.txt"), gen.STREAM_START):
            self.assertTrue(command.is_codeword(word), f"symbol {word:04x} at {first}")
            data = command.data_of(word)
            if data >> 10:
                pattern = data >> 6 & 0xF
                for k in range(4):
                    if pattern >> k & 1:
                        found.append((first + k - (latency - params.DEC_PIPE), (data & 0x3F) << 2 | k))
        self.assertEqual(found, [(e.crossing, e.label) for e in events])
        self.assertGreater(len(events), 300)

    def test_nominal_events_hold_every_hit_of_their_crossing(self):
        builder, events, out = self._generate("nominal")
        records = [line.split() for line in open(os.path.join(out, "stim.txt")) if line.startswith(("H ", "E "))]
        last = int(records[-1][1]) + 2
        high = np.zeros((builder.geometry.cols, builder.geometry.rows, last + 1), dtype=bool)
        for _, n, col, row, length, *_ in (r for r in records if r[0] == "H"):
            high[int(col), int(row), int(n):int(n) + int(length)] = True
        rising = high[:, :, 1:] & ~high[:, :, :-1]
        for e in events:
            self.assertFalse(any(e.flags.values()))
            x = e.crossing
            expected = []
            for col, row in zip(*np.nonzero(rising[:, :, x - 1])):
                run = high[col, row, x:x + 15]
                tot = int(np.argmin(run)) if not run.all() else 15
                expected.append((int(col), int(row), tot))
            got = sorted((h.col, h.row, h.tot) for h in e.frames[0])
            self.assertEqual(got, sorted(expected), f"crossing {x}")
        self.assertGreater(sum(e.hits for e in events), 50)

    def _rising_edges(self, builder, out):
        """Independent edge detector over the H records: {crossing: [(col, row, tot)]}."""
        records = [line.split() for line in open(os.path.join(out, "stim.txt")) if line.startswith(("H ", "E "))]
        last = int(records[-1][1]) + 2
        high = np.zeros((builder.geometry.cols, builder.geometry.rows, last + 16), dtype=bool)
        for _, n, col, row, length, *_ in (r for r in records if r[0] == "H"):
            high[int(col), int(row), int(n):int(n) + int(length)] = True
        rising = high[:, :, 1:] & ~high[:, :, :-1]
        edges = {}
        for col, row, before in zip(*np.nonzero(rising)):
            x = int(before) + 1
            run = high[col, row, x:x + 15]
            tot = int(np.argmin(run)) if not run.all() else 15
            edges.setdefault(x, []).append((int(col), int(row), tot))
        return edges

    def test_expiry_trigger_events(self):
        builder, events, out = self._generate("expiry_trigger")
        edges = self._rising_edges(builder, out)
        pairs = sorted(zip(sorted(builder.triggers, key=lambda t: t.arrival), events),
                       key=lambda pair: pair[0].arrival)
        for trigger, e in pairs:
            self.assertFalse(any(e.flags.values()))
            for f, frame in enumerate(e.frames):
                got = sorted((h.col, h.row, h.tot) for h in frame)
                self.assertEqual(got, sorted(edges.get(e.crossing + f, [])), f"crossing {e.crossing + f}")

        # Both latency limits, every pattern bit on the expiring crossing
        seen = set()
        for trigger, _ in pairs:
            latency = builder.reg_at("LATENCY", trigger.arrival)
            if trigger.crossing + 1 in {t.crossing for t, _ in pairs} and \
                    trigger.crossing - 1 in {t.crossing for t, _ in pairs}:
                seen.add((latency, trigger.bit))
        for latency in (params.LATENCY_MIN, params.LATENCY_MAX):
            self.assertEqual({bit for lat, bit in seen if lat == latency}, set(range(4)))

    def test_mask_wait_events(self):
        builder, events, out = self._generate("mask_wait")
        with open(os.path.join(CASES, "mask_wait.yaml")) as f:
            col, row = yaml.safe_load(f)["pixel"]
        starts = [int(r[1]) for r in (line.split() for line in open(os.path.join(out, "stim.txt")))
                  if r[0] == "H" and (int(r[2]), int(r[3])) == (col, row)]
        self.assertEqual(len(starts), 5)
        shown = [(e.crossing + f, h.tot) for e in events for f, frame in enumerate(e.frames)
                 for h in frame if (h.col, h.row) == (col, row)]
        self.assertEqual([x for x, _ in shown], [starts[0], starts[1], starts[2], starts[4]])
        self.assertEqual(shown[2][1], params.TOT_SAT)
        self.assertTrue(any(e.crossing == starts[3] and e.hits > 0 for e in events))

    def test_latency_change_flags(self):
        builder, events, out = self._generate("latency_change")
        edges = self._rising_edges(builder, out)
        points = [p for p in builder.history if p.flush]
        held = flushed = after = 0
        for trigger, e in sorted(zip(sorted(builder.triggers, key=lambda t: t.arrival), events),
                                 key=lambda pair: pair[0].arrival):
            last_decision = trigger.crossing + trigger.window - 1 + builder.reg_at("LATENCY", trigger.arrival)
            crossed = [p for p in points
                       if trigger.crossing < p.lo and max(trigger.arrival, last_decision) > p.hi]
            if e.hits == 48:
                held += 1
                self.assertTrue(e.flags["hist_lost"])
            elif crossed:
                flushed += 1
                self.assertTrue(e.flags["hist_lost"])
                self.assertEqual(e.hits, 0)
            else:
                after += 1
                self.assertFalse(e.flags["hist_lost"])
                for f, frame in enumerate(e.frames):
                    got = sorted((h.col, h.row, h.tot) for h in frame)
                    self.assertEqual(got, sorted(edges.get(e.crossing + f, [])))
        self.assertEqual(held, 3)
        self.assertGreaterEqual(flushed, 6)
        self.assertGreater(after, 20)

    def test_nominal_lane_round_trip(self):
        builder, events, out = self._generate("nominal")
        lanes = link.LinkModel(align_period=256)
        words = [[] for _ in range(params.LANES)]
        for e in events:
            lanes.offer_event(ev.encode(e))
        while not lanes.idle():
            for lane, word in enumerate(lanes.crossing()):
                words[lane].append(word)
        for _ in range(4):
            for lane, word in enumerate(lanes.crossing()):
                words[lane].append(word)
        decoded, _, _ = link.receive(words)
        expected = [line.rstrip("\n") for line in open(os.path.join(out, "events.txt"))]
        self.assertEqual([line for lines in decoded for line in lines], expected)


# =============================================================================
# Fine time
# =============================================================================
class FineTime(unittest.TestCase):
    def _event(self, ft_bits=3):
        event = Event(label=9, bcid=100, trig_cnt=7, crossing=0, window=1,
                      flags=dict.fromkeys(FLAG_NAMES, False), ft_bits=ft_bits)
        event.frames = [[Hit(0, 7, 1, 6, 7), Hit(0, 6, 0, 3, 0), Hit(0, 6, 1, 5, 2), Hit(0, 7, 0, 4, 5)]]
        return event

    def test_worked_example_with_options(self):
        event = self._event()
        expected = ("0" "0" "00001001" "000001100100" "0000000000000111" "00" "0011" "1" "110"
                    "100100111111" "0011000" "0100101" "0101010" "0110111" "00" "0" "0")
        self.assertEqual(ev.encode(event), expected)
        self.assertEqual(ev.text(event), ["EVENT 9 100 7 3", "FRAME 0", "HIT 6 0 3 0", "HIT 7 0 4 5",
                                          "HIT 6 1 5 2", "HIT 7 1 6 7", "END 4 0 0 000"])
        self.assertEqual(ev.decode(ev.BitReader(expected)), ev.text(event))

    def test_fine_time_alone_when_tot_is_dropped(self):
        event = self._event(2)
        for hit in event.frames[0]:
            hit.ft &= 3
        stream = ev.encode(event, tot_drop=True)
        self.assertEqual(stream[38:44], "000010")
        self.assertEqual(ev.decode(ev.BitReader(stream)), ev.text(event, tot_drop=True))
        self.assertIn("HIT 7 0 - 1", ev.text(event, tot_drop=True))

    def test_release_format_without_options(self):
        event = self._event(0)
        self.assertEqual(ev.encode(event), ev.encode(event, ft_bits=0))
        self.assertEqual(len(ev.encode(self._event(3))) - len(ev.encode(event)), 6 + 4 * 3)
        self.assertEqual(ev.text(event)[0], "EVENT 9 100 7")

    def test_decoder_rejects_bad_options(self):
        stream = ev.encode(self._event())
        for options in ("1011", "0111", "0000"):
            bad = stream[:40] + options + stream[44:]
            with self.assertRaises(ValueError):
                ev.decode(ev.BitReader(bad))

    def test_empty_event_keeps_its_trailer_apart_from_options(self):
        event = self._event(0)
        event.frames = []
        event.flags["rej_capacity"] = True
        self.assertEqual(ev.decode(ev.BitReader(ev.encode(event))), ev.text(event))
        event.ft_bits = 1
        self.assertEqual(ev.decode(ev.BitReader(ev.encode(event))), ev.text(event))

    def test_round_trip(self):
        rng = random.Random(11)
        geometry = params.Geometry(6, 48)
        for trial in range(300):
            tot_drop = trial % 5 == 0
            ft_bits = trial % 4
            event = random_event(rng, geometry, rng.randrange(1, 9), tot_drop)
            event.ft_bits = ft_bits
            for frame in event.frames:
                for hit in frame:
                    hit.ft = rng.randrange(1 << ft_bits)
            stream = ev.encode(event, tot_drop)
            reader = ev.BitReader(stream)
            self.assertEqual(ev.decode(reader), ev.text(event, tot_drop))
            self.assertEqual(reader.position, len(stream))

    def test_bins_of_leading_edges(self):
        pulses = {(0, 0): [(20, 23)], (1, 0): [(20, 22), (23, 25)], (2, 0): [(20, 30)],
                  (3, 0): [(8, 12)], (4, 0): [(11, 12)], (5, 0): [(30, 31)]}
        starts = {(0, 0): {20: 5}, (1, 0): {20: 6, 23: 2}, (2, 0): {20: 7},
                  (3, 0): {8: 3}, (4, 0): {11: 4}, (5, 0): {30: 1}}
        hits = pixel_hits(pulses, {(2, 0): [(0, 24)]}, [(0, 10)], starts)
        got = {(h.col, h.crossing): h.ft for h in hits}

        # Leading edge, joined pulse, unmasked while high, out of reset while
        # high, first edge after reset, and a plain one
        self.assertEqual(got, {(0, 20): 5, (1, 20): 6, (2, 25): 0, (3, 11): 0, (4, 11): 0, (5, 30): 1})

    def test_stimulus_bin_wins_over_injection(self):
        builder = gen.Builder({"name": "t", "seed": 2})
        builder.pulse(40, 3, 5, 2, bin=6)
        builder.pulse(50, 3, 5, 2, bin=6)
        starts = builder.leading_bins([(40, 3, 5, 4), (60, 3, 5, 4)])
        self.assertEqual(starts[(3, 5)], {40: 6, 50: 6, 60: stimulus.injection_bin(3, 5, 3)})
        self.assertEqual(stimulus.injection_bin(3, 5, 3), (3 * 5 + 3) % 8)

    def test_bins_leave_the_other_stimulus_unchanged(self):
        with open(os.path.join(CASES, "nominal.yaml")) as f:
            case = yaml.safe_load(f)
        files = []
        for ft_bits in (3, 0):
            case["geometry"]["ft_bits"] = ft_bits
            out = tempfile.mkdtemp(prefix="erc_model_")
            gen.generate(case, out)
            with open(os.path.join(out, "stim.txt")) as f:
                lines = [line.split() for line in f if line[0] in "HRCKE"]
            files.append([line[:5] if line[0] == "H" else line for line in lines])
            with open(os.path.join(out, "events.txt")) as f:
                events = [line.split() for line in f]
            files.append([line[:4] if line[0] in ("EVENT", "HIT") else line for line in events])
        self.assertEqual(files[0], files[2])
        self.assertEqual(files[1], files[3])

    def _generate(self, name):
        return generate_case(name)

    def test_every_hit_carries_the_bin_of_its_record(self):
        builder, events, out = self._generate("ft_nominal")
        rising = {}
        high = {}
        with open(os.path.join(out, "stim.txt")) as f:
            records = [line.split() for line in f if line.startswith("H ")]
        for _, n, col, row, length, bin in records:
            n, key = int(n), (int(col), int(row))
            if not any(lo <= n - 1 and n <= hi + 1 for lo, hi in high.get(key, [])):
                rising.setdefault((n,) + key, int(bin))
            high.setdefault(key, []).append((n, n + int(length) - 1))
        checked = 0
        for event in events:
            self.assertEqual(event.ft_bits, 3)
            for hit in (h for frame in event.frames for h in frame):
                self.assertEqual(hit.ft, rising[(hit.crossing, hit.col, hit.row)])
                checked += 1
        self.assertGreater(checked, 100)
        self.assertGreater(len({h.ft for e in events for f in e.frames for h in f}), 6)

    def test_switch_band(self):
        builder, events, out = self._generate("ft_switch")
        modes = [(t.arrival, t.window, e.ft_bits, e.ft_other) for t, e in builder.pairs]
        writes = [(last, act) for last, act, name, _ in builder.reg_log if name == "CTRL"][1:]
        self.assertEqual(len(writes), 2)
        for arrival, window, ft_bits, other in modes:
            lo, hi = arrival, arrival + params.DEC_PIPE + window - 1 + builder.drain
            meets = any(first <= hi and act > lo for first, act in writes)
            self.assertEqual(other is not None, meets)
            if not meets:
                on = writes[0][1] <= lo and hi < writes[1][0]
                self.assertEqual(ft_bits, 3 if on else 0)
        with open(os.path.join(out, "events.txt")) as f:
            text = f.read()
        self.assertEqual(text.count("EITHER"), sum(other is not None for *_, other in modes))

    def test_unmask_hit_floats(self):
        builder, events, out = self._generate("ft_unmask")
        floating = [e for e in events if e.may_hits]
        self.assertGreater(len(floating), 10)
        self.assertTrue(all(e.may_hits == [(0, 6, 9, params.TOT_SAT, 0)] for e in floating))
        self.assertFalse(any(h.col == 6 and h.row == 9 for e in floating for f in e.frames for h in f))

    def test_build_without_fine_time(self):
        builder, events, out = self._generate("ft_none")
        self.assertTrue(all(e.ft_bits == 0 for e in events))
        self.assertEqual([v(builder, e) for e, a, v in builder.reads if a == 0], [0])
        self.assertEqual(gen.stored_value("CTRL", 0xFFFFFFFF, 0), 1)
        self.assertEqual(gen.stored_value("CTRL", 0xFFFFFFFF, 3), 3)


if __name__ == "__main__":
    unittest.main()
