import copy
from collections import namedtuple
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from mdk_tables import (MATCH_AMBIGUOUS, MATCH_NONE, MATCH_ONE, buckets_read, half_lengths,
                        lookup_index, lookup_pair, pack_bases)

TEMPLATE, INDEX, UMI, SKIP = range(4)
DROP, FLAG, UNDETERMINED = range(3)
OUT_DELIVERED, OUT_FLAGGED, OUT_DROPPED, OUT_QUARANTINED = range(4)
ROUTE_SAMPLE, ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR, ROUTE_FAILED = range(5)
EVT_COUNTERS = 1
EVT_COUNTERS_SUSPECT = 2
EVT_DRAIN_DONE = 3
EVT_WRITE_ERROR = 4
EVT_FREE_CORRUPT = 5
EVT_FREE_BAD = 6
CPL_CORRUPT = 1 << 0
CPL_WRITE_ERROR = 1 << 1
CPL_RETURNED = 1 << 2
CPL_DATA_PARITY = 1 << 3
EVT_DATA_PARITY = 1 << 16
QUARANTINE_BIT = 0x80

# error log sources
ERR_BARCODE_BUCKET = 4
ERR_CONTEXT = 7
ERR_COUNTER = 8
ERR_WRITE_BUFFER = 9
ERR_PREFETCH = 11
ERR_WRITE_RESPONSE = 13
ERR_SPACE_SAVING = 15
UNKNOWN_FIELD = 0xFFFF

# context entry and counter row fields, low bit first
ENTRY_BASE_BITS = 36
ENTRY_FILL_BITS = 11
ENTRY_RECORDS_BITS = 10
# a chunk closes once its record count reaches the largest the entry holds
CHUNK_RECORDS_LIMIT = (1 << ENTRY_RECORDS_BITS) - 1
FAILED_CONTEXT_SLOTS = 8
COUNTER_FIELDS = ((0, 10), (10, 10), (20, 10), (30, 10), (40, 14), (54, 14))
COUNTER_DATA_BITS = 68


