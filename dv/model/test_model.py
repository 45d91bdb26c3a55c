import os
import tempfile
import unittest

import numpy as np

import mdk_gen
from mdk_model import (DROP, FLAG, INDEX, OUT_DELIVERED, OUT_DROPPED, OUT_FLAGGED, ROUTE_AMBIGUOUS,
                       ROUTE_FAILED, ROUTE_NO_MATCH, ROUTE_SAMPLE, ROUTE_UNKNOWN_PAIR, SKIP,
                       TEMPLATE, UMI, UNDETERMINED, Adapter, Block, Counters, Delivery, Profile,
                       RingIndices, RunConfig, SpaceSaving, counter_event, delivered_length,
                       pair_key, prefetch_row, profile_failures, ring_after, with_phase)
from mdk_stim import (MALFORMED_KINDS, calls, corrupt, header_bytes, neighbour, random_barcodes,
                      record_beats)
from mdk_tables import (BARCODE_MULTS, FULL, PAIR_MULTS, REDUCED, BarcodeTables, PairTable,
                        PlacementError, brute_force_index, lookup_index, mix, unmix)


def bits_of(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def good_calls(bases, quality=35):
    return calls(bases, [quality] * len(bases))


def nocall(read, position):
    read = read.copy()
    read[position] &= 3
    return read


class MixTest(unittest.TestCase):
    def test_hand_worked_bucket(self):
        # key 1 under mix 0: 0x9e3, then 0x9e3 ^ 0x27 = 0x9c4
        self.assertEqual(mix(1, 0x9E3, 12), 0x9C4)
        self.assertEqual(0x9C4 & 0x3FF, 0x1C4)
        self.assertEqual(0x9C4 >> 10, 2)

    def test_barcode_mixes_invertible(self):
        for multiplier in BARCODE_MULTS:
            values = [mix(key, multiplier, 12) for key in range(4096)]
            self.assertEqual(len(set(values)), 4096)
            self.assertTrue(all(unmix(value, multiplier, 12) == key
                                for key, value in enumerate(values)))

    def test_pair_mixes_invertible(self):
        keys = np.arange(1 << 22, dtype=np.int64)
        for multiplier in PAIR_MULTS:
            values = (keys * multiplier) & ((1 << 22) - 1)
            values ^= values >> 11
            self.assertEqual(len(np.unique(values)), 1 << 22)
            for key in np.random.default_rng(1).integers(0, 1 << 22, 2000):
                self.assertEqual(mix(int(key), multiplier, 22), int(values[key]))
                self.assertEqual(unmix(int(values[key]), multiplier, 22), int(key))

    def test_reduced_pair_mixes_invertible(self):
        for multiplier in PAIR_MULTS:
            values = [mix(key, multiplier, 14) for key in range(1 << 14)]
            self.assertEqual(len(set(values)), 1 << 14)
            self.assertEqual(mix(3, multiplier, 14), mix(3, multiplier % (1 << 14), 14))


class PlacementTest(unittest.TestCase):
    def decode_barcodes(self, build, tables, index_read, length):
        quotient_bits = 12 - build.barcode_bucket_bits
        found = []
        for half in (0, 1):
            table = tables.tables[2 * index_read + half]
            for bucket, row in enumerate(tables.words()[2 * index_read + half]):
                for word in row:
                    if not word & 1:
                        continue
                    self.assertLess(word, 1 << 27)
                    choice = bits_of(word, 1, 1)
                    quotient = bits_of(word, 2, quotient_bits)
                    other = bits_of(word, 2 + quotient_bits, 12)
                    barcode_id = bits_of(word, 14 + quotient_bits, build.barcode_id_bits)
                    x = (quotient << build.barcode_bucket_bits) | bucket
                    key = unmix(x, BARCODE_MULTS[choice], 12)
                    self.assertEqual(table.candidate(key, choice), (bucket, quotient))
                    length_a = (length + 1) // 2
                    half_a, half_b = (key, other) if half == 0 else (other, key)
                    bases = tuple(bits_of(half_a, 2 * i, 2) for i in range(length_a))
                    bases += tuple(bits_of(half_b, 2 * i, 2) for i in range(length - length_a))
                    found.append((half, barcode_id, bases))
        return found

    def round_trip(self, build, count, length):
        rng = np.random.default_rng(5)
        sequences = set()
        while len(sequences) < count:
            sequences.add(tuple(int(base) for base in rng.integers(0, 4, length)))
        ids = rng.choice(1 << build.barcode_id_bits, count, replace=False)
        barcodes = [(int(barcode_id), bases) for barcode_id, bases in zip(ids, sorted(sequences))]
        tables = BarcodeTables(build, rng)
        tables.load(0, barcodes)
        found = self.decode_barcodes(build, tables, 0, length)
        for half in (0, 1):
            self.assertEqual(sorted((i, b) for h, i, b in found if h == half), sorted(barcodes))

    def test_full_barcode_round_trip(self):
        self.round_trip(FULL, 2048, 12)

    def test_reduced_barcode_round_trip(self):
        self.round_trip(REDUCED, 128, 10)

    def pair_round_trip(self, build, ids):
        rng = np.random.default_rng(9)
        pairs = [(id1, id2, int(rng.integers(build.samples)), int(rng.integers(16)))
                 for id1 in ids for id2 in ids]
        table = PairTable(build, rng)
        table.load(pairs)
        quotient_bits = build.pair_key_bits - build.pair_bucket_bits
        found = []
        for bucket, row in enumerate(table.words()):
            for word in row:
                if not word & 1:
                    continue
                self.assertLess(word, 1 << (2 + quotient_bits + build.sample_bits + 4))
                choice = bits_of(word, 1, 1)
                x = (bits_of(word, 2, quotient_bits) << build.pair_bucket_bits) | bucket
                key = unmix(x, PAIR_MULTS[choice], build.pair_key_bits)
                found.append((key >> build.barcode_id_bits,
                              key & ((1 << build.barcode_id_bits) - 1),
                              bits_of(word, 2 + quotient_bits, build.sample_bits),
                              bits_of(word, 2 + quotient_bits + build.sample_bits, 4)))
        self.assertEqual(sorted(found), sorted(pairs))

    def test_full_pair_round_trip(self):
        ids = [int(value) for value in np.random.default_rng(2).choice(2048, 64, replace=False)]
        self.pair_round_trip(FULL, ids)

    def test_reduced_pair_round_trip(self):
        self.pair_round_trip(REDUCED, list(range(0, 128, 8)))

    def test_over_capacity_rejected(self):
        # nine barcodes with one half A reach only two buckets of four slots
        barcodes = [(number, (0, 1, 2, 3) + tuple((number >> (2 * i)) & 3 for i in range(4)))
                    for number in range(9)]
        with self.assertRaises(PlacementError):
            BarcodeTables(FULL, np.random.default_rng(1)).load(0, barcodes)
        BarcodeTables(FULL, np.random.default_rng(1)).load(0, barcodes[:8])

    def test_duplicate_rejected(self):
        with self.assertRaises(PlacementError):
            BarcodeTables(FULL, np.random.default_rng(1)).load(
                0, [(1, (0,) * 8), (2, (0,) * 8)])


class LookupTest(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(3)
        base = random_barcodes(self.rng, 9, 40)
        close = [neighbour(self.rng, base[0], 1), neighbour(self.rng, base[1], 2),
                 neighbour(self.rng, base[2], 2)]
        self.barcodes = [(10 + number, bases) for number, bases in enumerate(base + close)]
        self.tables = BarcodeTables(FULL, self.rng)
        self.tables.load(1, self.barcodes)

    def lookup(self, read):
        return lookup_index(self.tables, 1, tuple(int(v) & 3 for v in read),
                            tuple(int(v) < 4 for v in read))

    def test_agrees_with_brute_force(self):
        for _ in range(3000):
            _, bases = self.barcodes[int(self.rng.integers(len(self.barcodes)))]
            read = good_calls(bases)
            for position in self.rng.choice(9, int(self.rng.integers(0, 3)), replace=False):
                if self.rng.integers(2):
                    read = nocall(read, position)
                else:
                    read[position] = (read[position] & 0xFC) | ((read[position] + 1) & 3)
            expected = brute_force_index(self.barcodes, tuple(int(v) & 3 for v in read),
                                         tuple(int(v) < 4 for v in read))
            self.assertEqual(self.lookup(read), expected)

    def test_one_nocall_matches(self):
        barcode_id, bases = self.barcodes[5]
        for position in range(9):
            match = self.lookup(nocall(good_calls(bases), position))
            self.assertEqual((match.status, match.barcode_id, match.distance),
                             ("one", barcode_id, 1))

    def test_two_nocalls_do_not_match(self):
        _, bases = self.barcodes[5]
        for first, second in ((0, 1), (0, 7), (6, 8)):
            read = nocall(nocall(good_calls(bases), first), second)
            self.assertEqual(self.lookup(read).status, "none")

    def test_close_barcodes_are_ambiguous(self):
        _, parent = self.barcodes[0]
        self.assertEqual(self.lookup(good_calls(parent)).status, "ambiguous")
        _, first = self.barcodes[1]
        _, second = self.barcodes[41]
        position = next(i for i in range(9) if first[i] != second[i])
        between = list(first)
        between[position] = second[position]
        self.assertEqual(self.lookup(good_calls(between)).status, "ambiguous")


class AdapterTest(unittest.TestCase):
    adapter = (0, 1, 2, 3, 0, 1, 2, 3)

    def read_with(self, placements, length=40):
        bases = [0] * length
        for start, sequence in placements:
            for offset, base in enumerate(sequence[:length - start]):
                bases[start + offset] = base
        return good_calls(bases)

    def test_hand_worked_starts(self):
        exact = Adapter(self.adapter, 3, 0)
        self.assertEqual(delivered_length(self.read_with([(30, self.adapter)]), exact), 30)
        self.assertEqual(delivered_length(self.read_with([(10, self.adapter),
                                                          (20, self.adapter)]), exact), 10)
        self.assertEqual(delivered_length(self.read_with([(37, self.adapter)]), exact), 37)
        self.assertEqual(delivered_length(self.read_with([(37, self.adapter)]),
                                          Adapter(self.adapter, 4, 0)), 40)
        self.assertEqual(delivered_length(self.read_with([(30, self.adapter)]), Adapter()), 40)

    def test_rate_and_nocalls(self):
        adapter = tuple(range(4)) * 6
        rate = Adapter(adapter, 5, 11)
        one_off = list(adapter)
        one_off[7] ^= 1
        two_off = list(one_off)
        two_off[15] ^= 2
        self.assertEqual(delivered_length(self.read_with([(10, one_off)], 60), rate), 10)
        self.assertEqual(delivered_length(self.read_with([(10, two_off)], 60), rate), 60)
        read = nocall(self.read_with([(10, adapter)], 60), 12)
        self.assertEqual(delivered_length(read, Adapter(adapter, 5, 0)), 60)

    def test_agrees_with_plain_loop(self):
        rng = np.random.default_rng(4)
        for _ in range(400):
            length = int(rng.integers(1, 200))
            adapter = Adapter(tuple(int(b) for b in rng.integers(0, 4, int(rng.integers(0, 25)))),
                              int(rng.integers(0, 8)), int(rng.integers(0, 120)))
            read = calls(rng.integers(0, 4, length), rng.integers(0, 5, length))
            self.assertEqual(delivered_length(read, adapter), plain_adapter(read, adapter))


def plain_adapter(read, adapter):
    count = len(adapter.bases)
    for start in range(len(read)):
        overlap = min(count, len(read) - start)
        if overlap < max(adapter.min_overlap, 1):
            continue
        mismatches = sum(1 for i in range(overlap)
                         if read[start + i] < 4 or (read[start + i] & 3) != adapter.bases[i])
        if mismatches <= overlap * adapter.rate // 256:
            return start
    return len(read)


class ProfileTest(unittest.TestCase):
    def test_hand_worked(self):
        profile = Profile(k=4, qmean=30, nocall_limit=1, min_length=10)
        low = calls([0] * 20, [30, 30, 30, 29] + [40] * 16)
        self.assertEqual(profile_failures(profile, [(low, 20)]), (True, False, False))
        even = calls([0] * 20, [30] * 4 + [0] * 16)
        self.assertEqual(profile_failures(profile, [(even, 20)]), (False, False, False))
        two = calls([0] * 20, [40, 0, 0, 40] + [40] * 16)
        self.assertEqual(profile_failures(profile, [(two, 9)]), (True, True, True))
        short = calls([0] * 3, [30, 30, 30])
        self.assertEqual(profile_failures(Profile(k=64, qmean=30), [(short, 3)]),
                         (False, False, False))
        self.assertEqual(profile_failures(Profile(k=0, qmean=63), [(two, 20)]),
                         (False, False, False))


class CounterTest(unittest.TestCase):
    def test_half_range_posts(self):
        counters = Counters()
        for _ in range(511):
            counters.add(7, (1, 0, 1, 0, 10, 10))
        self.assertEqual(counters.events, [])
        counters.add(7, (1, 0, 0, 0, 0, 0))
        self.assertEqual(counters.events, [counter_event(7, [512, 0, 511, 0, 5110, 5110])])
        self.assertEqual(counters.residual(), {})
        counters.add(9, (0, 1, 0, 1, 8191, 8192))
        self.assertEqual(counters.events[-1], (0x901, 1 << 10, 1 | (8191 << 10), 8192))

    def test_phase(self):
        words = with_phase([(1, 0, 0, 0)] * 5, 1)
        self.assertEqual([entry[0] >> 31 for entry in words], [1, 1, 0, 0, 1])

    def test_drain_posts_rows_then_marker(self):
        counters = Counters()
        counters.add(9, (1, 0, 0, 0, 0, 100))
        counters.add(3, (0, 1, 0, 0, 5, 7))
        counters.add(5, (0, 0, 0, 0, 0, 0))
        counters.drain()
        self.assertEqual(counters.events, [counter_event(3, [0, 1, 0, 0, 5, 7]),
                                           counter_event(9, [1, 0, 0, 0, 0, 100]),
                                           (3, 0, 0, 0)])
        self.assertEqual(counters.residual(), {})


class RingTest(unittest.TestCase):
    def test_set_up_restarts_at_slot_zero_with_phase_one(self):
        # 10 entries in a ring of 2, then 3 in a new ring of 2 and 3 in a ring of 4
        words = with_phase([(1, 0, 0, 0)] * 16, 1, [(10, 1), (13, 2)])
        self.assertEqual([entry[0] >> 31 for entry in words],
                         [1, 1, 0, 0, 1, 1, 0, 0, 1, 1, 1, 1, 0, 1, 1, 1])
        ring = ring_after(words, 1, [(10, 1), (13, 2)])
        self.assertEqual((ring.producer, ring.log2_size), (3, 2))

    def test_event_182_of_a_ring_of_128(self):
        # the first entry after the set-up goes to slot 0 with phase 1
        words = with_phase([(1, 0, 0, 0)] * 183, 8, [(182, 7)])
        self.assertEqual(words[182][0] >> 31, 1)
        self.assertEqual(RingIndices(7).phase(182), 0)

    def test_base_only_set_up_keeps_the_size(self):
        ring = RingIndices(4, producer=37, consumer=30)
        ring.set_up()
        self.assertEqual((ring.producer, ring.consumer, ring.log2_size), (0, 0, 4))
        ring.producer = 271
        ring.consumer = 254
        ring.set_up(2)
        self.assertEqual((ring.producer, ring.consumer, ring.log2_size), (0, 0, 2))

    def test_free_ring_keeps_its_indices(self):
        ring = RingIndices(9, phased=False, producer=458, consumer=458)
        ring.set_up(4)
        self.assertEqual((ring.producer, ring.consumer, ring.log2_size), (458, 458, 4))
        self.assertEqual(ring.slot(ring.consumer), 10)

    def test_indices_wrap_at_16_bits(self):
        ring = RingIndices(15, producer=0xFFFF)
        self.assertEqual(ring.slot(ring.producer), 0x7FFF)
        ring.push((0, 0, 0, 0))
        self.assertEqual((ring.producer, ring.phase(ring.producer)), (0, 1 << 31))


class ChunkTest(unittest.TestCase):
    def test_packing(self):
        bad = [0x1000 + 0x800, 0x3 << 48]
        delivery = Delivery(4096, [bad[0], 0x10000, bad[1], 0x20000, 0x30000])
        for _ in range(4):
            delivery.commit(5, bytes(1024))
        self.assertEqual(delivery.completions, [(5, 0x10000, 4 << 16, 4096)])
        self.assertNotIn(5, delivery.open)
        for _ in range(5):
            delivery.commit(6, bytes(992))
        self.assertEqual(delivery.completions[-1], (6, 0x20000, 4 << 16, 3968))
        self.assertEqual(delivery.open[6].address, 0x30000)
        self.assertEqual(delivery.open[6].fill, 992)
        self.assertEqual(delivery.next_free, 5)

    def test_record_count_limit_closes_chunk(self):
        delivery = Delivery(65536, [0x10000, 0x20000, 0x30000])
        for _ in range(1023):
            delivery.commit(7, bytes(32))
        self.assertEqual(delivery.completions, [(7, 0x10000, 1023 << 16, 1023 * 32)])
        self.assertNotIn(7, delivery.open)
        delivery.commit(7, bytes(32))
        self.assertEqual(delivery.open[7].address, 0x20000)
        self.assertEqual(delivery.open[7].records, 1)

    def test_failure_flags_its_own_chunk(self):
        delivery = Delivery(4096, [0x10000, 0x20000, 0x30000, 0x40000, 0x50000])
        delivery.commit(5, bytes(1024))
        delivery.commit(5, bytes(1024), failure=1 << 1)
        delivery.commit(6, bytes(2048))
        delivery.commit(6, bytes(2048))
        delivery.commit(5, bytes(1024))
        delivery.commit(5, bytes(2048))
        delivery.commit(5, bytes(1024), failure=1 << 3)
        delivery.commit(5, bytes(2048))
        self.assertEqual(delivery.completions,
                         [(6, 0x20000, 2 << 16, 4096),
                          (5 | (1 << 17), 0x10000, 3 << 16, 3072),
                          (5 | (1 << 19), 0x30000, 2 << 16, 3072)])
        self.assertEqual(delivery.failed.slots, {})
        self.assertEqual(delivery.failed.overflow, 0)

    def test_failure_on_exact_fill_and_flush(self):
        delivery = Delivery(4096, [0x10000, 0x20000, 0x30000])
        delivery.commit(5, bytes(2048))
        delivery.commit(5, bytes(2048), failure=1 << 1)
        delivery.commit(5, bytes(1024), failure=1 << 3)
        delivery.flush(0)
        self.assertEqual(delivery.completions,
                         [(5 | (1 << 17), 0x10000, 2 << 16, 4096),
                          (5 | (1 << 19), 0x20000, 1 << 16, 1024)])

    # nine contexts fail in open chunks of 4 KiB, context 9 with a data parity error
    def overflowed(self):
        delivery = Delivery(4096, [0x10000 * (number + 1) for number in range(40)])
        for context in range(1, 10):
            delivery.commit(context, bytes(1024), failure=(1 << 3) if context == 9 else (1 << 1))
        return delivery

    def test_ninth_failed_context_overflows(self):
        delivery = self.overflowed()
        self.assertEqual(sorted(delivery.failed.slots), list(range(1, 9)))
        self.assertEqual(delivery.failed.overflow, 1 << 3)
        # a held context fails again without touching the overflow
        delivery.commit(4, bytes(1024), failure=1 << 3)
        self.assertEqual(delivery.failed.slots[4], (1 << 1) | (1 << 3))
        self.assertEqual(delivery.failed.overflow, 1 << 3)

        # every completion carries the overflow, a held one its own flags too
        delivery.commit(20, bytes(4096))
        delivery.commit(1, bytes(3072))
        delivery.commit(9, bytes(3072))
        self.assertEqual([words[0] for words in delivery.completions],
                         [20 | (0x8 << 16), 1 | (0xA << 16), 9 | (0x8 << 16)])
        self.assertNotIn(1, delivery.failed.slots)
        self.assertEqual(delivery.failed.overflow, 1 << 3)

    def test_freed_slot_takes_next_context(self):
        delivery = self.overflowed()
        delivery.commit(2, bytes(3072))
        delivery.commit(30, bytes(1024), failure=1 << 1)
        self.assertIn(30, delivery.failed.slots)
        self.assertEqual(delivery.failed.overflow, 1 << 3)
        delivery.commit(31, bytes(1024), failure=1 << 1)
        self.assertNotIn(31, delivery.failed.slots)
        self.assertEqual(delivery.failed.overflow, (1 << 1) | (1 << 3))

    def test_flush_ends_overflow_at_first_returned_chunk(self):
        delivery = self.overflowed()
        delivery.commit(12, bytes(1024))
        delivery.flush(3)
        flags = [words[0] >> 16 for words in delivery.completions]
        contexts = [words[0] & 0xFFFF for words in delivery.completions]
        self.assertEqual(contexts, list(range(1, 10)) + [12, 0, 0, 0])
        self.assertEqual(flags, [0xA] * 8 + [0x8, 0x8, 0xC, 0x4, 0x4])
        self.assertEqual(delivery.failed.slots, {})
        self.assertEqual(delivery.failed.overflow, 0)
        delivery.commit(1, bytes(4096))
        self.assertEqual(delivery.completions[-1][0], 1)

    def test_flush_without_returned_chunk_keeps_overflow(self):
        delivery = self.overflowed()
        delivery.flush(0)
        self.assertEqual(delivery.failed.overflow, 1 << 3)
        delivery.commit(5, bytes(4096))
        self.assertEqual(delivery.completions[-1][0], 5 | (1 << 19))
        delivery.flush(1)
        self.assertEqual(delivery.completions[-1][0] >> 16, 0xC)
        delivery.commit(5, bytes(4096))
        self.assertEqual(delivery.completions[-1][0], 5)

    def test_corrupt_close_frees_slot_and_carries_overflow(self):
        delivery = self.overflowed()
        delivery.close_corrupt(3, 0)
        self.assertEqual(delivery.completions[-1][0] >> 16, 0x1 | 0x2 | 0x8)
        self.assertNotIn(3, delivery.failed.slots)


class PrefetchRowTest(unittest.TestCase):
    def test_hand_worked_parity(self):
        # odd groups leave their bit clear, even and empty groups set it
        self.assertEqual(prefetch_row(0x1000), 0x1000 | 0xF00)
        self.assertEqual(prefetch_row(0x7000_0000_3000), 0x7000_0000_3000 | 0x780)


class BlockTest(unittest.TestCase):

    def setUp(self):
        self.rng = np.random.default_rng(11)
        self.config = RunConfig(FULL, [(UMI, 4), (TEMPLATE, 70), (SKIP, 5), (INDEX, 8),
                                       (INDEX, 7), (TEMPLATE, 30)])
        self.index1 = [(3, (0, 0, 0, 0, 0, 0, 0, 0)), (4, (1, 1, 1, 1, 1, 1, 1, 1)),
                       (5, (1, 1, 1, 1, 1, 1, 2, 2))]
        self.index2 = [(7, (2, 2, 2, 2, 2, 2, 2)), (8, (3, 3, 3, 3, 3, 3, 3))]
        self.barcodes = BarcodeTables(FULL, self.rng)
        self.barcodes.load(0, self.index1)
        self.barcodes.load(1, self.index2)
        self.pairs = PairTable(FULL, self.rng)
        self.pairs.load([(3, 7, 100, 0), (4, 7, 200, 1), (5, 7, 300, 0)])

    def record(self, index1, index2, templates=None, umi=(1, 2, 3, 4)):
        templates = templates or [good_calls([1] * 70), good_calls([2] * 30)]
        body = np.concatenate([good_calls(umi, 20), templates[0], good_calls([3] * 5),
                               index1, index2, templates[1]]).astype(np.uint8)
        return record_beats(header_bytes(self.rng, len(body), 0x1122334455667788), body), body

    def run_records(self, records, free=(0x40000, 0x50000, 0x60000)):
        beats = [beat for record in records for beat in record]
        return Block(self.config, self.barcodes, self.pairs, free).run(beats)

    def test_exact_and_one_nocall(self):
        exact, body = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))
        one = self.record(nocall(good_calls(self.index1[0][1]), 2),
                          good_calls(self.index2[0][1]))[0]
        two = self.record(nocall(nocall(good_calls(self.index1[0][1]), 2), 6),
                          good_calls(self.index2[0][1]))[0]
        block = self.run_records([exact, one, two])
        first, second, third = block.records
        self.assertEqual((first.context, first.outcome), (100, 0))
        self.assertEqual((second.context, second.outcome), (100, 1 << 5))
        self.assertEqual((third.context, third.outcome),
                         (FULL.undetermined, ROUTE_NO_MATCH << 2))
        # the rewritten record, laid out by hand
        header = exact[0].data
        out_body = bytes(body[4:74]) + bytes(body[79:87]) + bytes(body[87:94]) + bytes(body[94:124])
        expected = bytearray(header[:12])
        expected[2:4] = len(out_body).to_bytes(2, "little")
        expected += (100).to_bytes(2, "little") + bytes([0, 0])
        expected += (70).to_bytes(2, "little") + (30).to_bytes(2, "little")
        expected += bytes(body[0:4]) + bytes(8) + out_body
        expected += bytes(-len(expected) % 32)
        self.assertEqual(first.data, bytes(expected))
        self.assertEqual(block.delivery.memory[0x40000], bytes(expected[:32]))
        self.assertEqual(block.counters.rows[100], [2, 0, 1, 0, 200, 200])
        self.assertEqual(block.counters.rows[FULL.undetermined], [1, 0, 0, 0, 100, 100])

    def test_context_upset_closes_chunk_as_read(self):
        records = [self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))[0]
                   for _ in range(3)]
        block = Block(self.config, self.barcodes, self.pairs, (0x40000, 0x50000, 0x60000))
        # records field bit 0: the completion shows 2 records as 3
        block.upsets = {2: [("context", 100, 36 + 11)]}
        block.run([beat for record in records for beat in record])
        third = block.records[2]
        self.assertEqual((third.context, third.outcome), (FULL.quarantine, 0x83))
        self.assertEqual(third.address, 0x50000)
        self.assertEqual(block.completions(), [(100 | (1 << 16), 0x40000, 3 << 16, 2 * 160)])
        self.assertEqual(block.counters.rows[FULL.quarantine], [1, 0, 0, 0, 100, 100])
        self.assertEqual(block.error_log(), [(7, 100, 2)])
        self.assertEqual(block.totals.quarantined, 1)

    def test_write_failures_flag_the_context_completion(self):
        records = [self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))[0]
                   for _ in range(27)]
        block = Block(self.config, self.barcodes, self.pairs, (0x40000, 0x50000, 0x60000))
        block.upsets = {1: [("write_error",)], 2: [("data_parity",)]}
        block.run([beat for record in records for beat in record])
        # 25 records of 160 bytes fill 4,000 bytes, and the 26th closes the chunk
        self.assertEqual(block.completions(),
                         [(100 | (0xA << 16), 0x40000, 25 << 16, 25 * 160)])
        self.assertEqual(block.events(),
                         [(4 | (100 << 8), 0x400A0, 0, 0), (4 | (100 << 8), 0x40140, 1 << 16, 0)])
        self.assertEqual(block.error_log(), [(13, 0xFFFF, 1), (9, 0xFFFF, 0xFFFF)])
        self.assertEqual(len(block.failed_words), 10)

    def test_counter_upset_posts_row_as_read(self):
        records = [self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))[0]
                   for _ in range(2)]
        block = Block(self.config, self.barcodes, self.pairs, (0x40000, 0x50000, 0x60000))
        block.upsets = {1: [("counter", 100, 1)]}
        block.run([beat for record in records for beat in record])
        # passing 1 reads as 3, yield 100 in bits 67:54, parity per byte above bit 67
        raw = 3 | (100 << 40) | (100 << 54)
        self.assertEqual(block.events()[0][:3], (0x2 | (100 << 8), raw & 0xFFFFFFFF,
                                                 (raw >> 32) & 0xFFFFFFFF))
        self.assertNotIn(100, block.counters.rows)
        self.assertEqual(block.records[1].context, FULL.quarantine)

    def test_counter_and_quarantine_rows_both_posted(self):
        records = [self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))[0]
                   for _ in range(2)]
        block = Block(self.config, self.barcodes, self.pairs, (0x40000, 0x50000, 0x60000))
        block.upsets = {1: [("counter", 100, 1), ("counter", FULL.quarantine, 0)]}
        block.run([beat for record in records for beat in record])
        # the empty quarantine row reads passing 1, with every parity bit set
        raw = 1 | (0x1FF << 68)
        self.assertEqual([event[0] for event in block.events()],
                         [0x2 | (100 << 8), 0x2 | (FULL.quarantine << 8)])
        self.assertEqual(block.events()[1][1:], (raw & 0xFFFFFFFF, (raw >> 32) & 0xFFFFFFFF,
                                                 raw >> 64))
        self.assertEqual(block.error_log(), [(8, 100, 1), (8, FULL.quarantine, 1)])
        self.assertEqual(block.counters.rows[FULL.quarantine], [1, 0, 0, 0, 100, 100])

    def test_bucket_upset_quarantines_untested(self):
        exact = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))[0]
        table = self.barcodes.tables[0]
        bucket, _ = table.candidate(0, 0)
        block = Block(self.config, self.barcodes, self.pairs, (0x40000, 0x50000))
        block.upsets = {0: [("bucket", 0, bucket, 0, 5)]}
        block.run(exact)
        first = block.records[0]
        self.assertEqual((first.context, first.outcome, first.lengths), (FULL.quarantine, 0x83,
                                                                        (70, 30)))
        self.assertEqual(block.error_log(), [(4, bucket, 0)])

    def test_ambiguous_and_unknown_pair(self):
        ambiguous = self.record(good_calls((1, 1, 1, 1, 1, 1, 1, 2)),
                                good_calls(self.index2[0][1]))[0]
        unknown = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[1][1]))[0]
        either = self.record(good_calls(self.index1[2][1]), good_calls((2, 2, 2, 3, 3, 3, 3)))[0]
        block = self.run_records([ambiguous, unknown, either])
        routes = [(record.context, (record.outcome >> 2) & 7) for record in block.records]
        self.assertEqual(routes, [(FULL.undetermined, ROUTE_AMBIGUOUS),
                                  (FULL.undetermined, ROUTE_UNKNOWN_PAIR),
                                  (FULL.undetermined, ROUTE_NO_MATCH)])

    def test_trim_mask_and_actions(self):
        adapter = (0, 1, 2, 3, 3, 2, 1, 0, 0, 1)
        self.config.adapters = [Adapter(adapter, 4, 0), Adapter()]
        self.config.profiles[0] = Profile(min_length=50, mask=True, action=FLAG)
        self.config.profiles[1] = Profile(min_length=50, mask=False, action=DROP)
        self.config.profiles[2] = Profile(mask=False)
        self.config.undet_profile = 2
        template = good_calls([1] * 40 + list(adapter) + [1] * 20)
        masked = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]),
                             [template, good_calls([2] * 30)])[0]
        dropped = self.record(good_calls(self.index1[1][1]), good_calls(self.index2[0][1]),
                              [template, good_calls([2] * 30)])[0]
        self.config.profiles[0] = Profile(min_length=50, mask=True, action=2)
        block = self.run_records([masked, dropped])
        first, second = block.records
        self.assertEqual(first.lengths, (40, 30))
        self.assertEqual(first.outcome, OUT_FLAGGED | (1 << 6) | (ROUTE_FAILED << 2))
        self.assertEqual(first.profile, 0 | (1 << 6))
        self.assertEqual(first.context, FULL.undetermined)
        self.assertEqual(first.data[32 + 40:32 + 70], bytes(30))
        self.assertEqual(int.from_bytes(first.data[2:4], "little"), 70 + 15 + 30)
        self.assertEqual(second.outcome, OUT_DROPPED | (1 << 6))
        self.assertIsNone(second.address)
        self.assertEqual(block.counters.rows[FULL.undetermined], [0, 1, 0, 1, 70, 70])
        self.assertEqual(block.counters.rows[200], [0, 1, 0, 1, 0, 0])
        self.assertEqual((block.totals.delivered, block.totals.dropped), (1, 1))

    def test_space_saving_routes(self):
        self.config.profiles[1] = Profile(k=10, qmean=40, action=UNDETERMINED)
        sample, _ = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))
        failed, _ = self.record(good_calls(self.index1[1][1]), good_calls(self.index2[0][1]))
        unknown, _ = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[1][1]))
        no_match, _ = self.record(good_calls([2, 3, 2, 3, 0, 2, 3, 2]),
                                  good_calls(self.index2[0][1]))
        block = self.run_records([sample, failed, unknown, unknown, no_match],
                                 free=[0x40000 * number for number in range(1, 8)])
        self.assertEqual([record.outcome >> 2 for record in block.records],
                         [ROUTE_SAMPLE, ROUTE_FAILED, ROUTE_UNKNOWN_PAIR, ROUTE_UNKNOWN_PAIR,
                          ROUTE_NO_MATCH])
        table = block.space
        self.assertEqual(table.valid[:3], [True, True, False])
        self.assertEqual(table.counts[:2], [2, 1])
        self.assertEqual(table.keys[0], pair_key([self.index1[0][1], self.index2[1][1]]))

    def test_malformed_records(self):
        good, _ = self.record(good_calls(self.index1[0][1]), good_calls(self.index2[0][1]))
        records = [corrupt(self.rng, good, kind) for kind in MALFORMED_KINDS] + [good]
        block = self.run_records(records)
        self.assertEqual([record.malformed for record in block.records],
                         [True] * len(MALFORMED_KINDS) + [False])
        self.assertEqual((block.totals.records_in, block.totals.malformed),
                         (len(MALFORMED_KINDS) + 1, len(MALFORMED_KINDS)))
        self.assertEqual(block.records[-1].outcome, OUT_DELIVERED | (ROUTE_SAMPLE << 2))


