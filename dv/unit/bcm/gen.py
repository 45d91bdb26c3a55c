#!/usr/bin/env python3
"""Script for the barcode match testbench.

Expected matches come from comparing each read with the whole barcode set. A
walk of the written rows must agree with it, and it alone decides for tables
that hold some barcodes in one half table only.
"""

import argparse
import random

import numpy as np

SLOTS = 4
TABLES = 4
HALF_MAX = 6
KEY_W = 12
DATA_W = 27
PAR_W = 4
SLOT_W = DATA_W + PAR_W
MULT = (0x9E3, 0x5A7)
INDEX_SEG = 1
TEMPLATE_SEG = 0

MATCH_NONE, MATCH_ONE, MATCH_AMBIGUOUS, MATCH_UNUSED = 0, 1, 2, 3


class Build:
    def __init__(self, reduced):
        self.bkt_w = 6 if reduced else 10
        self.id_w = 7 if reduced else 11
        self.buckets = 1 << self.bkt_w
        self.quot_w = KEY_W - self.bkt_w
        self.max_barcodes = 128 if reduced else 2048

    def mix(self, choice, key):
        x = (key * MULT[choice]) & 0xFFF
        x ^= x >> 6
        return x & (self.buckets - 1), x >> self.bkt_w

    def slot_data(self, choice, quot, other, ident):
        return (1 | (choice << 1) | (quot << 2) | (other << (2 + self.quot_w))
                | (ident << (14 + self.quot_w)))

    def slot_fields(self, data):
        """(valid, choice, quotient, other half, ID) of a stored slot."""
        return (data & 1, (data >> 1) & 1, (data >> 2) & ((1 << self.quot_w) - 1),
                (data >> (2 + self.quot_w)) & 0xFFF,
                (data >> (14 + self.quot_w)) & ((1 << self.id_w) - 1))


def parity_bits(data):
    bits = 0
    for group in range(PAR_W):
        byte = (data >> (8 * group)) & 0xFF
        bits |= (1 - (bin(byte).count("1") & 1)) << group
    return bits


def slot_bad(stored):
    data = stored & ((1 << DATA_W) - 1)
    return parity_bits(data) != (stored >> DATA_W)


def half_key(bases):
    key = 0
    for pos, base in enumerate(bases):
        key |= int(base) << (2 * pos)
    return key


def split(length):
    return (length + 1) // 2


class Table:
    """One half table: bucket rows of stored slots (data and parity)."""

    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.entries = [[None] * SLOTS for _ in range(build.buckets)]
        empty = parity_bits(0) << DATA_W
        self.stored = [[empty] * SLOTS for _ in range(build.buckets)]

    def insert(self, key, other, ident):
        """Cuckoo insertion; on failure every move is undone."""
        item = (key, other, ident)
        moves = []
        choice = self.rng.randrange(2)
        for _ in range(400):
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

    def remove(self, ident):
        for row in self.entries:
            for slot, entry in enumerate(row):
                if entry is not None and entry[1][2] == ident:
                    row[slot] = None
                    return

    def freeze(self):
        for bucket, row in enumerate(self.entries):
            for slot, entry in enumerate(row):
                if entry is None:
                    data = 0
                else:
                    choice, (key, other, ident) = entry
                    _, quot = self.build.mix(choice, key)
                    data = self.build.slot_data(choice, quot, other, ident)
                self.stored[bucket][slot] = data | (parity_bits(data) << DATA_W)

    def row_data(self, bucket):
        return [s & ((1 << DATA_W) - 1) for s in self.stored[bucket]]

    def row_bad(self, bucket):
        return any(slot_bad(s) for s in self.stored[bucket])


