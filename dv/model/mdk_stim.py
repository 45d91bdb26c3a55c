from dataclasses import dataclass

import numpy as np

from mdk_model import BEAT_BYTES, INDEX, KEEP_ALL, MAGIC, SKIP, TEMPLATE, UMI, VERSION, Beat

MALFORMED_KINDS = ("magic", "version", "count", "keep_header", "keep_body", "keep_last",
                   "early_tlast", "header_only", "late_tlast", "overlong")


# base calls

def calls(bases, qualities):
    return ((np.asarray(qualities, dtype=np.uint8) << 2)
            | (np.asarray(bases, dtype=np.uint8) & 3)).astype(np.uint8)


def random_calls(rng, count, quality_low=2, quality_high=41, nocall_rate=0.0):
    bases = rng.integers(0, 4, count)
    qualities = rng.integers(quality_low, quality_high + 1, count)
    qualities[rng.random(count) < nocall_rate] = 0
    return calls(bases, qualities)


def make_nocall(rng, read, position):
    # a no-call keeps random base bits, which must be ignored
    read[position] = int(rng.integers(0, 4))


def base_at(rng, avoid):
    return int((avoid + rng.integers(1, 4)) % 4)


# barcode sets

def distance(first, second):
    return sum(1 for a, b in zip(first, second) if a != b)


def random_barcodes(rng, length, count, min_distance=3, avoid=()):
    chosen = []
    for _ in range(200 * count):
        if len(chosen) == count:
            break
        candidate = tuple(int(base) for base in rng.integers(0, 4, length))
        if all(distance(candidate, other) >= min_distance for other in chosen + list(avoid)):
            chosen.append(candidate)
    if len(chosen) < count:
        raise ValueError("cannot find %d barcodes of %d bases" % (count, length))
    return chosen


def neighbour(rng, barcode, changes):
    result = list(barcode)
    for position in rng.choice(len(barcode), changes, replace=False):
        result[position] = base_at(rng, result[position])
    return tuple(result)


def halfway(rng, first, second):
    differing = [position for position in range(len(first)) if first[position] != second[position]]
    result = list(first)
    position = differing[int(rng.integers(len(differing)))]
    result[position] = second[position]
    return tuple(result)


# index reads with planted errors

def index_calls(rng, barcode, case, quality_low=30, quality_high=41):
    length = len(barcode)
    length_a = (length + 1) // 2
    read = calls(barcode, rng.integers(quality_low, quality_high + 1, length))
    half_a = list(range(length_a))
    half_b = list(range(length_a, length))
    if case == "mismatch_a":
        position = int(rng.choice(half_a))
        read[position] = (read[position] & 0xFC) | base_at(rng, barcode[position])
    elif case == "mismatch_b":
        position = int(rng.choice(half_b))
        read[position] = (read[position] & 0xFC) | base_at(rng, barcode[position])
    elif case == "nocall_a":
        make_nocall(rng, read, int(rng.choice(half_a)))
    elif case == "nocall_b":
        make_nocall(rng, read, int(rng.choice(half_b)))
    elif case == "nocalls_same_half":
        half = half_a if rng.integers(2) else half_b
        for position in rng.choice(half, 2, replace=False):
            make_nocall(rng, read, int(position))
    elif case == "nocalls_both_halves":
        make_nocall(rng, read, int(rng.choice(half_a)))
        make_nocall(rng, read, int(rng.choice(half_b)))
    elif case == "two_mismatches":
        for position in rng.choice(length, 2, replace=False):
            read[position] = (read[position] & 0xFC) | base_at(rng, barcode[position])
    elif case == "random":
        read = random_calls(rng, length, quality_low, quality_high)
    elif case != "exact":
        raise ValueError(case)
    return read


# template reads

@dataclass
class ReadPlan:
    quality_low: int = 25
    quality_high: int = 41
    nocall_rate: float = 0.0
    adapter_start: int = None
    adapter_mismatches: int = 0


def template_calls(rng, length, plan, adapter):
    read = random_calls(rng, length, plan.quality_low, plan.quality_high, plan.nocall_rate)
    start = plan.adapter_start
    if start is None or not adapter.bases or start >= length:
        return read
    overlap = min(len(adapter.bases), length - start)
    adapter_bases = np.asarray(adapter.bases[:overlap], dtype=np.uint8)
    read[start:start + overlap] = (read[start:start + overlap] & 0xFC) | adapter_bases
    for position in rng.choice(overlap, min(plan.adapter_mismatches, overlap), replace=False):
        spot = start + int(position)
        read[spot] = (read[spot] & 0xFC) | base_at(rng, int(read[spot]) & 3)
    return read


def build_body(rng, config, indexes, plans):
    parts = []
    for kind, _, length, number in config.layout():
        if kind == TEMPLATE:
            adapter = config.adapters[(config.adapter_sel >> number) & 1]
            parts.append(template_calls(rng, length, plans[number], adapter))
        elif kind == INDEX:
            parts.append(np.asarray(indexes[number], dtype=np.uint8))
        elif kind == UMI:
            parts.append(random_calls(rng, length))
        elif kind == SKIP:
            parts.append(random_calls(rng, length, 2, 41, 0.05))
    return np.concatenate(parts).astype(np.uint8)


# records and beats

def header_bytes(rng, base_count, read_id, magic=MAGIC, version=VERSION):
    filler = rng.integers(0, 256, 20, dtype=np.uint8).tobytes()
    return (bytes([magic, version]) + base_count.to_bytes(2, "little")
            + read_id.to_bytes(8, "little") + filler)


def record_beats(header, body):
    data = header + bytes(body)
    data += bytes(-len(data) % BEAT_BYTES)
    count = len(data) // BEAT_BYTES
    return [Beat(data[BEAT_BYTES * number:BEAT_BYTES * (number + 1)], KEEP_ALL, number == count - 1)
            for number in range(count)]


def corrupt(rng, beats, kind):
    beats = list(beats)
    header = bytearray(beats[0].data)
    if kind == "magic":
        header[0] ^= int(rng.integers(1, 256))
    elif kind == "version":
        header[1] ^= int(rng.integers(1, 256))
    elif kind == "count":
        count = int.from_bytes(header[2:4], "little")
        count = (count + int(rng.choice([-1, 1, 32, -40]))) & 0xFFFF
        header[2:4] = count.to_bytes(2, "little")
    beats[0] = beats[0]._replace(data=bytes(header))
    if kind.startswith("keep"):
        number = {"keep_header": 0, "keep_last": len(beats) - 1}.get(
            kind, int(rng.integers(1, len(beats) - 1)))
        hole = KEEP_ALL & ~(1 << int(rng.integers(32)))
        beats[number] = beats[number]._replace(keep=hole)
    elif kind == "early_tlast":
        beats = beats[:int(rng.integers(1, len(beats)))]
    elif kind == "header_only":
        beats = beats[:1]
    elif kind in ("late_tlast", "overlong"):
        extra = 1 if kind == "late_tlast" else 34 - len(beats) + int(rng.integers(0, 4))
        beats += [Beat(rng.integers(0, 256, BEAT_BYTES, dtype=np.uint8).tobytes(), KEEP_ALL, False)
                  for _ in range(extra)]
    beats = [beat._replace(last=False) for beat in beats]
    beats[-1] = beats[-1]._replace(last=True)
    return beats