class SpaceSavingTest(unittest.TestCase):

    def full_table(self):
        table = SpaceSaving()
        for key in range(100, 164):
            table.update(key)
        return table

    def test_empty_entries_fill_in_order(self):
        table = SpaceSaving()
        self.assertEqual([table.update(key) for key in (7, 8, 7, 9)], [0, 1, 0, 2])
        self.assertEqual(table.words(0), (7, 1 << 31, 2))
        self.assertEqual(table.words(2), (9, 1 << 31, 1))
        self.assertEqual(table.words(3), (0, 0, 0))
        self.assertEqual((table.minimum, table.mask), (0, ((1 << 64) - 1) & ~7))

    def test_full_table_raises_the_minimum(self):
        table = self.full_table()
        self.assertEqual((table.minimum, table.mask), (1, (1 << 64) - 1))
        self.assertEqual(table.update(500), 0)
        self.assertEqual(table.words(0), (500, 1 << 31, 2 | (1 << 16)))
        self.assertEqual(table.update(501), 1)

    def test_ties_go_to_the_lowest_entry(self):
        table = self.full_table()
        table.update(100)
        table.update(101)
        self.assertEqual(table.update(600), 2)
        self.assertEqual(table.words(2), (600, 1 << 31, 2 | (1 << 16)))
        # the evicted key is gone, so it misses
        self.assertEqual(table.update(102), 3)

    def test_mask_refills_at_the_new_minimum(self):
        table = self.full_table()
        for key in range(100, 163):
            table.update(key)
        self.assertEqual(table.mask, 1 << 63)
        self.assertEqual(table.update(700), 63)
        self.assertEqual((table.minimum, table.mask), (2, (1 << 64) - 1))
        self.assertEqual(table.update(701), 0)
        self.assertEqual(table.words(0), (701, 1 << 31, 3 | (2 << 16)))

    def test_minimum_saturates(self):
        table = self.full_table()
        table.counts = [0xFFFF] * 64
        table.minimum = 0xFFFF
        table.mask = 1
        self.assertEqual(table.update(100), 0)
        self.assertEqual((table.minimum, table.mask), (0xFFFF, (1 << 64) - 1))
        self.assertEqual(table.update(800), 0)
        self.assertEqual(table.words(0), (800, 1 << 31, 0xFFFF | (0xFFFF << 16)))

    def test_clear_starts_a_new_epoch(self):
        table = self.full_table()
        table.clear()
        self.assertEqual((table.epoch, table.minimum, table.mask), (1, 0, (1 << 64) - 1))
        self.assertEqual(table.update(100), 0)
        self.assertEqual(len(table.history), 2)
        self.assertEqual(table.history[1][0], [(100, 1 << 31, 1)])

    def test_key_layout(self):
        first = calls([1, 2, 3, 0, 1, 2, 2, 2, 2, 2], [35] * 10)
        second = calls([3] * 7, [35, 0, 35, 35, 35, 35, 35])
        key = pair_key([first, second])
        self.assertEqual(key & 0xFFF, 0x139)
        self.assertEqual((key >> 12) & 0xFFF, 0x2AA)
        self.assertEqual((key >> 24) & 0xFFF, 0xFF)
        self.assertEqual(key >> 36, 0x3F)
        self.assertEqual(pair_key([first]), 0x2AA139)