class Run:
    """Barcode sets and tables for one read structure."""

    def __init__(self, build, rng, lengths, counts, close):
        self.build = build
        self.rng = rng
        self.lengths = lengths
        self.sets = []
        self.tables = [Table(build, rng) for _ in range(TABLES)]
        self.one_sided = False
        for read, length in enumerate(lengths):
            self.sets.append(self.make_set(length, counts[read], close))
        self.place()

    def make_set(self, length, count, close):
        seen = set()
        codes = []
        while len(codes) < count:
            if codes and self.rng.random() < close:
                # a neighbour at distance 1 or 2 of an existing barcode
                code = list(self.rng.choice(codes))
                for pos in self.rng.sample(range(length), self.rng.choice((1, 2))):
                    code[pos] = (code[pos] + self.rng.randrange(1, 4)) % 4
                code = tuple(code)
            else:
                code = tuple(self.rng.randrange(4) for _ in range(length))
            if code in seen:
                continue
            seen.add(code)
            codes.append(code)
        return codes

    def place(self):
        # A barcode that does not fit is left out of both tables of its read,
        # as host software would reject it, and IDs stay dense.
        for read, codes in enumerate(self.sets):
            cut = split(self.lengths[read])
            kept = []
            for code in codes:
                ident = len(kept)
                key_a = half_key(code[:cut])
                key_b = half_key(code[cut:])
                if not self.tables[2 * read].insert(key_a, key_b, ident):
                    continue
                if not self.tables[2 * read + 1].insert(key_b, key_a, ident):
                    self.tables[2 * read].remove(ident)
                    continue
                kept.append(code)
            if len(kept) < len(codes):
                print("gen: %d of %d barcodes of a %d-base read did not fit"
                      % (len(codes) - len(kept), len(codes), self.lengths[read]))
            self.sets[read] = kept
        for table in self.tables:
            table.freeze()
        self.arrays = [np.array(codes, dtype=np.int8).reshape(len(codes), length)
                       for codes, length in zip(self.sets, self.lengths)]


def near(codes, bases, nocall):
    """(ID, distance) of every barcode within distance one of the read."""
    if len(codes) == 0:
        return []
    mismatch = (codes != np.array(bases, dtype=np.int8)) | np.array(nocall, dtype=bool)
    dist = np.count_nonzero(mismatch, axis=1)
    return [(int(ident), int(dist[ident])) for ident in np.nonzero(dist <= 1)[0]]


def table_hits(run, read, bases, nocall):
    """(ID, distance) of every counted hit in the stored rows of the read's two
    half tables: distance at most 1 in table A, exactly 1 in table B."""
    build = run.build
    length = len(bases)
    cut = split(length)
    hits = []
    for half in range(2):
        own = range(cut) if half == 0 else range(cut, length)
        rest = range(cut, length) if half == 0 else range(cut)
        if any(nocall[p] for p in own):
            continue
        key = half_key([bases[p] for p in own])
        for choice in range(2):
            bucket, quot = build.mix(choice, key)
            for data in run.tables[2 * read + half].row_data(bucket):
                valid, slot_choice, slot_quot, other, ident = build.slot_fields(data)
                if not valid or slot_choice != choice or slot_quot != quot:
                    continue
                dist = sum(1 for pos, p in enumerate(rest)
                           if nocall[p] or ((other >> (2 * pos)) & 3) != bases[p])
                if dist == 1 or (half == 0 and dist == 0):
                    hits.append((ident, dist))
    return sorted(hits)


def outcome(found):
    if len(found) == 1:
        return (MATCH_ONE, found[0][0], int(found[0][1] == 1))
    if found:
        return (MATCH_AMBIGUOUS, 0, 0)
    return (MATCH_NONE, 0, 0)


