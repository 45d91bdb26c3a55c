#!/usr/bin/env python3
"""Script for the pair table testbench.

Expected samples come from a dictionary of the placed pairs, not from a walk
of the buckets.
"""

import argparse
import random

SLOTS = 7
TEMPLATE_SEG = 0
INDEX_SEG = 1

MATCH_NONE, MATCH_ONE, MATCH_AMBIGUOUS, MATCH_UNUSED = 0, 1, 2, 3
ROUTE_SAMPLE, ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR = 0, 1, 2, 3


class Build:
    def __init__(self, reduced):
        self.id_w = 7 if reduced else 11
        self.key_w = 2 * self.id_w
        self.bkt_w = 6 if reduced else 10
        self.buckets = 1 << self.bkt_w
        self.sample_w = 8 if reduced else 12
        self.samples = 1 << self.sample_w
        self.quot_w = self.key_w - self.bkt_w
        self.data_w = 2 + self.quot_w + self.sample_w + 4
        self.par_w = (self.data_w + 7) // 8
        self.slot_w = self.data_w + self.par_w
        mask = (1 << self.key_w) - 1
        self.mult = (0x2C9277 & mask, 0x1A3E5B & mask)
        self.ctx_undet = self.samples
        self.ctx_quar = self.samples + 1

    def mix(self, choice, key):
        mask = (1 << self.key_w) - 1
        x = (key * self.mult[choice]) & mask
        x ^= x >> (self.key_w // 2)
        return x & (self.buckets - 1), x >> self.bkt_w

    def slot_data(self, choice, quot, sample, profile):
        return (1 | (choice << 1) | (quot << 2) | (sample << (2 + self.quot_w))
                | (profile << (2 + self.quot_w + self.sample_w)))

    def parity_bits(self, data):
        bits = 0
        for group in range(self.par_w):
            byte = (data >> (8 * group)) & 0xFF
            bits |= (1 - (bin(byte).count("1") & 1)) << group
        return bits

    def slot_bad(self, stored):
        data = stored & ((1 << self.data_w) - 1)
        return self.parity_bits(data) != (stored >> self.data_w)


class PairTable:
    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.entries = [[None] * SLOTS for _ in range(build.buckets)]
        self.stored = None
        self.samples = {}

    def insert(self, key, sample, profile):
        """Cuckoo insertion; on failure every move is undone."""
        item = (key, sample, profile)
        moves = []
        choice = self.rng.randrange(2)
        for _ in range(500):
            for attempt in (choice, 1 - choice):
                bucket, _ = self.build.mix(attempt, item[0])
                row = self.entries[bucket]
                if None in row:
                    slot = row.index(None)
                    moves.append((bucket, slot, None))
                    row[slot] = (attempt, item)
                    return True
            choice = self.rng.randrange(2)
            bucket, _ = self.build.mix(choice, item[0])
            victim = self.rng.randrange(SLOTS)
            old = self.entries[bucket][victim]
            moves.append((bucket, victim, old))
            self.entries[bucket][victim] = (choice, item)
            item = old[1]
            choice = 1 - old[0]
        for bucket, slot, old in reversed(moves):
            self.entries[bucket][slot] = old
        return False

    def freeze(self):
        build = self.build
        self.stored = []
        self.samples = {}
        for row in self.entries:
            stored_row = []
            for entry in row:
                if entry is None:
                    data = 0
                else:
                    choice, (key, sample, profile) = entry
                    _, quot = build.mix(choice, key)
                    data = build.slot_data(choice, quot, sample, profile)
                    self.samples.setdefault(key, []).append((sample, profile))
                stored_row.append(data | (build.parity_bits(data) << build.data_w))
            self.stored.append(stored_row)

    def row_data(self, bucket):
        return [s & ((1 << self.build.data_w) - 1) for s in self.stored[bucket]]

    def row_bad(self, bucket):
        return any(self.build.slot_bad(s) for s in self.stored[bucket])


class Writer:
    def __init__(self, build, path, rng):
        self.build = build
        self.rng = rng
        self.out = open(path, "w")
        self.records = 0
        self.seq = 0
        self.reads = 2
        self.undet_profile = 0
        self.reports = 0
        self.scrub_reports = 0
        self.reset_scrub()

    def reset_scrub(self):
        self.scrub_pos = 0
        self.scrub_last = None

    def line(self, *fields):
        self.out.write(" ".join(fields) + "\n")

    def config(self, reads, undet_profile):
        self.reads = reads
        self.undet_profile = undet_profile
        types = [TEMPLATE_SEG] + [INDEX_SEG] * reads + [TEMPLATE_SEG]
        word = 0
        for seg, kind in enumerate(types):
            word |= kind << (2 * seg)
        self.line("C", "%x" % len(types), "%x" % word, "%x" % undet_profile)

    def write_row(self, table, bucket):
        # a written bucket may be logged by the scrub again
        if self.scrub_last == bucket:
            self.scrub_last = None
        self.line("W", "%x" % bucket, *("%x" % d for d in table.row_data(bucket)))

    def write_rows(self, table, only_used=True):
        for bucket in range(self.build.buckets):
            if only_used and not any(table.row_data(bucket)):
                continue
            self.write_row(table, bucket)

    def flip(self, table, bucket, bit):
        slot, offset = divmod(bit, self.build.slot_w)
        table.stored[bucket][slot] ^= 1 << offset
        self.line("F", "%x" % bucket, "%x" % bit)

    def scrub_steps(self, table, steps):
        found = []
        for _ in range(steps):
            pos = self.scrub_pos
            if table.row_bad(pos) and self.scrub_last != pos:
                self.scrub_last = pos
                found.append(pos)
            self.scrub_pos = (pos + 1) % self.build.buckets
        self.scrub_reports += len(found)
        return found

    def scrub(self, table, steps, interval=0):
        found = self.scrub_steps(table, steps)
        self.line("T", "%x" % steps, "%x" % interval, "%x" % len(found),
                  *("%x" % f for f in found))

    def same_frame(self, table, bucket):
        """A window read and a scrub step of the bucket beside the next record."""
        found = self.scrub_steps(table, 1)
        self.line("M", "%x" % bucket, *("%x" % d for d in table.row_data(bucket)),
                  "%x" % int(table.row_bad(bucket)), "%x" % len(found),
                  *("%x" % f for f in found))

    def read_row(self, table, bucket):
        self.line("R", "%x" % bucket, *("%x" % d for d in table.row_data(bucket)),
                  "%x" % int(table.row_bad(bucket)))

    def record(self, table, matches, ids, one_mm, bcm_perr):
        build = self.build
        key = (ids[0] << build.id_w) | (ids[1] if self.reads == 2 else 0)
        bad = [build.mix(choice, key)[0] for choice in range(2)]
        bad = [bucket for bucket in bad if table.row_bad(bucket)]
        used = [m for m in matches if m != MATCH_UNUSED]
        hits = table.samples.get(key, [])
        if MATCH_AMBIGUOUS in used:
            route = ROUTE_AMBIGUOUS
        elif MATCH_NONE in used or not used:
            route = ROUTE_NO_MATCH
        elif len(hits) == 1:
            route = ROUTE_SAMPLE
        else:
            route = ROUTE_UNKNOWN_PAIR
        # pair buckets count only when both index reads matched
        lookup = route in (ROUTE_SAMPLE, ROUTE_UNKNOWN_PAIR)
        reports = bad if lookup else []
        table_perr = bool(reports)
        self.reports += len(reports)
        perr = bcm_perr or table_perr
        if perr:
            ctx, profile = build.ctx_quar, self.undet_profile
        elif route == ROUTE_SAMPLE:
            ctx, profile = hits[0]
        else:
            ctx, profile = build.ctx_undet, self.undet_profile
        mm = int(route == ROUTE_SAMPLE and any(one_mm) and not perr)
        halves = self.rng.getrandbits(48)
        self.seq = (self.seq + 1) & 0xFFFF
        # with a table parity error the hit count is not defined
        check_route = 0 if table_perr else 1
        fields = ["P"] + ["%x" % m for m in matches] + ["%x" % i for i in ids]
        fields += ["%x" % b for b in one_mm]
        fields += ["%x" % int(bcm_perr), "%x" % self.seq, "%012x" % halves]
        fields += ["%x" % check_route, "%x" % ctx, "%x" % profile, "%x" % route, "%x" % mm]
        fields += ["%x" % int(perr), "%x" % len(reports)] + ["%x" % r for r in reports]
        self.line(*fields)
        self.records += 1
        return route


def make_pairs(build, rng, reads, count):
    pairs = set()
    while len(pairs) < count:
        id1 = rng.randrange(1 << build.id_w)
        id2 = rng.randrange(1 << build.id_w) if reads == 2 else 0
        pairs.add((id1 << build.id_w) | id2)
    return sorted(pairs, key=lambda _: rng.random())


def load(build, rng, reads, count, duplicates):
    table = PairTable(build, rng)
    keys = []
    for key in make_pairs(build, rng, reads, count):
        if table.insert(key, rng.randrange(build.samples), rng.randrange(16)):
            keys.append(key)
    # a pair stored twice is found twice, which is an unknown pair
    for key in rng.sample(keys, duplicates):
        table.insert(key, rng.randrange(build.samples), rng.randrange(16))
    table.freeze()
    return table, keys


def traffic(rng, writer, table, keys, count, window_reads=0.0):
    build = writer.build
    routes = [0] * 4
    for _ in range(count):
        pick = rng.random()
        if writer.reads == 0:
            matches = [MATCH_UNUSED, MATCH_UNUSED]
            ids = [0, 0]
        else:
            if pick < 0.6 and keys:
                key = rng.choice(keys)
            else:
                key = rng.getrandbits(build.key_w)
            ids = [key >> build.id_w, key & ((1 << build.id_w) - 1)]
            matches = [MATCH_ONE, MATCH_ONE]
            if rng.random() < 0.2:
                matches[rng.randrange(writer.reads)] = rng.choice((MATCH_NONE, MATCH_AMBIGUOUS))
            if rng.random() < 0.1:
                # both reads fail; ambiguity is reported ahead of no match
                matches = rng.sample((MATCH_NONE, MATCH_AMBIGUOUS), 2)
            if writer.reads == 1:
                matches[1] = MATCH_UNUSED
                ids[1] = rng.getrandbits(build.id_w) if rng.random() < 0.3 else 0
        for read in range(2):
            if matches[read] != MATCH_ONE:
                ids[read] = 0 if rng.random() < 0.7 else ids[read]
        one_mm = [int(m == MATCH_ONE and rng.random() < 0.25) for m in matches]
        route = writer.record(table, matches, ids, one_mm, rng.random() < 0.02)
        routes[route] += 1
        if window_reads and rng.random() < window_reads:
            writer.read_row(table, rng.randrange(build.buckets))
    return routes


def scrub_cases(rng, writer, table, keys):
    """A record, a window read and a scrub step on one bucket in one frame,
    the scrub's memory of its last finding, and both buckets of a record
    bad."""
    build = writer.build
    buckets = build.buckets
    samples = [key for key in keys if len(table.samples.get(key, [])) == 1]
    key = rng.choice(samples)
    ids = [key >> build.id_w, key & ((1 << build.id_w) - 1)]
    both = [MATCH_ONE, MATCH_ONE]
    choice = rng.randrange(2)
    bucket = build.mix(choice, key)[0]
    other = build.mix(1 - choice, key)[0]
    cases = 0

    def move_to(target):
        writer.scrub(table, (target - writer.scrub_pos) % buckets)
        writer.line("S")

    # one frame, with the bucket clean and then bad
    for bad in (False, True):
        move_to(bucket)
        if bad:
            writer.flip(table, bucket, rng.randrange(SLOTS * build.slot_w))
        writer.same_frame(table, bucket)
        writer.record(table, both, ids, [0, 0], False)
        writer.line("S")
        cases += 1

    # logged once, then a second bad bucket makes both come back every pass
    writer.scrub(table, buckets)
    writer.line("S")
    flipped = [bucket]
    if other != bucket:
        writer.flip(table, other, rng.randrange(SLOTS * build.slot_w))
        flipped.append(other)
    writer.scrub(table, 2 * buckets)
    writer.line("S")
    cases += 2

    # both buckets of the record bad, choice 0 reported first
    writer.record(table, both, ids, [0, 0], False)
    writer.line("S")
    cases += 1

    # repaired, then upset again after the write and logged again
    table.freeze()
    for hit in flipped:
        writer.write_row(table, hit)
    writer.line("S")
    writer.flip(table, bucket, rng.randrange(SLOTS * build.slot_w))
    writer.scrub(table, buckets, 2)
    writer.line("S")
    table.freeze()
    writer.write_row(table, bucket)
    writer.line("S")
    cases += 2
    return cases


def write_meets_scrub(rng, writer, table):
    """A window write of a bad bucket in the cycle of the scrub step that
    checks it. The step can read the bucket before or after the write, so its
    report of that bucket is optional. The bad bucket in front of it is
    reported by the step before, which shows where the steps are."""
    buckets = writer.build.buckets
    cases = 0
    for _ in range(4):
        bucket = 1 + rng.randrange(buckets - 1)
        writer.scrub(table, (bucket - 1 - writer.scrub_pos) % buckets)
        writer.line("S")
        writer.flip(table, bucket - 1, rng.randrange(SLOTS * writer.build.slot_w))
        writer.flip(table, bucket, rng.randrange(SLOTS * writer.build.slot_w))
        writer.line("S")
        writer.scrub(table, 1)
        writer.line("S")
        found = writer.scrub_steps(table, 1)
        if found != [bucket]:
            raise RuntimeError("scrub step at %d found %s" % (bucket, found))
        table.freeze()
        if writer.scrub_last == bucket:
            writer.scrub_last = None
        writer.line("X", "%x" % bucket, *("%x" % d for d in table.row_data(bucket)), "%x" % bucket)
        writer.write_row(table, bucket - 1)
        writer.read_row(table, bucket)
        writer.line("S")

        # the rewritten bucket is clean on the next pass, and an upset after
        # the write is logged again
        writer.scrub(table, buckets)
        writer.line("S")
        writer.flip(table, bucket, rng.randrange(SLOTS * writer.build.slot_w))
        writer.scrub(table, buckets)
        writer.line("S")
        table.freeze()
        writer.write_row(table, bucket)
        writer.line("S")
        cases += 1
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    build = Build(args.reduced)
    writer = Writer(build, args.out, rng)
    capacity = build.buckets * SLOTS
    routes = [0] * 4

    def add(counts):
        for route in range(4):
            routes[route] += counts[route]

    # empty table after the sweep
    writer.config(2, 5)
    empty, _ = load(build, rng, 2, 0, 0)
    for bucket in (0, build.buckets - 1):
        writer.read_row(empty, bucket)
    add(traffic(rng, writer, empty, [], 40))
    writer.line("S")

    # two index reads, table at about 60 percent
    table, keys = load(build, rng, 2, capacity * 6 // 10, 20)
    writer.write_rows(table)
    writer.line("S")
    for bucket in rng.sample(range(build.buckets), 16):
        writer.read_row(table, bucket)
    writer.line("S")
    add(traffic(rng, writer, table, keys, 3000, window_reads=0.05))
    writer.line("S")

    # upsets, found by lookups and window reads, then repaired
    hot = []
    for _ in range(6):
        key = rng.choice(keys)
        bucket, _ = build.mix(rng.randrange(2), key)
        writer.flip(table, bucket, rng.randrange(SLOTS * build.slot_w))
        hot.append(bucket)
    writer.line("S")
    writer.scrub(table, 2 * build.buckets)
    add(traffic(rng, writer, table, keys, 600, window_reads=0.02))
    for bucket in hot:
        writer.read_row(table, bucket)
    writer.line("S")
    table.freeze()
    for bucket in hot:
        writer.write_row(table, bucket)
        writer.read_row(table, bucket)
    writer.line("S")
    writer.scrub(table, build.buckets, 1)
    add(traffic(rng, writer, table, keys, 400))
    writer.line("S")
    print("gen: %d scrub and report cases" % scrub_cases(rng, writer, table, keys))
    add(traffic(rng, writer, table, keys, 40))

    # reset with records in flight; the sweep leaves the table empty
    writer.line("Z")
    writer.reset_scrub()
    writer.config(2, 9)
    for bucket in [0, build.buckets - 1] + rng.sample(range(build.buckets), 8):
        writer.read_row(empty, bucket)
    writer.line("S")
    writer.scrub(empty, build.buckets // 2, 3)
    add(traffic(rng, writer, empty, keys, 200))
    writer.line("S")

    # one index read, every row rewritten
    table, keys = load(build, rng, 1, min(capacity // 2, 1 << build.id_w), 4)
    writer.config(1, 3)
    writer.write_rows(table, only_used=False)
    writer.line("S")
    writer.scrub(table, build.buckets)
    add(traffic(rng, writer, table, keys, 1500, window_reads=0.03))
    writer.line("S")

    # no index read
    writer.config(0, 12)
    add(traffic(rng, writer, table, keys, 100))
    writer.line("S")
    print("gen: %d window writes in a scrub step's cycle" % write_meets_scrub(rng, writer, table))
    writer.line("E")
    writer.out.close()
    print("gen: %d records, %d lookup reports, %d scrub reports"
          % (writer.records, writer.reports, writer.scrub_reports))
    print("gen: routes (sample, no match, ambiguous, unknown pair): %s" % routes)


if __name__ == "__main__":
    main()
