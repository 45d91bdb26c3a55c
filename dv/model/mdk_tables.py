from dataclasses import dataclass

import numpy as np

HALF_KEY_BITS = 12
BARCODE_SLOTS = 4
PAIR_SLOTS = 7
BARCODE_MULTS = (0x9E3, 0x5A7)
PAIR_MULTS = (0x2C9277, 0x1A3E5B)
MAX_KICKS = 2000


class PlacementError(Exception):
    pass


@dataclass(frozen=True)
class Build:
    name: str
    samples: int
    barcode_bucket_bits: int
    barcode_id_bits: int
    pair_bucket_bits: int
    record_store_row_bits: int

    @property
    def sample_bits(self):
        return self.samples.bit_length() - 1

    @property
    def undetermined(self):
        return self.samples

    @property
    def quarantine(self):
        return self.samples + 1

    @property
    def barcode_quotient_bits(self):
        return HALF_KEY_BITS - self.barcode_bucket_bits

    @property
    def pair_key_bits(self):
        return 2 * self.barcode_id_bits

    @property
    def pair_quotient_bits(self):
        return self.pair_key_bits - self.pair_bucket_bits

    def build_register(self):
        return ((self.samples // 16)
                | (self.barcode_bucket_bits << 16)
                | (self.record_store_row_bits << 24))


FULL = Build("full", 4096, 10, 11, 10, 8)
REDUCED = Build("reduced", 256, 6, 7, 6, 6)
BUILDS = {"full": FULL, "reduced": REDUCED}


# mixes

def mix(key, multiplier, width):
    mask = (1 << width) - 1
    x = (key * (multiplier & mask)) & mask
    return x ^ (x >> (width // 2))


def unmix(value, multiplier, width):
    mask = (1 << width) - 1
    x = value
    shifted = value >> (width // 2)
    while shifted:
        x ^= shifted
        shifted >>= width // 2
    return (x * pow(multiplier & mask, -1, 1 << width)) & mask


def pack_bases(bases):
    key = 0
    for position, base in enumerate(bases):
        key |= (int(base) & 3) << (2 * position)
    return key


# cuckoo placement over two choices

class CuckooTable:

    def __init__(self, bucket_bits, slots, key_bits, multipliers, rng):
        self.bucket_bits = bucket_bits
        self.slots = slots
        self.key_bits = key_bits
        self.multipliers = multipliers
        self.rng = rng
        self.buckets = [[None] * slots for _ in range(1 << bucket_bits)]

    def candidate(self, key, choice):
        x = mix(key, self.multipliers[choice], self.key_bits)
        return x & ((1 << self.bucket_bits) - 1), x >> self.bucket_bits

    def key_of(self, bucket, choice, quotient):
        x = (quotient << self.bucket_bits) | bucket
        return unmix(x, self.multipliers[choice], self.key_bits)

    def _free_slot(self, bucket):
        row = self.buckets[bucket]
        for slot, entry in enumerate(row):
            if entry is None:
                return slot
        return None

    def _try_direct(self, key, payload):
        for choice in (0, 1):
            bucket, _ = self.candidate(key, choice)
            slot = self._free_slot(bucket)
            if slot is not None:
                self.buckets[bucket][slot] = (key, choice, payload)
                return True
        return False

    def insert(self, key, payload):
        if self._try_direct(key, payload):
            return
        entry = (key, int(self.rng.integers(2)), payload)
        for _ in range(MAX_KICKS):
            key, choice, payload = entry
            bucket, _ = self.candidate(key, choice)
            slot = int(self.rng.integers(self.slots))
            entry, self.buckets[bucket][slot] = self.buckets[bucket][slot], entry
            key, choice, payload = entry
            other, _ = self.candidate(key, 1 - choice)
            free = self._free_slot(other)
            if free is not None:
                self.buckets[other][free] = (key, 1 - choice, payload)
                return
            entry = (key, 1 - choice, payload)
        raise PlacementError("no room for key %x after %d moves" % (key, MAX_KICKS))

    def occupied(self):
        for bucket, row in enumerate(self.buckets):
            if any(entry is not None for entry in row):
                yield bucket


def _check_shared_keys(keys, limit, what):
    values, counts = np.unique(np.asarray(keys, dtype=np.int64), return_counts=True)
    if len(counts) and counts.max() > limit:
        raise PlacementError("%d %s share key %x, at most %d fit"
                             % (counts.max(), what, values[counts.argmax()], limit))


# barcode tables

def half_lengths(length):
    return (length + 1) // 2, length // 2


class BarcodeTables:

    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.tables = [CuckooTable(build.barcode_bucket_bits, BARCODE_SLOTS, HALF_KEY_BITS,
                                   BARCODE_MULTS, rng) for _ in range(4)]
        self.barcodes = [[], []]
        self.lengths = [0, 0]
        self._words = None
        self._decoded = None

    def load(self, index_read, barcodes):
        if not barcodes:
            return
        length = len(barcodes[0][1])
        if not 6 <= length <= 12:
            raise PlacementError("index length %d" % length)
        if len(barcodes) > (1 << self.build.barcode_id_bits):
            raise PlacementError("%d barcodes" % len(barcodes))
        ids = [barcode_id for barcode_id, _ in barcodes]
        if len(set(ids)) != len(ids) or max(ids) >= (1 << self.build.barcode_id_bits):
            raise PlacementError("barcode ids not unique or too wide")
        sequences = [tuple(bases) for _, bases in barcodes]
        if any(len(bases) != length for bases in sequences):
            raise PlacementError("mixed index lengths")
        if len(set(sequences)) != len(sequences):
            raise PlacementError("duplicate barcode")
        length_a, _ = half_lengths(length)
        halves_a = [pack_bases(bases[:length_a]) for bases in sequences]
        halves_b = [pack_bases(bases[length_a:]) for bases in sequences]
        _check_shared_keys(halves_a, 2 * BARCODE_SLOTS, "barcodes")
        _check_shared_keys(halves_b, 2 * BARCODE_SLOTS, "barcodes")
        table_a = self.tables[2 * index_read]
        table_b = self.tables[2 * index_read + 1]
        for barcode_id, half_a, half_b in zip(ids, halves_a, halves_b):
            table_a.insert(half_a, (half_b, barcode_id))
            table_b.insert(half_b, (half_a, barcode_id))
        self.barcodes[index_read] = [(barcode_id, tuple(bases)) for barcode_id, bases in barcodes]
        self.lengths[index_read] = length
        self._words = None
        self._decoded = None

    def slot_word(self, choice, quotient, other, barcode_id):
        quotient_bits = self.build.barcode_quotient_bits
        return (1 | (choice << 1) | (quotient << 2) | (other << (2 + quotient_bits))
                | (barcode_id << (2 + quotient_bits + HALF_KEY_BITS)))

    def decode_slot(self, word):
        # valid, choice, quotient, other, id
        quotient_bits = self.build.barcode_quotient_bits
        return (word & 1,
                (word >> 1) & 1,
                (word >> 2) & ((1 << quotient_bits) - 1),
                (word >> (2 + quotient_bits)) & 0xFFF,
                (word >> (2 + quotient_bits + HALF_KEY_BITS))
                & ((1 << self.build.barcode_id_bits) - 1))

    def decoded(self):
        if self._decoded is None:
            self._decoded = [[tuple(self.decode_slot(word) for word in row) for row in rows]
                             for rows in self.words()]
        return self._decoded

    def words(self):
        if self._words is None:
            self._words = []
            for table in self.tables:
                rows = []
                for row in table.buckets:
                    slots = []
                    for entry in row:
                        if entry is None:
                            slots.append(0)
                            continue
                        key, choice, (other, barcode_id) = entry
                        _, quotient = table.candidate(key, choice)
                        slots.append(self.slot_word(choice, quotient, other, barcode_id))
                    rows.append(tuple(slots))
                self._words.append(rows)
        return self._words


    def flip_slot_bit(self, select, bucket, slot, bit):
        # an upset in stored data; lookups then see the changed slot
        words = self.words()
        row = list(words[select][bucket])
        row[slot] ^= 1 << bit
        words[select][bucket] = tuple(row)
        self._decoded = None


class PairTable:
    def __init__(self, build, rng):
        self.build = build
        self.table = CuckooTable(build.pair_bucket_bits, PAIR_SLOTS, build.pair_key_bits,
                                 PAIR_MULTS, rng)
        self.pairs = {}
        self._words = None
        self._decoded = None

    def key(self, id1, id2):
        return (id1 << self.build.barcode_id_bits) | id2

    def load(self, pairs):
        for id1, id2, sample, profile in pairs:
            if (id1, id2) in self.pairs:
                raise PlacementError("pair %d,%d twice" % (id1, id2))
            if sample >= self.build.samples or not 0 <= profile < 16:
                raise PlacementError("sample or profile out of range")
            self.table.insert(self.key(id1, id2), (sample, profile))
            self.pairs[(id1, id2)] = (sample, profile)
        self._words = None
        self._decoded = None

    def slot_word(self, choice, quotient, sample, profile):
        quotient_bits = self.build.pair_quotient_bits
        return (1 | (choice << 1) | (quotient << 2) | (sample << (2 + quotient_bits))
                | (profile << (2 + quotient_bits + self.build.sample_bits)))

    def decode_slot(self, word):
        # valid, choice, quotient, sample, profile
        quotient_bits = self.build.pair_quotient_bits
        sample_shift = 2 + quotient_bits
        return (word & 1,
                (word >> 1) & 1,
                (word >> 2) & ((1 << quotient_bits) - 1),
                (word >> sample_shift) & ((1 << self.build.sample_bits) - 1),
                (word >> (sample_shift + self.build.sample_bits)) & 0xF)

    def decoded(self):
        if self._decoded is None:
            self._decoded = [tuple(self.decode_slot(word) for word in row) for row in self.words()]
        return self._decoded

    def words(self):
        if self._words is None:
            self._words = []
            for row in self.table.buckets:
                slots = []
                for entry in row:
                    if entry is None:
                        slots.append(0)
                        continue
                    key, choice, (sample, profile) = entry
                    _, quotient = self.table.candidate(key, choice)
                    slots.append(self.slot_word(choice, quotient, sample, profile))
                self._words.append(tuple(slots))
        return self._words


# lookups on the raw words

MATCH_NONE = "none"
MATCH_ONE = "one"
MATCH_AMBIGUOUS = "ambiguous"


@dataclass(frozen=True)
class IndexMatch:
    status: str
    barcode_id: int = 0
    distance: int = 0


def _half_distance(other_key, bases, nocalls):
    distance = 0
    for position, (base, nocall) in enumerate(zip(bases, nocalls)):
        if nocall or ((other_key >> (2 * position)) & 3) != base:
            distance += 1
    return distance


def lookup_index(tables, index_read, bases, nocalls):
    length_a, _ = half_lengths(len(bases))
    halves = ((bases[:length_a], nocalls[:length_a]), (bases[length_a:], nocalls[length_a:]))
    decoded = tables.decoded()
    found = []
    for half in (0, 1):
        half_bases, half_nocalls = halves[half]
        if any(half_nocalls):
            continue
        other_bases, other_nocalls = halves[1 - half]
        table = tables.tables[2 * index_read + half]
        table_slots = decoded[2 * index_read + half]
        key = pack_bases(half_bases)
        for choice in (0, 1):
            bucket, quotient = table.candidate(key, choice)
            for valid, slot_choice, slot_quotient, other, barcode_id in table_slots[bucket]:
                if not valid or slot_choice != choice or slot_quotient != quotient:
                    continue
                distance = _half_distance(other, other_bases, other_nocalls)
                # an exact half B with the other half also exact was already found in table A
                limit_met = distance <= 1 if half == 0 else distance == 1
                if limit_met:
                    found.append((barcode_id, distance))
    if not found:
        return IndexMatch(MATCH_NONE)
    if len(found) > 1:
        return IndexMatch(MATCH_AMBIGUOUS)
    return IndexMatch(MATCH_ONE, found[0][0], found[0][1])


def buckets_read(tables, reads):
    # (table, bucket) of every bucket that the lookup of these index reads reads
    touched = set()
    for index_read, read in enumerate(reads):
        bases = tuple(int(value) & 3 for value in read)
        nocalls = tuple((int(value) >> 2) == 0 for value in read)
        length_a, _ = half_lengths(len(bases))
        for half, (low, high) in enumerate(((0, length_a), (length_a, len(bases)))):
            if any(nocalls[low:high]):
                continue
            table = tables.tables[2 * index_read + half]
            for choice in (0, 1):
                bucket, _ = table.candidate(pack_bases(bases[low:high]), choice)
                touched.add((2 * index_read + half, bucket))
    return touched


def brute_force_index(barcodes, bases, nocalls):
    near = []
    for barcode_id, barcode in barcodes:
        distance = sum(1 for b, r, n in zip(barcode, bases, nocalls) if n or b != r)
        if distance <= 1:
            near.append((barcode_id, distance))
    if not near:
        return IndexMatch(MATCH_NONE)
    if len(near) > 1:
        return IndexMatch(MATCH_AMBIGUOUS)
    return IndexMatch(MATCH_ONE, near[0][0], near[0][1])


def lookup_pair(pairs, id1, id2):
    key = pairs.key(id1, id2)
    decoded = pairs.decoded()
    hits = []
    for choice in (0, 1):
        bucket, quotient = pairs.table.candidate(key, choice)
        for valid, slot_choice, slot_quotient, sample, profile in decoded[bucket]:
            if valid and slot_choice == choice and slot_quotient == quotient:
                hits.append((sample, profile))
    return hits[0] if len(hits) == 1 else None