class Writer:
    def __init__(self, build, path):
        self.build = build
        self.out = open(path, "w")
        self.records = 0
        self.seq = 0
        self.reports = 0
        self.scrub_reports = 0
        self.reset_scrub()

    def reset_scrub(self):
        self.scrub_pos = 0
        self.scrub_last = [None] * TABLES

    def line(self, *fields):
        self.out.write(" ".join(fields) + "\n")

    def config(self, reads):
        # read structure: template, index reads, template
        types = [TEMPLATE_SEG] + [INDEX_SEG] * reads + [TEMPLATE_SEG]
        word = 0
        for seg, kind in enumerate(types):
            word |= kind << (2 * seg)
        self.line("C", "%x" % len(types), "%x" % word)

    def write_row(self, run, tbl, bucket):
        # a written bucket may be logged by the scrub again
        if self.scrub_last[tbl] == bucket:
            self.scrub_last[tbl] = None
        self.line("W", "%x" % tbl, "%x" % bucket,
                  *("%x" % d for d in run.tables[tbl].row_data(bucket)))

    def write_rows(self, run, only_used=True):
        for tbl, table in enumerate(run.tables):
            for bucket in range(self.build.buckets):
                if only_used and not any(table.row_data(bucket)):
                    continue
                self.write_row(run, tbl, bucket)

    def flip(self, run, tbl, bucket, bit):
        slot, offset = divmod(bit, SLOT_W)
        run.tables[tbl].stored[bucket][slot] ^= 1 << offset
        self.line("F", "%x" % tbl, "%x" % bucket, "%x" % bit)

    def scrub_steps(self, run, steps):
        """Reports of the next scrub steps, each table checking one bucket."""
        found = []
        for _ in range(steps):
            pos = self.scrub_pos
            for tbl in range(TABLES):
                if run.tables[tbl].row_bad(pos) and self.scrub_last[tbl] != pos:
                    self.scrub_last[tbl] = pos
                    found.append((tbl << 10) | pos)
            self.scrub_pos = (pos + 1) % self.build.buckets
        self.scrub_reports += len(found)
        return found

    def scrub(self, run, steps, interval=0):
        found = self.scrub_steps(run, steps)
        self.line("T", "%x" % steps, "%x" % interval, "%x" % len(found),
                  *("%x" % f for f in found))

    def same_frame(self, run, tbl, bucket):
        """A window read and a scrub step of the bucket beside the next lookup."""
        table = run.tables[tbl]
        found = self.scrub_steps(run, 1)
        self.line("M", "%x" % tbl, "%x" % bucket, *("%x" % d for d in table.row_data(bucket)),
                  "%x" % int(table.row_bad(bucket)), "%x" % len(found),
                  *("%x" % f for f in found))

    def read_row(self, run, tbl, bucket):
        table = run.tables[tbl]
        self.line("R", "%x" % tbl, "%x" % bucket, *("%x" % d for d in table.row_data(bucket)),
                  "%x" % int(table.row_bad(bucket)))

    def lookup(self, run, reads, idx_perr):
        """reads: per index read (bases, nocall) or None when absent."""
        halves = [0] * TABLES
        masks = [0] * TABLES
        expect = []
        walked = []
        for read in range(2):
            if read >= len(run.lengths):
                expect.append((MATCH_UNUSED, 0, 0))
                continue
            bases, nocall = reads[read]
            cut = split(len(bases))
            halves[2 * read] = half_key(bases[:cut])
            halves[2 * read + 1] = half_key(bases[cut:])
            masks[2 * read] = sum(1 << p for p in range(cut) if nocall[p])
            masks[2 * read + 1] = sum(1 << p for p in range(len(bases) - cut) if nocall[cut + p])
            from_rows = outcome(table_hits(run, read, bases, nocall))
            walked.append(from_rows)
            if run.one_sided:
                expect.append(from_rows)
            else:
                expect.append(outcome(near(run.arrays[read], bases, nocall)))

        # every bucket read for the record that fails, 1A choice 0 first
        reports = []
        for tbl in range(TABLES):
            if tbl // 2 >= len(run.lengths) or masks[tbl]:
                continue
            for choice in range(2):
                bucket, _ = self.build.mix(choice, halves[tbl])
                if run.tables[tbl].row_bad(bucket):
                    reports.append((tbl << 10) | bucket)
        table_perr = bool(reports)
        self.reports += len(reports)

        # with every barcode in both half tables, the row walk and the set must agree
        if not table_perr:
            assert walked == expect[:len(walked)], (walked, expect)

        check = 0 if table_perr else 1
        self.seq = (self.seq + 1) & 0xFFFF
        fields = ["L"] + ["%x" % h for h in halves] + ["%x" % m for m in masks]
        fields += ["%x" % int(idx_perr), "%x" % self.seq]
        fields += ["%x" % check]
        fields += ["%x" % e[0] for e in expect] + ["%x" % e[1] for e in expect]
        fields += ["%x" % e[2] for e in expect]
        fields += ["%x" % int(idx_perr or table_perr), "%x" % len(reports)]
        fields += ["%x" % r for r in reports]
        self.line(*fields)
        self.records += 1
        return expect


def close_pairs(codes):
    """Pairs of barcodes at distance 1 or 2."""
    if len(codes) < 2:
        return []
    table = np.array(codes, dtype=np.int8)
    pairs = []
    for first in range(len(codes)):
        dist = np.count_nonzero(table[first + 1:] != table[first], axis=1)
        for second in np.nonzero(dist <= 2)[0]:
            pairs.append((first, first + 1 + int(second)))
    return pairs


