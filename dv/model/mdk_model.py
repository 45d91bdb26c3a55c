from collections import namedtuple
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from mdk_tables import (MATCH_AMBIGUOUS, MATCH_NONE, MATCH_ONE, lookup_index, lookup_pair)

TEMPLATE, INDEX, UMI, SKIP = range(4)
DROP, FLAG, UNDETERMINED = range(3)
OUT_DELIVERED, OUT_FLAGGED, OUT_DROPPED, OUT_QUARANTINED = range(4)
ROUTE_SAMPLE, ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR, ROUTE_FAILED = range(5)
EVT_COUNTERS = 1
EVT_FREE_BAD = 6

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


def counter_event(context, row):
    passing, failing, one_mismatch_reads, trimmed, q30, yielded = row
    return (EVT_COUNTERS | (context << 8),
            passing | (failing << 10) | (one_mismatch_reads << 20),
            trimmed | (q30 << 10),
            yielded)


# chunks and the free ring

def free_entry_bad(entry, chunk_bytes):
    return (entry >> 48) != 0 or entry % chunk_bytes != 0


def free_bad_event(entry):
    return (EVT_FREE_BAD, entry & 0xFFFFFFFF, entry >> 32, 0)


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

    def take_chunk(self, context):
        while self.next_free < len(self.free_entries):
            entry = self.free_entries[self.next_free]
            self.next_free += 1
            if not free_entry_bad(entry, self.chunk_bytes):
                return Chunk(context, entry)
        raise ModelError("free ring exhausted")

    def close(self, chunk):
        del self.open[chunk.context]
        self.completions.append(completion_entry(chunk))

    def commit(self, context, data):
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
        if chunk.fill == self.chunk_bytes:
            self.close(chunk)
        return address


def completion_entry(chunk, flags=0):
    return (chunk.context | (flags << 16),
            chunk.address & 0xFFFFFFFF,
            (chunk.address >> 32) | (chunk.records << 16),
            chunk.fill)


def with_phase(entries, log2_size):
    # phase bit set on even passes
    framed = []
    for number, words in enumerate(entries):
        phase = PHASE_BIT if ((number >> log2_size) & 1) == 0 else 0
        framed.append((words[0] | phase,) + tuple(words[1:]))
    return framed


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
        self.config = config
        self.barcodes = barcodes
        self.pairs = pairs
        self.free_entries = list(free_entries)
        self.counters = Counters()
        self.delivery = Delivery(config.chunk_bytes, free_entries)
        self.totals = GlobalCounters()
        self.records = []

    def run(self, beats):
        for beats_of_record in split_records(beats):
            self.totals.records_in += 1
            header = beats_of_record[0].data
            read_id = int.from_bytes(header[4:12], "little")
            body = record_body(self.config, beats_of_record)
            if body is None:
                self.totals.malformed += 1
                self.records.append(RecordResult(len(self.records), read_id, True))
                continue
            self.records.append(self.process(header, body, read_id))
        return self

    def process(self, header, body, read_id):
        config = self.config
        matches = match_indexes(self.barcodes, index_reads(config, body))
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
            result.address = self.delivery.commit(context, result.data)
            self.totals.delivered += 1
        else:
            self.totals.dropped += 1
        self.counters.add(context, (int(outcome == OUT_DELIVERED), int(outcome != OUT_DELIVERED),
                                    int(one_mismatch_read), int(trimmed), q30_bases,
                                    delivered_bases))
        return result

    # results

    def bad_free_entries(self):
        return [entry for entry in self.free_entries
                if free_entry_bad(entry, self.config.chunk_bytes)]

    def events(self):
        # Free-entry events are posted at prefetch time, so their place among
        # counter posts is only known when there are none.
        bad = [free_bad_event(entry) for entry in self.bad_free_entries()]
        if bad and self.counters.events:
            raise ModelError("free-entry events and counter posts in one test")
        return bad + self.counters.events

    def completions(self):
        return self.delivery.completions

    def check_invariants(self):
        totals = self.totals
        if totals.records_in != (totals.malformed + totals.delivered + totals.dropped
                                 + totals.quarantined):
            raise ModelError("global counters do not add up")
        counted = sum(row[0] + row[1] for row in self.counters.rows.values())
        counted += sum((words[1] & 0x3FF) + ((words[1] >> 10) & 0x3FF)
                       for words in self.counters.events)
        if counted != totals.records_in - totals.malformed:
            raise ModelError("context counters do not add up")