class GeneratorTest(unittest.TestCase):
    def test_kinds_write_complete_folders(self):
        files = ("run.txt", "csr.txt", "free.txt", "stim.txt", "expect_mem.txt", "expect_cpl.txt",
                 "expect_evt.txt", "expect_cnt.txt", "expect_misc.txt")
        with tempfile.TemporaryDirectory() as folder:
            for kind in ("smoke", "freering", "reset"):
                out = os.path.join(folder, kind)
                mdk_gen.generate_kind(kind, 2, FULL, out)
                for name in files:
                    self.assertTrue(os.path.exists(os.path.join(out, name)), name)
            self.assertTrue(os.path.exists(os.path.join(folder, "reset", "phase2", "stim.txt")))
            with open(os.path.join(folder, "freering", "run.txt")) as handle:
                run = dict(line.split() for line in handle if not line.startswith("#"))
            self.assertIn("refill_after_records", run)

    def test_context_meet_holds_both_outcomes(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("context_meet", 1, FULL, folder)
            logs = []
            for sub in ("", "scrub_first"):
                with open(os.path.join(folder, sub, "expect_misc.txt")) as handle:
                    logs.append([line.split()[1:] for line in handle
                                 if line.startswith("errlog ")])
                with open(os.path.join(folder, sub, "free.txt")) as handle:
                    logs[-1].append(handle.read())
            record_log, scrub_log = logs
            self.assertEqual(record_log[0][:2], scrub_log[0][:2])
            self.assertNotEqual(record_log[0][2], "0")
            self.assertEqual(scrub_log[0][2], "0")
            self.assertEqual(record_log[-1], scrub_log[-1])

    def test_sweep_meet_script_runs_before_the_sweeps(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("sweep_meet", 1, FULL, folder)
            with open(os.path.join(folder, "csr.txt")) as handle:
                lines = handle.read().splitlines()
            early = lines[:lines.index("# reset sweeps and identification")]
            self.assertIn("E 208 00000001", early)
            self.assertIn("E 008 00000001", early)
            self.assertEqual(early[-1], "R 00c 00000000")

    def test_idle_meet_holds_the_waiting_record_chunk(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("idle_meet", 1, FULL, folder)
            with open(os.path.join(folder, "run.txt")) as handle:
                run = dict(line.split() for line in handle if not line.startswith("#"))
            with open(os.path.join(folder, "free.txt")) as handle:
                entries = len(handle.read().split())
            self.assertLess(int(run["free_hold"], 16), entries)
            for name in ("meet_stalled.txt", "meet_idle.txt"):
                with open(os.path.join(folder, name)) as handle:
                    lines = handle.read().splitlines()
                self.assertTrue(any(line.startswith("E ") for line in lines), name)

    def test_space_upset_logs_window_then_hit(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("space_upset", 1, FULL, folder)
            with open(os.path.join(folder, "expect_misc.txt")) as handle:
                log = [line.split()[1:] for line in handle if line.startswith("errlog ")]
            with open(os.path.join(folder, "run.txt")) as handle:
                run = dict(line.split() for line in handle if not line.startswith("#"))
            self.assertEqual(len(log), 2)
            self.assertEqual(log[0], ["f", run["upset_index"], "0"])
            self.assertEqual(log[1][:2], ["f", run["upset_index"]])
            self.assertGreaterEqual(int(log[1][2], 16), int(run["pause_records"], 16))

    def test_ring_setup_reads_indices_after_every_write(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("ring_setup", 1, FULL, folder)
            with open(os.path.join(folder, "ring_setup.txt")) as handle:
                lines = handle.read().splitlines()
            writes = [number for number, line in enumerate(lines) if line.startswith("W ")]
            self.assertEqual(len(writes), 6)
            for number in writes:
                self.assertTrue(lines[number + 1].endswith(" 00000000"))
                self.assertTrue(lines[number + 2].endswith(" 00000000"))
            with open(os.path.join(folder, "expect_evt.txt")) as handle:
                events = handle.read().splitlines()
            # the drain's post and marker in the old ring of 2, then a ring of 4
            self.assertEqual([int(line.split()[0], 16) >> 31 for line in events],
                             [1, 1, 1, 1, 1, 1, 0, 0])

    def test_drain_posts_cuts(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("drain_posts", 1, FULL, folder)
            with open(os.path.join(folder, "expect_drain_posts.txt")) as handle:
                lines = handle.read().splitlines()
            self.assertEqual(sum(line.startswith("s ") for line in lines), 301)
            self.assertEqual(sum(line.startswith("c ") for line in lines), 201)
            # the drain reads the row empty after every ninth record
            cuts = "\n".join(lines).split("\nc ")[1:]
            self.assertNotIn("\nd ", cuts[0])
            self.assertIn("\nd ", cuts[1])
            self.assertNotIn("\nd ", cuts[9])

    def test_reduced_build(self):
        with tempfile.TemporaryDirectory() as folder:
            mdk_gen.generate_kind("match", 3, REDUCED, folder)
            with open(os.path.join(folder, "csr.txt")) as handle:
                lines = handle.read().splitlines()
            self.assertIn("R 004 06060010", lines)


if __name__ == "__main__":
    unittest.main()