def make_read(rng, length, codes, pairs, kind):
    nocall = [0] * length
    if not codes or kind == "random":
        return [rng.randrange(4) for _ in range(length)], nocall
    code = list(rng.choice(codes))
    if kind == "sub1":
        pos = rng.randrange(length)
        code[pos] = (code[pos] + rng.randrange(1, 4)) % 4
    elif kind == "nc1":
        nocall[rng.randrange(length)] = 1
    elif kind == "sub2":
        for pos in rng.sample(range(length), 2):
            code[pos] = (code[pos] + rng.randrange(1, 4)) % 4
    elif kind == "nc2":
        for pos in rng.sample(range(length), 2):
            nocall[pos] = 1
    elif kind == "subnc":
        pos_sub, pos_nc = rng.sample(range(length), 2)
        code[pos_sub] = (code[pos_sub] + rng.randrange(1, 4)) % 4
        nocall[pos_nc] = 1
    elif kind == "between" and pairs:
        # between two close barcodes, within distance one of both
        first, second = rng.choice(pairs)
        code = list(codes[first])
        diff = [p for p in range(length) if codes[second][p] != code[p]]
        pos = rng.choice(diff)
        code[pos] = codes[second][pos]
    # the base bits under a no-call are arbitrary
    for pos in range(length):
        if nocall[pos]:
            code[pos] = rng.randrange(4)
    return code, nocall


KINDS = ["exact", "sub1", "nc1", "sub2", "nc2", "subnc", "between", "random"]
WEIGHTS = [25, 25, 12, 8, 6, 6, 10, 8]


def traffic(rng, writer, run, count, source=None, window_reads=0.0):
    """Records of random kinds; reads are drawn from source's barcodes."""
    source = source or run
    pairs = [close_pairs(codes) for codes in source.sets]
    stats = np.zeros((2, 4), dtype=np.int64)
    for _ in range(count):
        reads = []
        for read, length in enumerate(run.lengths):
            kind = rng.choices(KINDS, WEIGHTS)[0]
            reads.append(make_read(rng, length, source.sets[read], pairs[read], kind))
        expect = writer.lookup(run, reads, rng.random() < 0.02)
        for read, (match, _, _) in enumerate(expect):
            stats[read, match] += 1
        if window_reads and rng.random() < window_reads:
            writer.read_row(run, rng.randrange(TABLES), rng.randrange(writer.build.buckets))
    return stats


def directed(rng, writer, run):
    """Corner cases of the matching rule, checked against the rule itself."""
    codes = run.arrays[0]
    length = run.lengths[0]
    dist = np.array([np.count_nonzero(codes != code, axis=1) for code in codes])
    np.fill_diagonal(dist, length)
    alone = [i for i in range(len(codes)) if dist[i].min() >= 3]
    other = [(list(run.sets[1][0]), [0] * run.lengths[1])]
    cases = 0
    for ident in rng.sample(alone, min(20, len(alone))):
        code = list(run.sets[0][ident])
        first, second = rng.sample(range(length), 2)
        one_nc = [int(p == first) for p in range(length)]
        two_nc = [int(p in (first, second)) for p in range(length)]
        sub = list(code)
        sub[first] = (sub[first] + 1) % 4
        for bases, nocall, want in ((code, [0] * length, (MATCH_ONE, ident, 0)),
                                    (code, one_nc, (MATCH_ONE, ident, 1)),
                                    (sub, [0] * length, (MATCH_ONE, ident, 1)),
                                    (code, two_nc, (MATCH_NONE, 0, 0)),
                                    (sub, [int(p == second) for p in range(length)],
                                     (MATCH_NONE, 0, 0))):
            got = writer.lookup(run, [(bases, nocall)] + other, False)
            assert got[0] == want, (got, want)
            cases += 1
    for first, second in rng.sample(close_pairs(run.sets[0]), 20):
        code = list(run.sets[0][first])
        diff = [p for p in range(length) if run.sets[0][second][p] != code[p]]
        code[diff[0]] = run.sets[0][second][diff[0]]
        got = writer.lookup(run, [(code, [0] * length)] + other, False)
        assert got[0][0] == MATCH_AMBIGUOUS, got
        cases += 1
    return cases