def odd_parity_bits(value, width):
    # one bit per byte of data, set when the byte holds an even number of ones
    bits = 0
    for group in range((width + 7) // 8):
        if bin((value >> (8 * group)) & 0xFF).count("1") % 2 == 0:
            bits |= 1 << group
    return bits

MAGIC = 0x4D
VERSION = 0x01
BEAT_BYTES = 32
KEEP_ALL = 0xFFFFFFFF
UMI_BYTES = 12
Q30 = 30
HALF_RANGE = (512, 512, 512, 512, 8192, 8192)
PHASE_BIT = 1 << 31

Beat = namedtuple("Beat", "data keep last")


class ModelError(Exception):
    pass


@dataclass
class Profile:
    k: int = 0
    qmean: int = 0
    nocall_limit: int = 0
    min_length: int = 0
    mask: bool = False
    action: int = DROP


@dataclass
class Adapter:
    bases: tuple = ()
    min_overlap: int = 0
    rate: int = 0


@dataclass
class RunConfig:
    build: object
    segments: list
    profiles: list = field(default_factory=lambda: [Profile() for _ in range(16)])
    adapters: list = field(default_factory=lambda: [Adapter(), Adapter()])
    adapter_sel: int = 0
    undet_profile: int = 0
    chunk_kib: int = 4
    cpl_base: int = 0
    cpl_log2: int = 4
    evt_base: int = 0
    evt_log2: int = 4
    free_base: int = 0
    free_log2: int = 4

    @property
    def chunk_bytes(self):
        return self.chunk_kib * 1024

    @property
    def total_bases(self):
        return sum(length for _, length in self.segments)

    def layout(self):
        # type, start, length and number within its type
        key = tuple(self.segments)
        if getattr(self, "_layout_key", None) == key:
            return self._layout
        placed = []
        start = 0
        seen = [0, 0, 0, 0]
        for kind, length in self.segments:
            placed.append((kind, start, length, seen[kind]))
            seen[kind] += 1
            start += length
        self._layout_key = key
        self._layout = placed
        return placed

    def count(self, kind):
        return sum(1 for segment_kind, _ in self.segments if segment_kind == kind)

    def check(self):
        if len(self.segments) > 8:
            raise ModelError("more than 8 segments")
        if self.count(TEMPLATE) > 2 or self.count(INDEX) > 2 or self.count(UMI) > 2:
            raise ModelError("too many segments of one type")
        if any(kind == INDEX and not 6 <= length <= 12 for kind, length in self.segments):
            raise ModelError("index length")
        if sum(length for kind, length in self.segments if kind == UMI) > UMI_BYTES:
            raise ModelError("UMI too long")
        if not 65 <= self.total_bases <= 992:
            raise ModelError("base count %d" % self.total_bases)


# record framing and ingress checks

def split_records(beats):
    record = []
    for beat in beats:
        record.append(beat)
        if beat.last:
            yield record
            record = []
    if record:
        raise ModelError("stream ends without tlast")


def beats_for(byte_count):
    return (byte_count + BEAT_BYTES - 1) // BEAT_BYTES


def record_body(config, beats):
    if any(beat.keep != KEEP_ALL for beat in beats):
        return None
    header = beats[0].data
    if header[0] != MAGIC or header[1] != VERSION:
        return None
    base_count = header[2] | (header[3] << 8)
    if base_count != config.total_bases:
        return None
    if len(beats) != 1 + beats_for(base_count):
        return None
    data = b"".join(beat.data for beat in beats[1:])
    return np.frombuffer(data[:base_count], dtype=np.uint8)


# barcode match and routing

def index_reads(config, body):
    return [body[start:start + length]
            for kind, start, length, _ in config.layout() if kind == INDEX]


def match_indexes(tables, reads):
    matches = []
    for number, read in enumerate(reads):
        bases = tuple(int(value) & 3 for value in read)
        nocalls = tuple((int(value) >> 2) == 0 for value in read)
        matches.append(lookup_index(tables, number, bases, nocalls))
    return matches


def route_record(config, pairs, matches):
    undetermined = config.build.undetermined
    if any(match.status == MATCH_AMBIGUOUS for match in matches):
        return undetermined, ROUTE_AMBIGUOUS, config.undet_profile
    if not matches or any(match.status == MATCH_NONE for match in matches):
        return undetermined, ROUTE_NO_MATCH, config.undet_profile
    id1 = matches[0].barcode_id
    id2 = matches[1].barcode_id if len(matches) > 1 else 0
    hit = lookup_pair(pairs, id1, id2)
    if hit is None:
        return undetermined, ROUTE_UNKNOWN_PAIR, config.undet_profile
    sample, profile = hit
    return sample, ROUTE_SAMPLE, profile


def one_mismatch(matches):
    return any(match.status == MATCH_ONE and match.distance == 1 for match in matches)


# adapter trimming

@lru_cache(maxsize=64)
def _start_windows(length, adapter_length, need, rate):
    positions = np.arange(length)[:, None] + np.arange(adapter_length)[None, :]
    overlap = np.minimum(adapter_length, length - np.arange(length))
    inside = np.arange(adapter_length)[None, :] < overlap[:, None]
    allowed = np.where(overlap >= need, overlap * rate // 256, -1)
    return positions, inside, allowed


def delivered_length(read, adapter):
    length = len(read)
    adapter_length = len(adapter.bases)
    need = max(adapter.min_overlap, 1)
    if adapter_length == 0 or need > adapter_length or length == 0:
        return length
    positions, inside, allowed = _start_windows(length, adapter_length, need, adapter.rate)
    # padding past the read end is marked as a no-call, and it lies outside every overlap
    padded = np.concatenate([read, np.zeros(adapter_length, dtype=np.uint8)])
    windows = padded[positions]
    differs = ((windows & 3) != np.asarray(adapter.bases, dtype=np.uint8)) | (windows < 4)
    mismatches = np.count_nonzero(differs & inside, axis=1)
    starts = np.flatnonzero(mismatches <= allowed)
    return int(starts[0]) if len(starts) else length


# profile tests

def profile_failures(profile, templates):
    quality_fail = nocall_fail = length_fail = False
    for read, delivered in templates:
        tested = min(profile.k, len(read))
        qualities = read[:tested] >> 2
        if int(qualities.sum()) < profile.qmean * tested:
            quality_fail = True
        if int(np.count_nonzero(qualities == 0)) > profile.nocall_limit:
            nocall_fail = True
        if delivered < profile.min_length:
            length_fail = True
    return quality_fail, nocall_fail, length_fail


def apply_action(config, profile, context, route, failed):
    if not failed:
        return OUT_DELIVERED, context, route
    if profile.action == FLAG:
        return OUT_FLAGGED, context, route
    if profile.action == UNDETERMINED:
        # an undetermined record keeps the route that sent it there
        new_route = ROUTE_FAILED if route == ROUTE_SAMPLE else route
        return OUT_FLAGGED, config.build.undetermined, new_route
    return OUT_DROPPED, context, route


# rewrite

def rewrite_record(config, header, body, lengths, mask, context, outcome_byte, profile_byte):
    out_body = bytearray()
    umi = bytearray()
    for kind, start, length, number in config.layout():
        segment = body[start:start + length].tobytes()
        if kind == TEMPLATE:
            kept = lengths[number]
            out_body += segment[:kept]
            if mask:
                out_body += bytes(length - kept)
        elif kind == INDEX:
            out_body += segment
        elif kind == UMI:
            umi += segment
    template_lengths = list(lengths) + [0] * (2 - len(lengths))
    out = bytearray(header[:12])
    out[2:4] = len(out_body).to_bytes(2, "little")
    out += context.to_bytes(2, "little")
    out += bytes([outcome_byte, profile_byte])
    out += template_lengths[0].to_bytes(2, "little")
    out += template_lengths[1].to_bytes(2, "little")
    out += bytes(umi) + bytes(UMI_BYTES - len(umi))
    out += out_body
    out += bytes(-len(out) % BEAT_BYTES)
    return bytes(out)


def outcome_byte(outcome, route, matched_one_mismatch, trimmed):
    return outcome | (route << 2) | (matched_one_mismatch << 5) | (trimmed << 6)


def profile_byte(number, failures):
    quality_fail, nocall_fail, length_fail = failures
    return number | (quality_fail << 4) | (nocall_fail << 5) | (length_fail << 6)


# counters

class Counters:
    def __init__(self):
        self.rows = {}
        self.events = []

    def add(self, context, deltas):
        row = self.rows.setdefault(context, [0] * 6)
        for field_number, delta in enumerate(deltas):
            row[field_number] += delta
        if any(value >= half for value, half in zip(row, HALF_RANGE)):
            self.events.append(counter_event(context, row))
            self.rows[context] = [0] * 6

    def residual(self):
        return {context: row for context, row in sorted(self.rows.items()) if any(row)}

    def drain(self):
        # every non-zero row in context order, then the marker
        for context, row in sorted(self.rows.items()):
            if any(row):
                self.events.append(counter_event(context, row))
        self.rows = {}
        self.events.append((EVT_DRAIN_DONE, 0, 0, 0))

    def post_suspect(self, context, bit):
        # the row goes out as read, upset bit included, and is then cleared
        row = self.rows.pop(context, [0] * 6)
        raw = 0
        for value, (low, _) in zip(row, COUNTER_FIELDS):
            raw |= value << low
        raw |= odd_parity_bits(raw, COUNTER_DATA_BITS) << COUNTER_DATA_BITS
        raw ^= 1 << bit
        self.events.append((EVT_COUNTERS_SUSPECT | (context << 8), raw & 0xFFFFFFFF,
                            (raw >> 32) & 0xFFFFFFFF, raw >> 64))
        return row


def counter_event(context, row):
    passing, failing, one_mismatch_reads, trimmed, q30, yielded = row
    return (EVT_COUNTERS | (context << 8),
            passing | (failing << 10) | (one_mismatch_reads << 20),
            trimmed | (q30 << 10),
            yielded)


# space-saving table of undetermined index pairs

SPACE_ENTRIES = 64
SPACE_SATURATE = 0xFFFF
SPACE_ROUTES = (ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR)


def pair_key(reads):
    # four 12-bit half keys, index read 1 half A lowest; no-calls keep their base bits
    key = 0
    for number, read in enumerate(reads[:2]):
        bases = [int(value) & 3 for value in read]
        length_a, _ = half_lengths(len(bases))
        key |= pack_bases(bases[:length_a]) << (24 * number)
        key |= pack_bases(bases[length_a:]) << (24 * number + 12)
    return key


class SpaceSaving:
    def __init__(self):
        self.epoch = 0
        self.history = []
        self.clear()

    def clear(self):
        self.valid = [False] * SPACE_ENTRIES
        self.keys = [0] * SPACE_ENTRIES
        self.counts = [0] * SPACE_ENTRIES
        self.errors = [0] * SPACE_ENTRIES
        self.where = {}
        self.minimum = 0
        self.mask = (1 << SPACE_ENTRIES) - 1
        if self.history:
            self.epoch += 1
        self.history.append([[] for _ in range(SPACE_ENTRIES)])

    def update(self, key):
        entry = self.where.get(key)
        if entry is not None:
            self.counts[entry] = min(self.counts[entry] + 1, SPACE_SATURATE)
        else:
            entry = (self.mask & -self.mask).bit_length() - 1
            if self.valid[entry]:
                del self.where[self.keys[entry]]
            self.valid[entry] = True
            self.keys[entry] = key
            self.where[key] = entry
            self.errors[entry] = min(self.minimum, SPACE_SATURATE)
            self.counts[entry] = min(self.minimum + 1, SPACE_SATURATE)
        self.mask &= ~(1 << entry)
        if self.mask == 0:
            self.minimum = min(self.minimum + 1, SPACE_SATURATE)
            for number, count in enumerate(self.counts):
                if count == self.minimum:
                    self.mask |= 1 << number
        self.history[self.epoch][entry].append(self.words(entry))
        return entry

    def words(self, entry):
        # the three window words of an entry
        key = self.keys[entry]
        return (key & 0xFFFFFFFF, (key >> 32) | (int(self.valid[entry]) << 31),
                self.counts[entry] | (self.errors[entry] << 16))

    def table(self):
        return [self.words(entry) for entry in range(SPACE_ENTRIES)]


# chunks and the free ring

def free_entry_bad(entry, chunk_bytes):
    return (entry >> 48) != 0 or entry % chunk_bytes != 0


def free_bad_event(entry):
    return (EVT_FREE_BAD, entry & 0xFFFFFFFF, entry >> 32, 0)


def prefetch_row(address):
    # address bits 47:12 in place, odd parity of each address byte in bits 11:7
    row = address & 0xFFFFFFFFF000
    for group in range(5):
        value = (address >> (8 * group + 12)) & 0xFF
        if group == 4:
            value &= 0xF
        if bin(value).count("1") % 2 == 0:
            row |= 1 << (7 + group)
    return row


# Failures and completions meet in the burst tracker in commit order, because a
# failure is recorded as its burst retires and both retire in allocation order.
class FailedContexts:
    def __init__(self):
        self.slots = {}
        self.overflow = 0

    def record(self, context, flags):
        if context in self.slots or len(self.slots) < FAILED_CONTEXT_SLOTS:
            self.slots[context] = self.slots.get(context, 0) | flags
        else:
            self.overflow |= flags

    def leave(self, context, returned=False):
        # A flush completes every open chunk before its first returned chunk,
        # so that one ends the overflow and no slot can still be held.
        if returned:
            if self.slots:
                raise ModelError("failed contexts held at a returned chunk")
            carried = self.overflow
            self.overflow = 0
            return carried
        return self.slots.pop(context, 0) | self.overflow


@dataclass
class Chunk:
    context: int
    address: int
    fill: int = 0
    records: int = 0


class Delivery:
    def __init__(self, chunk_bytes, free_entries):
        self.chunk_bytes = chunk_bytes
        self.free_entries = list(free_entries)
        self.next_free = 0
        self.open = {}
        self.completions = []
        self.memory = {}
        self.prefetched = 0
        self.prefetch_upsets = {}
        self.events = []
        self.errors = []
        self.failed = FailedContexts()

    def take_chunk(self, context):
        while self.next_free < len(self.free_entries):
            entry = self.free_entries[self.next_free]
            self.next_free += 1
            if free_entry_bad(entry, self.chunk_bytes):
                continue
            position = self.prefetched
            self.prefetched += 1
            if position in self.prefetch_upsets:
                row = prefetch_row(entry) ^ (1 << self.prefetch_upsets.pop(position))
                self.events.append((EVT_FREE_CORRUPT, row & 0xFFFFFFFF, row >> 32, 0))
                self.errors.append((ERR_PREFETCH, position % 256, 0))
                continue
            return Chunk(context, entry)
        raise ModelError("free ring exhausted")

    def close_corrupt(self, context, bit):
        # the completion carries the entry as read, upset bit included
        chunk = self.open.pop(context, None)
        if chunk is None:
            raise ModelError("context %d has no open chunk to upset" % context)
        entry = ((chunk.address >> 12) | ((chunk.fill // BEAT_BYTES) << ENTRY_BASE_BITS)
                 | (chunk.records << (ENTRY_BASE_BITS + ENTRY_FILL_BITS))
                 | (1 << (ENTRY_BASE_BITS + ENTRY_FILL_BITS + ENTRY_RECORDS_BITS)))
        entry ^= 1 << bit
        seen = Chunk(context, (entry & ((1 << ENTRY_BASE_BITS) - 1)) << 12,
                     ((entry >> ENTRY_BASE_BITS) & ((1 << ENTRY_FILL_BITS) - 1)) * BEAT_BYTES,
                     (entry >> (ENTRY_BASE_BITS + ENTRY_FILL_BITS))
                     & ((1 << ENTRY_RECORDS_BITS) - 1))
        self.completions.append(completion_entry(seen, CPL_CORRUPT | self.failed.leave(context)))

    def flush(self, prefetched):
        # open chunks in context order, then prefetched chunks in free-ring order
        for context in sorted(self.open):
            self.close(self.open[context])
        returned = 0
        while returned < prefetched and self.next_free < len(self.free_entries):
            entry = self.free_entries[self.next_free]
            self.next_free += 1
            if not free_entry_bad(entry, self.chunk_bytes):
                flags = CPL_RETURNED | self.failed.leave(0, returned=True)
                self.completions.append(completion_entry(Chunk(0, entry), flags))
                returned += 1

    def close(self, chunk):
        del self.open[chunk.context]
        self.completions.append(completion_entry(chunk, self.failed.leave(chunk.context)))

    def commit(self, context, data, failure=0):
        chunk = self.open.get(context)
        if chunk is not None and chunk.fill + len(data) > self.chunk_bytes:
            self.close(chunk)
            chunk = None
        if chunk is None:
            chunk = self.take_chunk(context)
            self.open[context] = chunk
        address = chunk.address + chunk.fill
        for offset in range(0, len(data), BEAT_BYTES):
            self.memory[address + offset] = data[offset:offset + BEAT_BYTES]
        chunk.fill += len(data)
        chunk.records += 1
        # a failed burst is always ahead of its own chunk's completion
        if failure:
            self.failed.record(context, failure)
        if chunk.fill == self.chunk_bytes or chunk.records == CHUNK_RECORDS_LIMIT:
            self.close(chunk)
        return address


def completion_entry(chunk, flags=0):
    return (chunk.context | (flags << 16),
            chunk.address & 0xFFFFFFFF,
            (chunk.address >> 32) | (chunk.records << 16),
            chunk.fill)


INDEX_MASK = 0xFFFF
SIZE_KEPT = 0


@dataclass
class RingIndices:
    log2_size: int
    phased: bool = True
    producer: int = 0
    consumer: int = 0

    def set_up(self, log2_size=None):
        # A taken base or size write restarts a completion or event ring at
        # slot 0 with phase 1. The free ring keeps both indices.
        if log2_size is not None:
            self.log2_size = log2_size
        if self.phased:
            self.producer = 0
            self.consumer = 0

    def slot(self, index):
        return (index & INDEX_MASK) & ((1 << self.log2_size) - 1)

    def phase(self, index):
        # phase bit set on even passes
        return PHASE_BIT if (((index & INDEX_MASK) >> self.log2_size) & 1) == 0 else 0

    def push(self, words):
        framed = (words[0] | self.phase(self.producer),) + tuple(words[1:])
        self.producer = (self.producer + 1) & INDEX_MASK
        return framed


def with_phase(entries, log2_size, setups=()):
    # setups holds (entries written before it, new log2 size or None), in order
    ring = RingIndices(log2_size)
    marks = list(setups)
    framed = []
    for number, words in enumerate(entries):
        while marks and marks[0][0] <= number:
            ring.set_up(marks.pop(0)[1])
        framed.append(ring.push(words))
    for _, log2 in marks:
        ring.set_up(log2)
    return framed


def ring_after(entries, log2_size, setups=()):
    # the ring's indices once every entry is written
    ring = RingIndices(log2_size)
    marks = list(setups)
    for number in range(len(entries)):
        while marks and marks[0][0] <= number:
            ring.set_up(marks.pop(0)[1])
        ring.push(entries[number])
    for _, log2 in marks:
        ring.set_up(log2)
    return ring


# the block

@dataclass
class RecordResult:
    sequence: int
    read_id: int
    malformed: bool
    context: int = 0
    outcome: int = 0
    profile: int = 0
    lengths: tuple = ()
    address: int = None
    data: bytes = b""


@dataclass
class GlobalCounters:
    records_in: int = 0
    malformed: int = 0
    delivered: int = 0
    dropped: int = 0
    quarantined: int = 0


class Block:
    def __init__(self, config, barcodes, pairs, free_entries):
        config.check()
        # a copy, because a structure change in the run replaces its segments
        self.config = copy.copy(config)
        self.barcodes = barcodes
        self.pairs = pairs
        self.free_entries = list(free_entries)
        self.counters = Counters()
        self.delivery = Delivery(config.chunk_bytes, free_entries)
        self.totals = GlobalCounters()
        self.records = []
        # upsets land before the record of the given sequence number
        self.upsets = {}
        self.corrupt_entries = {}
        self.corrupt_rows = {}
        self.bad_buckets = set()
        self.suspect_counted = 0
        self.failed_write = False
        self.failed_parity = False
        self.failed_words = []
        self.space = SpaceSaving()
        self.space_bad = set()
        self.ring_setups = {"cpl": [], "evt": []}

    def run(self, beats):
        for beats_of_record in split_records(beats):
            self.totals.records_in += 1
            header = beats_of_record[0].data
            read_id = int.from_bytes(header[4:12], "little")
            self.restructure(len(self.records))
            body = record_body(self.config, beats_of_record)
            if body is None:
                self.totals.malformed += 1
                self.records.append(RecordResult(len(self.records), read_id, True))
                continue
            self.records.append(self.process(header, body, read_id))
        return self

    def restructure(self, sequence):
        # a new read structure takes effect before the ingress checks of its first record
        for upset in self.upsets.get(sequence, ()):
            if upset[0] == "structure":
                self.config.segments = list(upset[1])
                self.config.check()

    def apply_upsets(self, sequence):
        for upset in self.upsets.get(sequence, ()):
            kind = upset[0]
            if kind == "context":
                self.corrupt_entries[upset[1]] = upset[2]
            elif kind == "counter":
                self.corrupt_rows[upset[1]] = upset[2]
            elif kind == "prefetch":
                self.delivery.prefetch_upsets[upset[1]] = upset[2]
            elif kind == "write_error":
                self.failed_write = True
            elif kind == "data_parity":
                self.failed_parity = True
            elif kind == "flush":
                self.delivery.flush(upset[1])
                self.flush_free_cons = self.delivery.next_free
                self.delivery.chunk_bytes = upset[2] * 1024
            elif kind == "structure":
                pass
            elif kind == "ring_setup":
                self.quiesce_and_set_up(*upset[1:])
            elif kind == "drain":
                self.counters.drain()
            elif kind == "space_clear":
                self.space.clear()
            elif kind == "space_copy":
                self.space_bad.add(upset[1])
            elif kind == "bucket":
                _, table, bucket, slot, bit = upset
                self.barcodes.flip_slot_bit(table, bucket, slot, bit)
                self.bad_buckets.add((table, bucket))
            else:
                raise ModelError("unknown upset %s" % kind)

    def quarantine_early(self, header, body, read_id, buckets):
        # neither tested nor trimmed, written to quarantine
        config = self.config
        templates = [body[start:start + length]
                     for kind, start, length, _ in config.layout() if kind == TEMPLATE]
        lengths = tuple(len(read) for read in templates)
        sequence = len(self.records)
        for table, bucket in sorted(buckets):
            self.delivery.errors.append((ERR_BARCODE_BUCKET, (table << 10) | bucket, sequence))
        return self.deliver_quarantined(header, body, read_id, templates, lengths, False,
                                        OUT_QUARANTINED | QUARANTINE_BIT, 0, False)

    def deliver_quarantined(self, header, body, read_id, templates, lengths, mask, outcome,
                            profile, one_mismatch_read):
        config = self.config
        context = config.build.quarantine
        result = RecordResult(len(self.records), read_id, False, context, outcome, profile,
                              lengths)
        trimmed = any(kept < len(read) for read, kept in zip(templates, lengths))
        q30_bases = sum(int(np.count_nonzero((read[:kept] >> 2) >= Q30))
                        for read, kept in zip(templates, lengths))
        result.data = rewrite_record(config, header, body, lengths, mask, context, outcome,
                                     profile)
        result.address = self.delivery.commit(context, result.data)
        self.totals.quarantined += 1
        # the quarantine row itself may fail, and the record then counts in the cleared row
        if context in self.corrupt_rows:
            row = self.counters.post_suspect(context, self.corrupt_rows.pop(context))
            self.suspect_counted += row[0] + row[1]
            self.delivery.errors.append((ERR_COUNTER, context, result.sequence))
        self.counters.add(context, (1, 0, int(one_mismatch_read), int(trimmed), q30_bases,
                                    sum(lengths)))
        return result

    def process(self, header, body, read_id):
        config = self.config
        sequence = len(self.records)
        self.apply_upsets(sequence)
        reads = index_reads(config, body)
        if self.bad_buckets:
            hit = self.bad_buckets & buckets_read(self.barcodes, reads)
            if hit:
                return self.quarantine_early(header, body, read_id, hit)
        matches = match_indexes(self.barcodes, reads)
        context, route, profile_number = route_record(config, self.pairs, matches)
        one_mismatch_read = route == ROUTE_SAMPLE and one_mismatch(matches)
        profile = config.profiles[profile_number]
        templates = [body[start:start + length]
                     for kind, start, length, _ in config.layout() if kind == TEMPLATE]
        lengths = tuple(delivered_length(read, config.adapters[(config.adapter_sel >> number) & 1])
                        for number, read in enumerate(templates))
        trimmed = any(kept < len(read) for read, kept in zip(templates, lengths))
        failures = profile_failures(profile, list(zip(templates, lengths)))
        outcome, context, route = apply_action(config, profile, context, route, any(failures))
        if context in self.corrupt_entries or context in self.corrupt_rows:
            return self.quarantine_at_commit(header, body, read_id, templates, lengths, profile,
                                             context, outcome_byte(outcome, route,
                                                                   one_mismatch_read, trimmed),
                                             profile_byte(profile_number, failures),
                                             one_mismatch_read)
        if context == config.build.undetermined and route in SPACE_ROUTES:
            entry = self.space.update(pair_key(reads))
            # an upset stored copy fails the read check of the entry that the update reads
            if entry in self.space_bad:
                self.space_bad.discard(entry)
                self.delivery.errors.append((ERR_SPACE_SAVING, entry, len(self.records)))
        result = RecordResult(len(self.records), read_id, False, context,
                              outcome_byte(outcome, route, one_mismatch_read, trimmed),
                              profile_byte(profile_number, failures), lengths)
        written = outcome != OUT_DROPPED
        delivered_bases = sum(lengths) if written else 0
        q30_bases = 0
        if written:
            q30_bases = sum(int(np.count_nonzero((read[:kept] >> 2) >= Q30))
                            for read, kept in zip(templates, lengths))
            result.data = rewrite_record(config, header, body, lengths, profile.mask, context,
                                         result.outcome, result.profile)
            failure = ((CPL_WRITE_ERROR if self.failed_write else 0)
                       | (CPL_DATA_PARITY if self.failed_parity else 0))
            result.address = self.delivery.commit(context, result.data, failure)
            self.totals.delivered += 1
            if self.failed_write:
                self.fail_write(context, result.address, len(result.data))
            if self.failed_parity:
                self.fail_parity(context, result.address, len(result.data))
        else:
            self.totals.dropped += 1
        self.counters.add(context, (int(outcome == OUT_DELIVERED), int(outcome != OUT_DELIVERED),
                                    int(one_mismatch_read), int(trimmed), q30_bases,
                                    delivered_bases))
        return result

    def quarantine_at_commit(self, header, body, read_id, templates, lengths, profile, context,
                             outcome, profile_value, one_mismatch_read):
        # the commit reads a bad entry or row: the record goes to quarantine after
        # its rewrite, and only the outcome bits and the parity flag change
        sequence = len(self.records)
        if context in self.corrupt_entries:
            self.delivery.close_corrupt(context, self.corrupt_entries.pop(context))
            self.delivery.errors.append((ERR_CONTEXT, context, sequence))
        if context in self.corrupt_rows:
            row = self.counters.post_suspect(context, self.corrupt_rows.pop(context))
            self.suspect_counted += row[0] + row[1]
            self.delivery.errors.append((ERR_COUNTER, context, sequence))
        outcome = (outcome & ~3) | OUT_QUARANTINED | QUARANTINE_BIT
        return self.deliver_quarantined(header, body, read_id, templates, lengths, profile.mask,
                                        outcome, profile_value, one_mismatch_read)

    def quiesce_and_set_up(self, free_read, cpl_log2, evt_log2):
        # RUN clear, drain, then flush of every open and prefetched chunk once
        # the block has read free_read entries, and new rings. A log2 of None
        # leaves the ring as it is, and SIZE_KEPT is a base-only set-up.
        self.setup_before = (len(self.delivery.completions),
                             len(self.delivery.events) + len(self.counters.events))
        self.counters.drain()
        self.delivery.flush(free_read - self.delivery.next_free)
        self.setup_after = (len(self.delivery.completions),
                            len(self.delivery.events) + len(self.counters.events))
        if cpl_log2 is not None:
            self.ring_setups["cpl"].append((self.setup_after[0], cpl_log2 or None))
        if evt_log2 is not None:
            self.ring_setups["evt"].append((self.setup_after[1], evt_log2 or None))

    def fail_write(self, context, address, size):
        # the record's burst gets an error response, and its words are left undefined
        self.failed_write = False
        self.delivery.events.append((EVT_WRITE_ERROR | (context << 8), address & 0xFFFFFFFF,
                                     address >> 32, 0))
        self.delivery.errors.append((ERR_WRITE_RESPONSE, UNKNOWN_FIELD, len(self.records)))
        self.failed_words += [address + offset for offset in range(0, size, BEAT_BYTES)]

    def fail_parity(self, context, address, size):
        # a write buffer row of the committed record fails its check on the way to W
        self.failed_parity = False
        self.delivery.events.append((EVT_WRITE_ERROR | (context << 8), address & 0xFFFFFFFF,
                                     (address >> 32) | EVT_DATA_PARITY, 0))
        self.delivery.errors.append((ERR_WRITE_BUFFER, UNKNOWN_FIELD, UNKNOWN_FIELD))
        self.failed_words += [address + offset for offset in range(0, size, BEAT_BYTES)]

    # results

    def error_log(self):
        return list(self.delivery.errors)

    def bad_free_entries(self):
        return [entry for entry in self.free_entries
                if free_entry_bad(entry, self.config.chunk_bytes)]

    def events(self):
        # Free-entry events are posted at prefetch time, so their place among
        # counter posts is only known when there are none.
        bad = [free_bad_event(entry) for entry in self.bad_free_entries()]
        if bad and self.counters.events:
            raise ModelError("free-entry events and counter posts in one test")
        if self.delivery.events and self.counters.events:
            raise ModelError("free-chunk events and counter posts in one test")
        return bad + self.delivery.events + self.counters.events

    def completions(self):
        return self.delivery.completions

    def check_invariants(self):
        totals = self.totals
        if totals.records_in != (totals.malformed + totals.delivered + totals.dropped
                                 + totals.quarantined):
            raise ModelError("global counters do not add up")
        counted = sum(row[0] + row[1] for row in self.counters.rows.values())
        counted += sum((words[1] & 0x3FF) + ((words[1] >> 10) & 0x3FF)
                       for words in self.counters.events if words[0] & 0xFF == EVT_COUNTERS)
        counted += self.suspect_counted
        if counted != totals.records_in - totals.malformed:
            raise ModelError("context counters do not add up")