def one_sided(rng, writer, build, count):
    """Barcodes held in one half table only. Host software writes raw rows, so
    such a table is legal, and the count follows the rows: an exact read of a
    barcode held only in table B has no match."""
    lengths = [10, 8]
    run = Run(build, rng, lengths, [count, count], 0.0)
    sides = []
    for read in range(2):
        idents = rng.sample(range(len(run.sets[read])), 2 * (len(run.sets[read]) // 3))
        middle = len(idents) // 2
        for ident in idents[:middle]:
            run.tables[2 * read + 1].remove(ident)
        for ident in idents[middle:]:
            run.tables[2 * read].remove(ident)
        sides.append([(ident, "A") for ident in idents[:middle]]
                     + [(ident, "B") for ident in idents[middle:]])
    for table in run.tables:
        table.freeze()
    run.one_sided = True

    # every row is written, so nothing of earlier runs is left
    writer.config(2)
    writer.write_rows(run, only_used=False)
    writer.line("S")

    cases = 0
    for read, length in enumerate(lengths):
        cut = split(length)
        other_read = 1 - read
        single = set(ident for ident, _ in sides[other_read])
        both = [i for i in range(len(run.sets[other_read])) if i not in single]
        for ident, side in rng.sample(sides[read], min(24, len(sides[read]))):
            code = list(run.sets[read][ident])
            pos_a = rng.randrange(cut)
            pos_b = cut + rng.randrange(length - cut)
            sub_a = list(code)
            sub_a[pos_a] = (sub_a[pos_a] + rng.randrange(1, 4)) % 4
            sub_b = list(code)
            sub_b[pos_b] = (sub_b[pos_b] + rng.randrange(1, 4)) % 4
            clean = [0] * length
            nc_a = [int(p == pos_a) for p in range(length)]
            nc_b = [int(p == pos_b) for p in range(length)]
            hit = (MATCH_ONE, ident, 0)
            hit_mm = (MATCH_ONE, ident, 1)
            miss = (MATCH_NONE, 0, 0)
            if side == "A":
                plan = ((code, clean, hit), (sub_b, clean, hit_mm), (code, nc_b, hit_mm),
                        (sub_a, clean, miss), (code, nc_a, miss))
            else:
                plan = ((code, clean, miss), (sub_a, clean, hit_mm), (code, nc_a, hit_mm),
                        (sub_b, clean, miss), (code, nc_b, miss))
            partner = run.sets[other_read][rng.choice(both)]
            for bases, nocall, want in plan:
                reads = [None, None]
                reads[read] = (bases, nocall)
                reads[other_read] = (list(partner), [0] * lengths[other_read])
                counted = dict(table_hits(run, read, bases, nocall))
                if want == miss:
                    assert ident not in counted, (counted, ident)
                else:
                    assert counted.get(ident) == want[2], (counted, want)
                writer.lookup(run, reads, False)
                cases += 1
    writer.line("S")
    stats = traffic(rng, writer, run, 300)
    writer.line("S")
    return cases, stats


def scrub_cases(rng, writer, run):
    """A lookup, a window read and a scrub step on one bucket in one frame,
    the scrub's memory of its last finding, and several bad buckets read by
    one record."""
    build = writer.build
    buckets = build.buckets
    exact = [(list(rng.choice(run.sets[read])), [0] * length)
             for read, length in enumerate(run.lengths)]
    cut = split(run.lengths[0])
    bucket, _ = build.mix(rng.randrange(2), half_key(exact[0][0][:cut]))
    cases = 0

    def move_to(target):
        writer.scrub(run, (target - writer.scrub_pos) % buckets)
        writer.line("S")

    # one frame, with the bucket clean and then bad
    for bad in (False, True):
        move_to(bucket)
        if bad:
            writer.flip(run, 0, bucket, rng.randrange(SLOTS * SLOT_W))
        writer.same_frame(run, 0, bucket)
        writer.lookup(run, exact, False)
        writer.line("S")
        cases += 1

    # a bad bucket is logged once per finding, two bad buckets each pass
    writer.scrub(run, buckets)
    writer.line("S")
    second = (bucket + 1 + rng.randrange(buckets - 1)) % buckets
    writer.flip(run, 0, second, rng.randrange(SLOTS * SLOT_W))
    writer.scrub(run, 2 * buckets)
    writer.line("S")
    cases += 2

    # bad buckets of three tables read by one record, reported in table order
    flipped = [(0, bucket), (0, second)]
    for tbl, choice, code in ((2, 0, exact[1][0]), (1, 1, exact[0][0])):
        cut_tbl = split(len(code))
        key = half_key(code[:cut_tbl] if tbl % 2 == 0 else code[cut_tbl:])
        hit, _ = build.mix(choice, key)
        writer.flip(run, tbl, hit, rng.randrange(SLOTS * SLOT_W))
        flipped.append((tbl, hit))
    writer.lookup(run, exact, False)
    writer.line("S")
    cases += 1

    # repaired buckets are clean, and a bucket upset again after its write is
    # logged again
    for tbl, hit in flipped:
        run.tables[tbl].freeze()
        writer.write_row(run, tbl, hit)
    writer.line("S")
    writer.flip(run, 0, bucket, rng.randrange(SLOTS * SLOT_W))
    writer.scrub(run, buckets, 2)
    writer.line("S")
    run.tables[0].freeze()
    writer.write_row(run, 0, bucket)
    writer.line("S")
    cases += 2
    return cases


def dropped_reports(rng, writer, run):
    """Every bucket of an exact record is bad, and the same record follows 4
    cycles later, before the first one's 8 reports are out. The reports that
    the second replaces must be counted as dropped."""
    build = writer.build
    exact = [(list(rng.choice(run.sets[read])), [0] * length)
             for read, length in enumerate(run.lengths)]
    flipped = set()
    for tbl in range(TABLES):
        code = exact[tbl // 2][0]
        cut = split(len(code))
        key = half_key(code[:cut] if tbl % 2 == 0 else code[cut:])
        for choice in range(2):
            hit, _ = build.mix(choice, key)
            if (tbl, hit) not in flipped:
                writer.flip(run, tbl, hit, rng.randrange(SLOTS * SLOT_W))
                flipped.add((tbl, hit))
    writer.line("S")
    writer.lookup(run, exact, False)
    writer.line("P")
    writer.lookup(run, exact, False)
    writer.line("D")
    for tbl, hit in sorted(flipped):
        run.tables[tbl].freeze()
        writer.write_row(run, tbl, hit)
    writer.line("S")
    return 1


def write_meets_scrub(rng, writer, build):
    """A window write of a bad bucket in the cycle of the scrub step that
    checks it. The step can read the bucket before or after the write, so its
    report of that bucket is optional. A bad bucket of table 0 at the same
    index is reported by that step in either case, which shows that the step
    checked the index."""
    run = Run(build, rng, [10, 8], [min(build.max_barcodes, 64)] * 2, 0.0)
    writer.config(2)
    writer.write_rows(run, only_used=False)
    writer.line("S")
    cases = 0
    for _ in range(4):
        bucket = rng.randrange(build.buckets)
        writer.scrub(run, (bucket - writer.scrub_pos) % build.buckets)
        writer.line("S")
        writer.flip(run, 0, bucket, rng.randrange(SLOTS * SLOT_W))
        writer.flip(run, 1, bucket, rng.randrange(SLOTS * SLOT_W))
        writer.line("S")
        found = writer.scrub_steps(run, 1)
        optional = (1 << 10) | bucket
        if found != [bucket, optional]:
            raise RuntimeError("scrub step at %d found %s" % (bucket, found))
        found.remove(optional)
        run.tables[1].freeze()
        if writer.scrub_last[1] == bucket:
            writer.scrub_last[1] = None
        writer.line("X", "1", "%x" % bucket, *("%x" % d for d in run.tables[1].row_data(bucket)),
                    "%x" % len(found), *("%x" % f for f in found), "%x" % optional)
        writer.read_row(run, 1, bucket)
        writer.line("S")

        # the rewritten bucket is clean on the next pass, and an upset after
        # the write is logged again
        writer.scrub(run, build.buckets)
        writer.line("S")
        writer.flip(run, 1, bucket, rng.randrange(SLOTS * SLOT_W))
        writer.scrub(run, build.buckets)
        writer.line("S")
        for tbl in (0, 1):
            run.tables[tbl].freeze()
            writer.write_row(run, tbl, bucket)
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
    writer = Writer(build, args.out)
    full = build.max_barcodes
    totals = np.zeros((2, 4), dtype=np.int64)

    # empty tables after the sweep, first and last rows included
    writer.config(2)
    empty = Run(build, rng, [8, 8], [0, 0], 0.0)
    for tbl in range(TABLES):
        for bucket in (0, build.buckets - 1):
            writer.read_row(empty, tbl, bucket)
    totals += traffic(rng, writer, Run(build, rng, [8, 8], [0, 0], 0.0), 40)
    writer.line("S")

    # two index reads of 10 and 8 bases, full sets with close neighbours
    run = Run(build, rng, [10, 8], [full, full * 3 // 4], 0.15)
    writer.write_rows(run)
    writer.line("S")
    for tbl in range(TABLES):
        for bucket in rng.sample(range(build.buckets), 8):
            writer.read_row(run, tbl, bucket)
    writer.line("S")
    print("gen: %d directed records" % directed(rng, writer, run))
    writer.line("S")
    totals += traffic(rng, writer, run, 3000, window_reads=0.05)
    writer.line("S")

    # upsets in stored slots, found by lookups, window reads and two scrub
    # passes under traffic, then repaired
    hot = []
    for _ in range(6):
        read = rng.randrange(2)
        code = rng.choice(run.sets[read])
        half = rng.randrange(2)
        cut = split(run.lengths[read])
        key = half_key(code[:cut] if half == 0 else code[cut:])
        tbl = 2 * read + half
        bucket, _ = build.mix(rng.randrange(2), key)
        writer.flip(run, tbl, bucket, rng.randrange(SLOTS * SLOT_W))
        hot.append((tbl, bucket))
    writer.line("S")
    writer.scrub(run, 2 * build.buckets)
    totals += traffic(rng, writer, run, 600, window_reads=0.02)
    for tbl, bucket in hot:
        writer.read_row(run, tbl, bucket)
    writer.line("S")
    for tbl, bucket in hot:
        run.tables[tbl].freeze()
        writer.write_row(run, tbl, bucket)
        writer.read_row(run, tbl, bucket)
    writer.line("S")
    writer.scrub(run, build.buckets, 1)
    totals += traffic(rng, writer, run, 400)
    writer.line("S")
    print("gen: %d scrub and report cases" % scrub_cases(rng, writer, run))
    print("gen: %d dropped report cases" % dropped_reports(rng, writer, run))
    totals += traffic(rng, writer, run, 40)

    # reset with records in flight; the sweep leaves every table empty
    writer.line("Z")
    writer.reset_scrub()
    swept = Run(build, rng, [10, 8], [0, 0], 0.0)
    writer.config(2)
    for tbl in range(TABLES):
        for bucket in [0, build.buckets - 1] + rng.sample(range(build.buckets), 4):
            writer.read_row(swept, tbl, bucket)
    writer.line("S")
    writer.scrub(swept, build.buckets // 2, 3)
    totals += traffic(rng, writer, swept, 200, source=run)
    writer.line("S")

    # one index read of 7 bases, closer sets
    run = Run(build, rng, [7], [min(full, 900)], 0.35)
    writer.config(1)
    writer.write_rows(run)
    writer.line("S")
    writer.scrub(run, build.buckets)
    totals += traffic(rng, writer, run, 1500, window_reads=0.03)
    writer.line("S")

    # shortest and longest index reads, every row rewritten
    run = Run(build, rng, [6, 12], [min(full, 300), full], 0.25)
    writer.config(2)
    writer.write_rows(run, only_used=False)
    writer.line("S")
    totals += traffic(rng, writer, run, 2000, window_reads=0.02)
    writer.line("S")

    # no index read
    writer.config(0)
    totals += traffic(rng, writer, Run(build, rng, [], [], 0.0), 50)
    writer.line("S")

    # barcodes in one half table only
    cases, stats = one_sided(rng, writer, build, min(full, 96))
    totals += stats
    print("gen: %d one-sided records" % cases)
    print("gen: %d window writes in a scrub step's cycle" % write_meets_scrub(rng, writer, build))
    writer.line("E")
    writer.out.close()

    print("gen: %d records, %d lookup reports, %d scrub reports" % (writer.records, writer.reports,
                                                                 writer.scrub_reports))
    print("gen: per index read (none, one, ambiguous, unused):")
    for read in range(2):
        print("gen:   read %d %s" % (read + 1, totals[read].tolist()))


if __name__ == "__main__":
    main()
