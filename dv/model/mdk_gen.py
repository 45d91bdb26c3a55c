#!/usr/bin/env python3

import argparse
import os
import sys

import numpy as np

from mdk_model import (BEAT_BYTES, DROP, ERR_WRITE_RESPONSE, EVT_DRAIN_DONE, FLAG, INDEX, SKIP,
                       SPACE_ENTRIES, TEMPLATE, UMI, UNDETERMINED, UNKNOWN_FIELD, Adapter, Block,
                       SIZE_KEPT, Counters, Profile, RingIndices, RunConfig, SpaceSaving,
                       counter_event, index_reads, pair_key, record_body,
                       ring_after, split_records, with_phase)
from mdk_stim import (MALFORMED_KINDS, ReadPlan, corrupt, halfway, header_bytes, index_calls,
                      neighbour, random_barcodes, record_beats, build_body)
from mdk_tables import (BUILDS, PAIR_SLOTS, BarcodeTables, PairTable, buckets_read,
                        half_lengths, pack_bases)

KINDS = ("smoke", "match", "actions", "chunks", "backpressure", "malformed", "freering",
         "rings", "reset", "throughput12", "throughput4", "throughput32", "throughput_mix",
         "prefetch_upset", "context_upset",
         "counter_upset", "bucket_upset", "flush", "ring_full", "write_error", "space_saving",
         "drain", "ring_retry", "ring_taken", "tracker_full", "ring_offset", "read_error",
         "space_upset", "parity_malformed", "ring_load", "tracker_limit", "space_collide",
         "sweep_meet", "idle_meet", "run_stop", "window_meet",
         "flush_meet", "drain_meet", "command_rules", "counter_pair", "cpl_queue_fill",
         "ring_store_pair", "write_error_open", "parity_open", "write_error_contexts",
         "records_limit",
         "ring_setup", "drain_posts")
SCRUB_TIMING_KINDS = ("scrub_interval", "scrub_prefetch_traffic")

# cycles allowed past a full scrub pass for the read, the check and the report
SCRUB_SLACK = 32
RUN_DECIMAL = ("wlat_min", "wlat_max", "rlat_min", "rlat_max", "ready_pct", "gap_pct",
               "bresp_err_at", "rresp_err_at", "cons_delay", "cpl_cons_delay", "watchdog")
CHUNK_CODES = {4: 0, 16: 1, 64: 2}

MIXED_CASES = {"exact": 0.82, "mismatch_a": 0.04, "mismatch_b": 0.04, "nocall_a": 0.03,
               "nocall_b": 0.03, "two_mismatches": 0.02, "random": 0.02}
MATCH_CASES = {"exact": 0.22, "mismatch_a": 0.12, "mismatch_b": 0.12, "nocall_a": 0.1,
               "nocall_b": 0.1, "nocalls_same_half": 0.07, "nocalls_both_halves": 0.07,
               "two_mismatches": 0.08, "random": 0.04, "halfway": 0.04, "close": 0.04}


# register map

REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_CMD = 0x010
REG_CHUNK_SIZE = 0x014
REG_UNDET_PROFILE = 0x018
REG_ADAPTER_SEL = 0x01C
REG_IRQ_ENABLE = 0x024
REG_IRQ_COUNT = 0x028
REG_IRQ_TIMEOUT = 0x02C
REG_RS_COUNT = 0x040
REG_RS_SEG0 = 0x044
REG_PROFILE0 = 0x080
REG_ADAPTER0 = 0x100
REG_CPL_RING = 0x140
REG_EVT_RING = 0x160
REG_FREE_RING = 0x180
REG_TBL_SEL = 0x200
REG_TBL_INDEX = 0x204
REG_TBL_CMD = 0x208
REG_TBL_STATUS = 0x20C
REG_TBL_DATA0 = 0x220
REG_RING_SIZE = 0x008
ID_VALUE = 0x4D444B10
UNMAPPED = 0x034


def profile_words(profile):
    return (profile.k | (profile.qmean << 8) | (profile.nocall_limit << 16),
            profile.min_length | (int(profile.mask) << 16) | (profile.action << 24))


def adapter_words(adapter):
    packed = pack_bases(adapter.bases) if adapter.bases else 0
    return (packed & 0xFFFFFFFF, packed >> 32,
            len(adapter.bases) | (adapter.min_overlap << 8) | (adapter.rate << 16))


def config_registers(config):
    writes = [(REG_CHUNK_SIZE, CHUNK_CODES[config.chunk_kib]),
              (REG_UNDET_PROFILE, config.undet_profile),
              (REG_ADAPTER_SEL, config.adapter_sel),
              (REG_IRQ_COUNT, 8),
              (REG_IRQ_TIMEOUT, 0x400),
              (REG_IRQ_ENABLE, 0x3F),
              (REG_RS_COUNT, len(config.segments))]
    for number, (kind, length) in enumerate(config.segments):
        writes.append((REG_RS_SEG0 + 4 * number, length | (kind << 12)))
    for number, profile in enumerate(config.profiles):
        first, second = profile_words(profile)
        writes += [(REG_PROFILE0 + 8 * number, first), (REG_PROFILE0 + 8 * number + 4, second)]
    for number, adapter in enumerate(config.adapters):
        for word_number, word in enumerate(adapter_words(adapter)):
            writes.append((REG_ADAPTER0 + 16 * number + 4 * word_number, word))
    for offset, base, log2_size in ((REG_CPL_RING, config.cpl_base, config.cpl_log2),
                                    (REG_EVT_RING, config.evt_base, config.evt_log2),
                                    (REG_FREE_RING, config.free_base, config.free_log2)):
        writes += [(offset, base & 0xFFFFFFFF), (offset + 4, base >> 32), (offset + 8, log2_size)]
    return writes


def refused_writes():
    return [(REG_CHUNK_SIZE, 3), (REG_PROFILE0, 65), (REG_PROFILE0 + 4, 3 << 24),
            (REG_ADAPTER0 + 8, 25), (REG_RS_COUNT, 9), (REG_CPL_RING + 8, 0),
            (REG_FREE_RING + 8, 0), (UNMAPPED, 0)]


def table_loads(barcodes, pairs):
    loads = []
    words = barcodes.words()
    for select, table in enumerate(barcodes.tables):
        for bucket in table.occupied():
            loads.append((select, bucket, words[select][bucket]))
    pair_words = pairs.words()
    for bucket in pairs.table.occupied():
        loads.append((4, bucket, pair_words[bucket]))
    return loads


def csr_script(config, loads, checks):
    lines = ["# reset sweeps and identification",
             "P %03x 1 1" % REG_STATUS,
             "R %03x %08x" % (REG_ID, ID_VALUE),
             "R %03x %08x" % (REG_BUILD, config.build.build_register()),
             "P %03x 7 7" % REG_STATUS]
    writes = config_registers(config)
    current = dict(writes)
    lines.append("# configuration")
    lines += ["W %03x %08x" % write for write in writes]
    lines += ["R %03x %08x" % write for write in writes]
    if checks:
        lines.append("# refused writes leave the registers unchanged")
        for offset, value in refused_writes():
            lines.append("E %03x %08x" % (offset, value))
            kind = "X" if offset == UNMAPPED else "R"
            lines.append("%s %03x %08x" % (kind, offset, current.get(offset, 0)))
        lines.append("W %03x %08x" % (REG_UNDET_PROFILE, 0xA5A5A5A0 | config.undet_profile))
        lines.append("R %03x %08x" % (REG_UNDET_PROFILE, config.undet_profile))
    lines.append("# tables")
    select = None
    for table, bucket, slots in loads:
        if table != select:
            lines.append("W %03x %08x" % (REG_TBL_SEL, table))
            select = table
        lines.append("W %03x %08x" % (REG_TBL_INDEX, bucket))
        lines += ["W %03x %08x" % (REG_TBL_DATA0 + 4 * slot, word)
                  for slot, word in enumerate(slots)]
        lines.append("W %03x %08x" % (REG_TBL_CMD, 2))
        lines.append("P %03x 1 0" % REG_TBL_STATUS)
    if checks and loads:
        lines.append("# table window read back")
        shown = [loads[0]] + [load for load in loads if load[0] == 3][:1] + [loads[-1]]
        for table, bucket, slots in shown:
            lines += window_read(table, bucket, slots)
    lines.append("# run")
    lines.append("W %03x %08x" % (REG_CTRL, 1))
    if checks:
        lines.append("# idle and quiescent registers are locked while running")
        lines.append("E %03x %08x" % (REG_UNDET_PROFILE, (config.undet_profile + 1) & 15))
        lines.append("R %03x %08x" % (REG_UNDET_PROFILE, config.undet_profile))
        lines.append("E %03x %08x" % (REG_CHUNK_SIZE, (CHUNK_CODES[config.chunk_kib] + 1) % 3))
        lines.append("R %03x %08x" % (REG_CHUNK_SIZE, CHUNK_CODES[config.chunk_kib]))
        if loads:
            table, bucket, slots = loads[0]
            lines.append("W %03x %08x" % (REG_TBL_SEL, table))
            lines.append("W %03x %08x" % (REG_TBL_INDEX, bucket))
            lines.append("W %03x %08x" % (REG_TBL_DATA0, slots[0] ^ 0x5A5A5A5))
            lines.append("E %03x %08x" % (REG_TBL_CMD, 2))
            lines += window_read(table, bucket, slots)[2:]
    return lines


def structure_script(segments):
    lines = ["W %03x %08x" % (REG_CTRL, 0),
             "P %03x 2 2" % REG_STATUS,
             "W %03x %08x" % (REG_RS_COUNT, len(segments))]
    lines += ["W %03x %08x" % (REG_RS_SEG0 + 4 * number, length | (kind << 12))
              for number, (kind, length) in enumerate(segments)]
    lines += ["R %03x %08x" % (REG_RS_SEG0 + 4 * number, length | (kind << 12))
              for number, (kind, length) in enumerate(segments)]
    lines.append("W %03x %08x" % (REG_CTRL, 1))
    return lines


def window_read(table, bucket, slots):
    lines = ["W %03x %08x" % (REG_TBL_SEL, table),
             "W %03x %08x" % (REG_TBL_INDEX, bucket),
             "W %03x %08x" % (REG_TBL_CMD, 1),
             "P %03x 1 0" % REG_TBL_STATUS,
             "R %03x %08x" % (REG_TBL_STATUS, 0)]
    lines += ["R %03x %08x" % (REG_TBL_DATA0 + 4 * slot, word) for slot, word in enumerate(slots)]
    return lines


# scenario

class Scenario:
    def __init__(self, seed, build, phase=0):
        self.seed = seed
        self.build = build
        self.phase = phase
        self.rng = np.random.default_rng([seed, phase])
        self.config = None
        self.barcode_sets = [[], []]
        self.barcode_maps = [{}, {}]
        self.case_tables = {}
        self.pair_list = []
        self.beats = []
        self.record_count = 0
        self.run = {"wlat_min": 1, "wlat_max": 40, "rlat_min": 1, "rlat_max": 40,
                    "ready_pct": 100, "gap_pct": 0, "bresp_err_at": -1, "rresp_err_at": -1,
                    "cons_delay": 0,
                    "cpl_cons_delay": -1}
        self.extra_run = {}
        self.checks = False
        self.bad_free = []
        self.free_spare = 4
        self.read_id_base = int(self.rng.integers(1 << 40)) << 20
        self.barcodes = None
        self.pairs = None
        self.loads = []
        self.block = None
        self.free_entries = []
        self.upsets = {}
        self.check_error_log = False
        self.pool_extra = 0
        self.pool_chunk_bytes = None
        self.restructures = []
        self.block_class = Block
        self.csr_prefix = []
        self.scripts = {}

    # configuration

    def configure(self, segments, chunk_kib=4, cpl_log2=6, evt_log2=5, free_log2=None):
        self.config = RunConfig(self.build, segments, chunk_kib=chunk_kib, cpl_log2=cpl_log2,
                                evt_log2=evt_log2, free_log2=free_log2 or 1)
        ring_area = (0x7F0 + self.phase) << 36
        self.config.cpl_base = ring_area
        self.config.evt_base = ring_area + 0x100000
        self.config.free_base = ring_area + 0x200008
        self.chunk_area = (0x123 + 0x40 * self.phase) << 36
        self.config.check()
        return self.config

    def index_count(self):
        return self.config.count(INDEX)

    def template_lengths(self):
        return [length for kind, length in self.config.segments if kind == TEMPLATE]

    # barcodes and pairs

    def new_ids(self, count):
        return [int(value) for value in
                self.rng.choice(1 << self.build.barcode_id_bits, count, replace=False)]

    def set_barcodes(self, index_read, sequences):
        ids = self.new_ids(len(sequences))
        self.barcode_sets[index_read] = list(zip(ids, sequences))
        self.barcode_maps[index_read] = dict(self.barcode_sets[index_read])

    def barcode(self, index_read, barcode_id):
        return self.barcode_maps[index_read][barcode_id]

    def assign_pairs(self, fraction, samples, profiles):
        ids1 = [barcode_id for barcode_id, _ in self.barcode_sets[0]]
        ids2 = [barcode_id for barcode_id, _ in self.barcode_sets[1]] or [0]
        combos = [(id1, id2) for id1 in ids1 for id2 in ids2]
        wanted = max(1, int(round(fraction * len(combos))))
        # stay near half load so that placement never runs out of moves
        capacity = (PAIR_SLOTS << self.build.pair_bucket_bits) * 6 // 10
        if fraction == 1.0 and wanted > capacity:
            raise ValueError("%d pairs do not fit the %s build" % (wanted, self.build.name))
        chosen = self.rng.permutation(len(combos))[:min(wanted, capacity)]
        self.pair_list = []
        for number, combo in enumerate(chosen):
            id1, id2 = combos[combo]
            sample = int(samples[number % len(samples)])
            profile = int(profiles[int(self.rng.integers(len(profiles)))])
            self.pair_list.append((id1, id2, sample, profile))
        assigned = {(id1, id2) for id1, id2, _, _ in self.pair_list}
        self.unassigned = [combo for combo in combos if combo not in assigned]

    def place_tables(self):
        self.barcodes = BarcodeTables(self.build, self.rng)
        for index_read in range(2):
            self.barcodes.load(index_read, self.barcode_sets[index_read])
        self.pairs = PairTable(self.build, self.rng)
        self.pairs.load(self.pair_list)

    # records

    def new_read_id(self):
        return self.read_id_base + len(self.beats)

    def add_record(self, indexes, plans):
        body = build_body(self.rng, self.config, indexes, plans)
        beats = record_beats(header_bytes(self.rng, len(body), self.new_read_id()), body)
        self.add_beats(beats)
        return beats

    def add_beats(self, beats):
        self.beats += beats
        self.record_count += 1

    def pick_case(self, weights):
        key = tuple(weights.items())
        if key not in self.case_tables:
            names = list(weights)
            cumulative = np.cumsum([weights[name] for name in names])
            self.case_tables[key] = (names, cumulative / cumulative[-1])
        names, cumulative = self.case_tables[key]
        return names[int(np.searchsorted(cumulative, self.rng.random(), side="right"))]

    def indexes_for(self, pair, cases):
        reads = []
        for index_read in range(self.index_count()):
            bases = self.barcode(index_read, pair[index_read])
            reads.append(index_calls(self.rng, bases, cases[index_read]))
        return reads

    def pick_pair(self, unknown_rate=0.0):
        if self.unassigned and self.rng.random() < unknown_rate:
            return self.unassigned[int(self.rng.integers(len(self.unassigned)))]
        id1, id2, _, _ = self.pair_list[int(self.rng.integers(len(self.pair_list)))]
        return id1, id2

    def mixed_record(self, weights=MIXED_CASES, plans=None, unknown_rate=0.03, pair=None):
        pair = pair or self.pick_pair(unknown_rate)
        cases = [self.pick_case(weights) for _ in range(self.index_count())]
        plans = plans or [ReadPlan() for _ in self.template_lengths()]
        return self.add_record(self.indexes_for(pair, cases), plans)

    # model run

    def chunk_pool(self, count):
        chunk_bytes = self.pool_chunk_bytes or self.config.chunk_bytes
        slots = (1 << 32) // chunk_bytes
        picks = self.rng.choice(slots, count, replace=False)
        return [self.chunk_area + int(pick) * chunk_bytes for pick in picks]

    def simulate(self):
        if self.barcodes is None:
            self.place_tables()
        pool = self.chunk_pool(self.record_count + 2 * self.free_spare + 8 + self.pool_extra)
        for position, entry in sorted(self.bad_free):
            pool.insert(position, entry)
        # the tables are loaded as placed, before any upset changes the model's copy
        self.loads = table_loads(self.barcodes, self.pairs)
        block = self.block_class(self.config, self.barcodes, self.pairs, pool)
        block.upsets = self.upsets
        block.run(self.beats)
        used = block.delivery.next_free
        keep = used + self.free_spare
        keep = max(keep, max((position + 1 for position, _ in self.bad_free), default=0))
        self.free_entries = pool[:keep]
        block.free_entries = self.free_entries
        block.check_invariants()
        if self.config.free_log2 < 1 or len(self.free_entries) > (1 << self.config.free_log2):
            self.config.free_log2 = max(1, (len(self.free_entries) - 1).bit_length())
        self.block = block
        return block


# expected results and files

def hex_line(words):
    return " ".join("%08x" % word for word in words)


def write_lines(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            handle.write(line)
            handle.write("\n")


def watchdog(scenario, block):
    run = scenario.run
    per_beat = 8 * 100 // run["ready_pct"] * 100 // (100 - run["gap_pct"])
    entries = len(block.completions()) + len(block.events())
    return (200000 + per_beat * len(scenario.beats)
            + (max(run["cons_delay"], run["cpl_cons_delay"]) + 2 * run["wlat_max"]) * entries)


def write_test(scenario, out):
    block = scenario.block
    config = scenario.config
    os.makedirs(out, exist_ok=True)
    write_lines(os.path.join(out, "csr.txt"),
                scenario.csr_prefix + csr_script(config, scenario.loads, scenario.checks))
    for name, lines in scenario.scripts.items():
        write_lines(os.path.join(out, name), lines)
    write_lines(os.path.join(out, "free.txt"), ["%016x" % entry for entry in scenario.free_entries])
    write_lines(os.path.join(out, "stim.txt"),
                ("%d %08x %s" % (beat.last, beat.keep, beat.data[::-1].hex())
                 for beat in scenario.beats))
    memory = block.delivery.memory
    write_lines(os.path.join(out, "expect_mem.txt"),
                ("%012x %s" % (address, memory[address][::-1].hex()) for address in sorted(memory)))
    setups = getattr(block, "ring_setups", {"cpl": [], "evt": []})
    completions = with_phase(block.completions(), config.cpl_log2, setups["cpl"])
    events = with_phase(block.events(), config.evt_log2, setups["evt"])
    cpl_ring = ring_after(completions, config.cpl_log2, setups["cpl"])
    evt_ring = ring_after(events, config.evt_log2, setups["evt"])
    write_lines(os.path.join(out, "expect_cpl.txt"), (hex_line(words) for words in completions))
    write_lines(os.path.join(out, "expect_evt.txt"), (hex_line(words) for words in events))
    counts = ["C %d %s" % (context, " ".join(str(value) for value in row))
              for context, row in block.counters.residual().items()]
    totals = block.totals
    counts += ["G RECORDS_IN %d" % totals.records_in, "G MALFORMED %d" % totals.malformed,
               "G DELIVERED %d" % totals.delivered, "G DROPPED %d" % totals.dropped,
               "G QUARANTINED %d" % totals.quarantined]
    write_lines(os.path.join(out, "expect_cnt.txt"), counts)
    misc = ["# counts in hex",
            "free_cons %x" % len(scenario.free_entries),
            "cpl_prod %x" % cpl_ring.producer,
            "evt_prod %x" % evt_ring.producer if "drain_first" not in scenario.extra_run
            else "# event producer index checked against the entries seen",
            "# chunks left open: context address bytes records"]
    misc += ["open %x %012x %x %x" % (chunk.context, chunk.address, chunk.fill, chunk.records)
             for chunk in sorted(block.delivery.open.values(), key=lambda chunk: chunk.context)]
    misc += ["exempt %012x" % address for address in block.failed_words]
    if scenario.upsets or scenario.check_error_log:
        misc += ["# error log in arrival order: source index sequence", "errlog_check 1"]
        misc += ["errlog " + " ".join("%x" % value for value in entry)
                 for entry in block.error_log()]
    write_lines(os.path.join(out, "expect_misc.txt"), misc)
    log = ["# record read_id context outcome profile lengths address"]
    for record in block.records:
        if record.malformed:
            log.append("%d %016x malformed" % (record.sequence, record.read_id))
            continue
        address = "-" if record.address is None else "%012x" % record.address
        log.append("%d %016x %d %02x %02x %s %s" % (
            record.sequence, record.read_id, record.context, record.outcome, record.profile,
            ",".join(str(length) for length in record.lengths), address))
    write_lines(os.path.join(out, "records.txt"), log)
    pauses = []
    for number, (beats, segments) in enumerate(scenario.restructures):
        name = "restructure_%d.txt" % number
        write_lines(os.path.join(out, name), structure_script(segments))
        pauses.append("%x %s" % (beats, name))
    if pauses:
        write_lines(os.path.join(out, "restructure.txt"), pauses)
    if any(scenario.extra_run.get(name) for name in ("space_watch", "space_clear",
                                                     "space_compare")):
        states = ["# epoch entry window words 0 to 2, every state in order"]
        for epoch, entries in enumerate(block.space.history):
            for entry, history in enumerate(entries):
                states += ["%x %x %s" % (epoch, entry, hex_line(words)) for words in history]
        write_lines(os.path.join(out, "expect_space.txt"), states)
    run = dict(scenario.run)
    run["watchdog"] = watchdog(scenario, block)
    lines = ["# decimal: %s; hex: the rest" % " ".join(RUN_DECIMAL),
             "records %x" % scenario.record_count, "id_value %08x" % ID_VALUE]
    lines += ["%s %d" % (key, run[key]) for key in RUN_DECIMAL]
    lines += ["free_base %012x" % config.free_base, "free_log2 %x" % config.free_log2,
              "cpl_base %012x" % config.cpl_base, "cpl_log2 %x" % config.cpl_log2,
              "evt_base %012x" % config.evt_base, "evt_log2 %x" % config.evt_log2]
    lines += ["%s %x" % item for item in scenario.extra_run.items()]
    write_lines(os.path.join(out, "run.txt"), lines)


# configuration helpers

def random_structure(rng, max_bases=480, index_count=None):
    templates = int(rng.integers(1, 3))
    indexes = int(rng.integers(1, 3)) if index_count is None else index_count
    umis = int(rng.integers(0, 3))
    skips = int(rng.integers(0, min(2, 8 - templates - indexes - umis) + 1))
    segments = [(INDEX, int(rng.integers(6, 13))) for _ in range(indexes)]
    umi_total = int(rng.integers(umis, 13)) if umis else 0
    if umis == 2:
        first = int(rng.integers(1, umi_total))
        segments += [(UMI, first), (UMI, umi_total - first)]
    elif umis == 1:
        segments.append((UMI, umi_total))
    segments += [(SKIP, int(rng.integers(1, 25))) for _ in range(skips)]
    fixed = sum(length for _, length in segments)
    total = int(rng.integers(max(65, fixed + 40), max_bases + 1))
    first = int(rng.integers(20, total - fixed - 19)) if templates == 2 else total - fixed
    segments.append((TEMPLATE, first))
    if templates == 2:
        segments.append((TEMPLATE, total - fixed - first))
    order = rng.permutation(len(segments))
    return [segments[number] for number in order]


def random_adapter(rng, min_overlap_high=8):
    length = int(rng.integers(8, 25))
    return Adapter(tuple(int(base) for base in rng.integers(0, 4, length)),
                   int(rng.integers(1, min(min_overlap_high, length) + 1)),
                   int(rng.integers(0, 41)))


def random_profiles(rng, template_lengths):
    shortest = min(template_lengths) if template_lengths else 0
    profiles = []
    for number in range(16):
        strict = number % 2 == 1
        profiles.append(Profile(
            k=int(rng.choice([0, 1, 8, 25, 50, 64])),
            qmean=int(rng.integers(18, 34)) if strict else int(rng.integers(5, 20)),
            nocall_limit=int(rng.integers(0, 3)) if strict else int(rng.integers(2, 10)),
            min_length=int(rng.integers(max(0, shortest - 15), shortest + 1)) if strict
            else int(rng.integers(0, 20)),
            mask=bool(rng.integers(2)),
            action=int(rng.integers(3))))
    return profiles


def varied_plan(rng, length, adapter_rate=0.4, beat_offset=None):
    level = int(rng.integers(3))
    low, high = ((2, 28), (15, 38), (28, 41))[level]
    plan = ReadPlan(low, high, float(rng.choice([0.0, 0.0, 0.01, 0.05])))
    if rng.random() < adapter_rate:
        where = int(rng.integers(3))
        if where == 0 or beat_offset is None:
            plan.adapter_start = int(rng.integers(0, length))
        elif where == 1:
            # a start in the last three lanes of some beat
            ends = [start for start in range(length) if (beat_offset + start) % 32 >= 29]
            plan.adapter_start = int(rng.choice(ends)) if ends else None
        else:
            plan.adapter_start = length - int(rng.integers(1, 4))
        plan.adapter_mismatches = int(rng.choice([0, 0, 1, 2]))
    return plan


def template_offsets(config):
    return [start for kind, start, _, _ in config.layout() if kind == TEMPLATE]


# test kinds

def kind_smoke(scenario):
    rng = scenario.rng
    scenario.checks = True
    scenario.configure([(TEMPLATE, 64), (INDEX, 8), (INDEX, 8), (TEMPLATE, 64)])
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 8, 4))
    samples = rng.choice(scenario.build.samples, 16, replace=False)
    scenario.assign_pairs(1.0, samples, [0])
    for _ in range(16):
        scenario.mixed_record({"exact": 1.0}, unknown_rate=0.0)


def kind_match(scenario):
    rng = scenario.rng
    lengths = [int(rng.integers(6, 13)), int(rng.integers(6, 13))]
    scenario.configure([(TEMPLATE, 60), (INDEX, lengths[0]), (INDEX, lengths[1]), (TEMPLATE, 40)])
    close = {}
    for index_read, length in enumerate(lengths):
        base = random_barcodes(rng, length, 24)
        near = []
        for changes in (1, 1, 2, 2, 2):
            parent = base[int(rng.integers(len(base)))]
            candidate = neighbour(rng, parent, changes)
            if candidate not in base and candidate not in near:
                near.append(candidate)
                close.setdefault(index_read, []).append((parent, candidate))
        scenario.set_barcodes(index_read, base + near)
    samples = rng.choice(scenario.build.samples, 64, replace=False)
    scenario.assign_pairs(0.7, samples, [0, 1])
    scenario.config.profiles[1] = Profile(mask=True)
    for _ in range(500):
        id1, id2 = scenario.pick_pair(0.15)
        reads = []
        for index_read, barcode_id in enumerate((id1, id2)):
            case = scenario.pick_case(MATCH_CASES)
            if case in ("halfway", "close"):
                parent, other = close[index_read][int(rng.integers(len(close[index_read])))]
                target = halfway(rng, parent, other) if case == "halfway" else other
                reads.append(index_calls(rng, target, "exact"))
            else:
                reads.append(index_calls(rng, scenario.barcode(index_read, barcode_id), case))
        scenario.add_record(reads, [ReadPlan(), ReadPlan()])


ACTION_SHAPES = (
    [(UMI, 8), (TEMPLATE, 100), (INDEX, 8), (INDEX, 8), (SKIP, 3), (TEMPLATE, 97)],
    [(TEMPLATE, 120), (INDEX, 10), (UMI, 4), (SKIP, 7), (TEMPLATE, 151)],
    [(INDEX, 6), (INDEX, 12), (TEMPLATE, 200), (UMI, 5), (SKIP, 9), (UMI, 7), (TEMPLATE, 81)],
)


def kind_actions(scenario):
    rng = scenario.rng
    scenario.checks = True
    config = scenario.configure(ACTION_SHAPES[scenario.seed % len(ACTION_SHAPES)])
    for index_read, (kind, length) in enumerate(
            [segment for segment in config.segments if segment[0] == INDEX]):
        scenario.set_barcodes(index_read, random_barcodes(rng, length, 12))
    config.profiles = random_profiles(rng, scenario.template_lengths())
    config.profiles[0] = Profile(mask=False)
    config.profiles[1].k = 64
    # adapter 1 takes an overlap of one base, so a start on the last base can match
    config.adapters = [random_adapter(rng), random_adapter(rng, 1)]
    config.adapter_sel = int(rng.integers(4)) | 2
    config.undet_profile = int(rng.integers(16))
    samples = rng.choice(scenario.build.samples, 40, replace=False)
    scenario.assign_pairs(0.9, samples, list(range(16)))
    offsets = template_offsets(config)
    lengths = scenario.template_lengths()
    weights = dict(MIXED_CASES, exact=0.6)
    for _ in range(450):
        plans = [varied_plan(rng, length, 0.6, offset) for offset, length in zip(offsets, lengths)]
        scenario.mixed_record(weights, plans, unknown_rate=0.05)


def kind_chunks(scenario, chunk_kib):
    rng = scenario.rng
    config = scenario.configure([(TEMPLATE, 476), (INDEX, 10), (INDEX, 10), (SKIP, 20),
                                 (TEMPLATE, 476)], chunk_kib=chunk_kib)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 4))
    config.profiles[0] = Profile(mask=True)
    config.profiles[1] = Profile(mask=False)
    config.profiles[2] = Profile(k=32, qmean=30, mask=False, action=FLAG)
    config.adapters = [Adapter(tuple(int(base) for base in rng.integers(0, 4, 16)), 4, 16),
                       Adapter()]
    samples = rng.choice(scenario.build.samples, 3, replace=False)
    scenario.assign_pairs(1.0, samples, [0])
    for number, pair in enumerate(scenario.pair_list):
        id1, id2, sample, _ = pair
        scenario.pair_list[number] = (id1, id2, sample, [0, 1, 2][list(samples).index(sample)])
    by_sample = {}
    for id1, id2, sample, _ in scenario.pair_list:
        by_sample.setdefault(sample, []).append((id1, id2))
    records = 12 * chunk_kib
    while scenario.record_count < records:
        sample = samples[int(rng.choice(3, p=[0.5, 0.3, 0.2]))]
        for _ in range(int(rng.integers(4, 31))):
            pairs = by_sample[sample]
            plans = [ReadPlan(adapter_start=int(rng.integers(0, 476)) if rng.random() < 0.4
                              else None) for _ in range(2)]
            scenario.mixed_record({"exact": 1.0}, plans, pair=pairs[int(rng.integers(len(pairs)))])
    scenario.extra_run["close_meet"] = config.chunk_bytes


def kind_mixed(scenario, records, structure=None):
    rng = scenario.rng
    config = scenario.configure(structure or random_structure(rng))
    for index_read, (kind, length) in enumerate(
            [segment for segment in config.segments if segment[0] == INDEX]):
        scenario.set_barcodes(index_read, random_barcodes(rng, length, 16))
    config.profiles = random_profiles(rng, scenario.template_lengths())
    config.adapters = [random_adapter(rng), random_adapter(rng)]
    config.adapter_sel = int(rng.integers(4))
    config.undet_profile = int(rng.integers(16))
    samples = rng.choice(scenario.build.samples, 48, replace=False)
    scenario.assign_pairs(0.8, samples, list(range(16)))
    offsets = template_offsets(config)
    lengths = scenario.template_lengths()
    for _ in range(records):
        plans = [varied_plan(rng, length, 0.3, offset) for offset, length in zip(offsets, lengths)]
        scenario.mixed_record(plans=plans, unknown_rate=0.05)


def kind_backpressure(scenario):
    kind_mixed(scenario, 300)
    scenario.run.update(wlat_min=1, wlat_max=768, rlat_min=1, rlat_max=768, ready_pct=45,
                        gap_pct=20, cons_delay=400)


def kind_malformed(scenario):
    rng = scenario.rng
    kind_mixed(scenario, 0)
    offsets = template_offsets(scenario.config)
    lengths = scenario.template_lengths()
    kinds = list(MALFORMED_KINDS)
    for number in range(260):
        plans = [varied_plan(rng, length, 0.3, offset) for offset, length in zip(offsets, lengths)]
        if rng.random() < 0.35 or number < len(kinds):
            good = build_good(scenario, plans)
            kind = kinds[number] if number < len(kinds) else kinds[int(rng.integers(len(kinds)))]
            scenario.add_beats(corrupt(rng, good, kind))
        else:
            scenario.mixed_record(plans=plans, unknown_rate=0.05)


def build_good(scenario, plans):
    pair = scenario.pick_pair()
    reads = scenario.indexes_for(pair, ["exact"] * scenario.index_count())
    body = build_body(scenario.rng, scenario.config, reads, plans)
    return record_beats(header_bytes(scenario.rng, len(body), scenario.new_read_id()), body)


def kind_freering(scenario):
    rng = scenario.rng
    config = scenario.configure([(TEMPLATE, 100), (INDEX, 8), (INDEX, 8), (TEMPLATE, 100)],
                                free_log2=4)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 8, 2))
    samples = rng.choice(scenario.build.samples, 4, replace=False)
    scenario.assign_pairs(1.0, samples, [0])
    by_sample = {}
    for id1, id2, sample, _ in scenario.pair_list:
        by_sample.setdefault(sample, []).append((id1, id2))
    # counter posts would interleave with free-entry events in timing order, so
    # every sample stays below half range
    for number in range(120):
        pairs = by_sample[samples[number % 4]]
        scenario.mixed_record({"exact": 1.0}, pair=pairs[int(rng.integers(len(pairs)))])
    chunk = config.chunk_bytes
    area = scenario.chunk_area + (1 << 33)
    scenario.bad_free = [(1, area + chunk // 2),
                         (3, (0x8001 << 48) | (area + 2 * chunk)),
                         (8, area + 4 * chunk + 32),
                         (10, (1 << 63) | (area + 6 * chunk))]
    scenario.free_spare = 1
    block = scenario.simulate()
    good = [position for position, entry in enumerate(scenario.free_entries)
            if entry % chunk == 0 and entry >> 48 == 0]
    initial = good[4] + 1
    first_stall = next(record.sequence for record in block.records
                       if record.address is not None
                       and scenario.free_entries.index(chunk_base(record.address, chunk))
                       >= initial)
    scenario.extra_run = {"refill_after_records": first_stall + 2,
                          "refill_entries": len(scenario.free_entries) - initial}


def chunk_base(address, chunk_bytes):
    return address - address % chunk_bytes


def kind_rings(scenario):
    rng = scenario.rng
    config = scenario.configure([(TEMPLATE, 38), (INDEX, 10), (INDEX, 10), (TEMPLATE, 38)],
                                cpl_log2=1 + scenario.seed % 2, evt_log2=2 - scenario.seed % 2)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 3))
    config.adapters = [Adapter(tuple(int(base) for base in rng.integers(0, 4, 12)), 6, 0),
                       Adapter()]
    samples = rng.choice(scenario.build.samples, 9, replace=False)
    scenario.assign_pairs(1.0, samples, [0])
    busy = scenario.pair_list[:2]
    for number in range(1300):
        if number % 10 < 8:
            id1, id2, _, _ = busy[number % 2]
            case = "mismatch_b" if number % 2 else "exact"
            plans = [ReadPlan(adapter_start=int(rng.integers(0, 38)) if rng.random() < 0.3
                              else None) for _ in range(2)]
            scenario.add_record(scenario.indexes_for((id1, id2), [case, "exact"]), plans)
        else:
            scenario.mixed_record(unknown_rate=0.1)
    scenario.run.update(cons_delay=3000, wlat_max=100, rlat_max=100)


def throughput_setup(scenario, segments):
    rng = scenario.rng
    config = scenario.configure(segments, cpl_log2=13, evt_log2=10)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 64))
    config.profiles = [Profile(mask=bool(number % 2)) for number in range(16)]
    config.adapters = [Adapter(tuple(int(base) for base in rng.integers(0, 4, 20)), 8, 25),
                       Adapter(tuple(int(base) for base in rng.integers(0, 4, 20)), 8, 25)]
    config.adapter_sel = 2
    samples = rng.permutation(scenario.build.samples)
    scenario.assign_pairs(1.0, samples, list(range(16)))
    scenario.free_spare = 16
    scenario.run.update(wlat_min=200, wlat_max=768, rlat_min=200, rlat_max=768)


def throughput_records(scenario, count):
    rng = scenario.rng
    lengths = scenario.template_lengths()
    weights = {"exact": 0.97, "mismatch_a": 0.01, "mismatch_b": 0.01, "nocall_a": 0.005,
               "random": 0.005}
    for _ in range(count):
        plans = [ReadPlan(adapter_start=int(rng.integers(0, length)) if rng.random() < 0.1
                          else None) for length in lengths]
        scenario.mixed_record(weights, plans, unknown_rate=0.0)


def kind_ring_offset(scenario):
    # both ring bases 16 bytes past a 32-byte boundary, so every entry is written alone
    kind_rings(scenario)
    scenario.config.cpl_base += 0x10
    scenario.config.evt_base += 0x10


def kind_throughput(scenario, segments, count=20000):
    throughput_setup(scenario, segments)
    throughput_records(scenario, count)


def full_beat_structure(beats):
    # two 10-base index reads and two templates that fill every beat
    bases = BEAT_BYTES * (beats - 1)
    first = (bases - 20) // 2
    return [(TEMPLATE, first), (INDEX, 10), (INDEX, 10), (TEMPLATE, bases - 20 - first)]


def kind_throughput_mix(scenario, blocks, beats_per_block):
    # The read structure changes only while the block is idle, so the record
    # size is drawn per block of records and the bench restructures between them.
    rng = scenario.rng
    sizes = [int(size) for size in rng.integers(4, 33, blocks)]
    sizes[:2] = [4, 32]
    rng.shuffle(sizes)
    throughput_setup(scenario, full_beat_structure(sizes[0]))
    first = scenario.config.segments
    for number, size in enumerate(sizes):
        structure = full_beat_structure(size)
        if number:
            scenario.restructures.append((len(scenario.beats), structure))
            scenario.upsets.setdefault(scenario.record_count, []).append(("structure", structure))
            scenario.config.segments = structure
        throughput_records(scenario, beats_per_block // size)
    scenario.config.segments = first
    scenario.extra_run["mix_sizes"] = len(sizes)


# fault tests
# The bench streams the records before the pause, waits until every one of them
# has committed and the writes have settled, applies the upset through the
# backdoor and streams the rest, so the model knows which record meets it.

UPSET_CODES = {"context": 1, "counter": 2, "prefetch": 3, "bucket": 4, "space": 5,
               "counter_pair": 6, "data_parity": 7}
FAULT_SHAPE = [(TEMPLATE, 100), (INDEX, 8), (INDEX, 8), (TEMPLATE, 100)]
ERR_INDEX_BYTES = 2
ERR_TEMPLATE_BYTES = 3
ERR_READ_RESPONSE = 14
ERR_SPACE_SAVING = 15
ERR_COUNTER = 8


def fault_samples(scenario, sample_count, barcode_count=4, cpl_log2=6, shape=FAULT_SHAPE):
    rng = scenario.rng
    scenario.configure(shape, cpl_log2=cpl_log2)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 8, barcode_count))
    samples = [int(sample) for sample in
               rng.choice(scenario.build.samples, sample_count, replace=False)]
    scenario.assign_pairs(1.0, samples, [0])
    by_sample = {}
    for id1, id2, sample, _ in scenario.pair_list:
        by_sample.setdefault(sample, []).append((id1, id2))
    return sorted(by_sample), by_sample


def sample_record(scenario, by_sample, sample):
    pairs = by_sample[sample]
    scenario.mixed_record({"exact": 1.0}, pair=pairs[int(scenario.rng.integers(len(pairs)))])


def pause_here(scenario, kind, **fields):
    scenario.upsets.setdefault(scenario.record_count, []).append(
        (kind,) + tuple(fields.values()))
    scenario.extra_run.update(pause_beats=len(scenario.beats), pause_records=scenario.record_count,
                              upset_kind=UPSET_CODES[kind])
    scenario.extra_run.update(("upset_" + name, value) for name, value in fields.items())


def kind_prefetch_upset(scenario):
    samples, by_sample = fault_samples(scenario, 16)
    position = 6
    # address bit 30 sits in row bit 30
    pause_here(scenario, "prefetch", index=position, bit=30)
    for number in range(80):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    block = scenario.simulate()
    scenario.extra_run["prefetch_fill"] = len(scenario.free_entries)
    if block.delivery.prefetch_upsets:
        raise ValueError("no record took the upset prefetch row")


def kind_entry_upset(scenario, kind):
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 4)
    for number in range(30):
        sample_record(scenario, by_sample, samples[number % 4])
    target = samples[int(rng.integers(4))]
    if kind == "context":
        # records field, bit 3, so the completion shows the count as read
        pause_here(scenario, "context", index=target, bit=36 + 11 + 3)
    else:
        pause_here(scenario, "counter", index=target, bit=2)
    for number in range(30):
        sample_record(scenario, by_sample, samples[number % 4])


def kind_bucket_upset(scenario):
    rng = scenario.rng
    scenario.configure(FAULT_SHAPE)
    # X and Y differ in one base of each half, and R sits at distance one from both
    first = tuple(int(base) for base in rng.integers(0, 4, 8))
    second = list(first)
    second[2] = (second[2] + 1) % 4
    second[6] = (second[6] + 2) % 4
    second = tuple(second)
    between = list(first)
    between[6] = second[6]
    between = tuple(between)
    others = random_barcodes(rng, 8, 5, avoid=(first, second))
    scenario.set_barcodes(0, [first, second] + others)
    scenario.set_barcodes(1, random_barcodes(rng, 8, 3))
    samples = rng.choice(scenario.build.samples, 8, replace=False)
    scenario.assign_pairs(1.0, samples, [0])
    ids = [barcode_id for barcode_id, _ in scenario.barcode_sets[0]]
    id_second = ids[1]
    scenario.place_tables()
    table = scenario.barcodes.tables[1]
    bucket, slot = next((bucket, slot) for bucket, row in enumerate(table.buckets)
                        for slot, entry in enumerate(row)
                        if entry is not None and entry[2][1] == id_second)
    ids2 = [barcode_id for barcode_id, _ in scenario.barcode_sets[1]]

    def record(bases):
        id2 = ids2[int(rng.integers(len(ids2)))]
        reads = [index_calls(rng, bases, "exact"),
                 index_calls(rng, scenario.barcode(1, id2), "exact")]
        scenario.add_record(reads, [ReadPlan(), ReadPlan()])

    choices = [between, first, second] + others
    for number in range(40):
        record(choices[number % len(choices)])
    # the valid bit of Y's slot in table 1B: a cleared slot would turn R into X
    word = scenario.barcodes.words()[1][bucket][slot] ^ 1
    pause_here(scenario, "bucket", table=1, index=bucket, slot=slot, bit=0)
    scenario.extra_run["upset_word"] = word
    for number in range(40):
        record(choices[(number * 3) % len(choices)])


# the prefetch FIFO's 256 rows and the two chunks staged for commit
PREFETCH_ENTRIES = 258


def kind_flush(scenario, new_kib=64):
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 6, cpl_log2=9)
    new_kib = new_kib or scenario.config.chunk_kib
    for number in range(70):
        sample_record(scenario, by_sample, samples[int(rng.integers(len(samples)))])
    # every free entry is aligned for both chunk sizes
    scenario.pool_chunk_bytes = 64 * 1024
    scenario.pool_extra = PREFETCH_ENTRIES + 40
    scenario.upsets.setdefault(scenario.record_count, []).append(("flush", PREFETCH_ENTRIES,
                                                                  new_kib))
    scenario.extra_run.update(pause_beats=len(scenario.beats), pause_records=scenario.record_count,
                              flush_chunk_size=CHUNK_CODES[new_kib])
    # two samples pass 4 KiB in their new chunks
    for number in range(70):
        sample_record(scenario, by_sample, samples[number % 2])
    scenario.free_spare = 40
    block = scenario.simulate()
    scenario.extra_run["flush_free_cons"] = block.flush_free_cons
    if len(scenario.free_entries) <= block.flush_free_cons:
        raise ValueError("the free ring must hold more than the prefetch at the flush")


def kind_flush_meet(scenario):
    """The flush kind, with further flush commands while the flush runs."""
    kind_flush(scenario)
    scenario.extra_run["flush_meet"] = scenario.extra_run.pop("flush_chunk_size")


def kind_command_rules(scenario):
    # The flush keeps the chunk size, because RUN is set again while it runs
    # and the block is then never quiescent for a new size.
    kind_flush(scenario, new_kib=None)
    scenario.extra_run["command_rules"] = 1


def kind_ring_full(scenario):
    # A completion ring of two entries waits on a slow host while more record
    # bursts follow than the tracker holds, and yield posts keep the event ring
    # busy (a sample posts about every 41 records).
    samples, by_sample = fault_samples(scenario, 4, cpl_log2=1)
    scenario.config.evt_log2 = 1
    for number in range(400):
        sample_record(scenario, by_sample, samples[number % 4])
    scenario.check_error_log = True
    scenario.run.update(cpl_cons_delay=20000, wlat_max=200)
    scenario.extra_run["cpl_full_events"] = 1


def kind_write_error(scenario):
    samples, by_sample = fault_samples(scenario, 4)
    failed = 10
    for number in range(60):
        if number == failed:
            scenario.upsets[number] = [("write_error",)]
        sample_record(scenario, by_sample, samples[number % 4])
    block = scenario.simulate()
    # no ring write goes before the failed record, so it is burst number 10
    if block.completions() or not block.failed_words:
        raise ValueError("the failed burst must be the record's own")
    record = block.records[failed]
    if record.context not in block.delivery.open:
        raise ValueError("the failed record's chunk must stay open")
    scenario.run["bresp_err_at"] = failed
    scenario.extra_run["write_error_addr"] = record.address


# failed bursts that retire while their chunk is still open
# Records of 12 beats go ten to a 4 KiB chunk. Responses come 2 to 4 cycles
# after the last W beat, so the failed burst of the fourth record retires long
# before record 11 closes its chunk.
OPEN_SHAPE = [(TEMPLATE, 352)]
OPEN_FAILED = 3
OPEN_RECORDS = 12


def open_chunk_run(scenario, shape):
    config = scenario.configure(shape, cpl_log2=8, evt_log2=8)
    config.profiles = [Profile(action=FLAG) for _ in range(16)]
    scenario.run.update(wlat_min=2, wlat_max=4)
    return config


def check_flagged(block, records, flag):
    for number in records:
        record = block.records[number]
        owner = [words for words in block.completions()
                 if words[0] & 0xFFFF == record.context
                 and words[1] | (words[2] & 0xFFFF) << 32 == record.address & ~0xFFF]
        if len(owner) != 1 or not (owner[0][0] >> 16) & flag:
            raise ValueError("record %d must close its chunk with flag %x" % (number, flag))


def kind_write_error_open(scenario):
    open_chunk_run(scenario, OPEN_SHAPE)
    for number in range(OPEN_RECORDS):
        if number == OPEN_FAILED:
            scenario.upsets[number] = [("write_error",)]
        scenario.add_record([], [ReadPlan()])
    block = scenario.simulate()
    # no ring write goes before the failed record, so its burst has that number
    if len(block.completions()) != 1:
        raise ValueError("one completion expected")
    check_flagged(block, [OPEN_FAILED], 2)
    scenario.run["bresp_err_at"] = OPEN_FAILED
    scenario.extra_run["write_error_addr"] = block.records[OPEN_FAILED].address


# The stream pauses before the fourth record, and the bench holds W ready low
# while it sends that record alone. Once the record has committed, one of its
# write buffer rows that W has not read yet takes a bit upset.
def kind_parity_open(scenario):
    open_chunk_run(scenario, OPEN_SHAPE)
    for number in range(OPEN_RECORDS):
        if number == OPEN_FAILED:
            pause_here(scenario, "data_parity")
            record_beats = len(scenario.add_record([], [ReadPlan()]))
            scenario.extra_run["parity_stop_beats"] = len(scenario.beats)
            scenario.extra_run["parity_beats"] = record_beats
        else:
            scenario.add_record([], [ReadPlan()])
    block = scenario.simulate()
    check_flagged(block, [OPEN_FAILED], 8)
    scenario.extra_run["parity_addr"] = block.records[OPEN_FAILED].address


# Twelve samples each get one failed burst in an open chunk, and another
# sample's chunk closes after the failures and before any of theirs. The
# failed bursts are chosen by address, because completion-ring writes change
# the burst numbers. Four failures find the 8 slots taken, so every completion
# is flagged until the first chunk returned by the flush at the end. The other
# sample then closes a clean chunk.
CONTEXT_SHAPE = [(TEMPLATE, 336), (INDEX, 8), (INDEX, 8)]
FAILED_CONTEXTS = 12
CONTEXT_CHUNK_RECORDS = 10


def kind_write_error_contexts(scenario):
    samples, by_sample = fault_samples(scenario, FAILED_CONTEXTS + 1, cpl_log2=9,
                                       shape=CONTEXT_SHAPE)
    scenario.config.evt_log2 = 8
    scenario.config.profiles = [Profile(action=FLAG) for _ in range(16)]
    scenario.run.update(wlat_min=2, wlat_max=4)
    failing = samples[:FAILED_CONTEXTS]
    other = samples[FAILED_CONTEXTS]
    failed = []
    for sample in failing + [other]:
        sample_record(scenario, by_sample, sample)
    for sample in failing:
        failed.append(scenario.record_count)
        scenario.upsets[scenario.record_count] = [("write_error",)]
        sample_record(scenario, by_sample, sample)
        sample_record(scenario, by_sample, other)
    for _ in range(CONTEXT_CHUNK_RECORDS - 1):
        for sample in failing:
            sample_record(scenario, by_sample, sample)

    # flush of the open and prefetched chunks, same chunk size
    scenario.pool_extra = PREFETCH_ENTRIES + 40
    scenario.free_spare = 40
    scenario.upsets.setdefault(scenario.record_count, []).append(
        ("flush", PREFETCH_ENTRIES, scenario.config.chunk_kib))
    scenario.extra_run.update(pause_beats=len(scenario.beats), pause_records=scenario.record_count,
                              flush_chunk_size=CHUNK_CODES[scenario.config.chunk_kib])
    for _ in range(CONTEXT_CHUNK_RECORDS + 1):
        sample_record(scenario, by_sample, other)
    block = scenario.simulate()
    scenario.extra_run["flush_free_cons"] = block.flush_free_cons

    check_flagged(block, failed, 2)
    completions = block.completions()
    flags = [words[0] >> 16 for words in completions]
    contexts = [words[0] & 0xFFFF for words in completions]
    closed = FAILED_CONTEXTS + 1
    if contexts[0] != other or sorted(contexts[1:closed]) != sorted(failing):
        raise ValueError("the other sample and then every failed sample must close one chunk")
    returned = [number for number, value in enumerate(flags) if value & 4]
    if len(returned) != PREFETCH_ENTRIES or returned[0] != 2 * closed:
        raise ValueError("the flush must close every open chunk and return the prefetch")
    if flags[:returned[0] + 1] != [2] * returned[0] + [6]:
        raise ValueError("every completion up to the first returned chunk must be flagged")
    if flags[returned[0] + 1:] != [4] * (PREFETCH_ENTRIES - 1) + [0]:
        raise ValueError("the flush must end the overflow and the other sample close a clean chunk")
    if len(scenario.free_entries) <= block.flush_free_cons:
        raise ValueError("the free ring must hold more than the prefetch at the flush")
    scenario.scripts["write_errors.txt"] = ["%012x" % block.records[number].address
                                            for number in failed]
    scenario.extra_run["write_error_count"] = len(failed)


# Every record's template starts with adapter 0, so it is cut to nothing and
# leaves its 32-byte header alone. A 64 KiB chunk would take 2,048 of them,
# but it closes at 1,023 records.
LIMIT_RECORDS = 2058


def kind_records_limit(scenario):
    rng = scenario.rng
    config = scenario.configure([(TEMPLATE, 65)], chunk_kib=64)
    config.adapters[0] = Adapter(tuple(int(base) for base in rng.integers(0, 4, 24)), 0, 0)
    config.adapter_sel = 0
    config.undet_profile = 5
    config.profiles[5] = Profile(action=FLAG)
    for _ in range(LIMIT_RECORDS):
        scenario.add_record([], [ReadPlan(adapter_start=0)])
    block = scenario.simulate()
    if any(record.lengths != (0,) for record in block.records):
        raise ValueError("every template must be cut to nothing")
    if [words[2] >> 16 for words in block.completions()] != [1023, 1023]:
        raise ValueError("two chunks of 1,023 records expected")


# completion-ring write errors and the tracker reserve

def ring_error_run(scenario, failures, cpl_log2, records):
    samples, by_sample = fault_samples(scenario, 4, cpl_log2=cpl_log2)
    for number in range(records):
        sample_record(scenario, by_sample, samples[number % 4])
    block = scenario.simulate()
    if len(block.completions()) < 8:
        raise ValueError("too few completions")
    # ring writes have no record, and take no tracker entry
    block.delivery.errors += [(ERR_WRITE_RESPONSE, UNKNOWN_FIELD, 0)] * failures
    scenario.check_error_log = True
    scenario.run["cpl_cons_delay"] = 100
    scenario.extra_run.update(cpl_err_first=2, cpl_err_count=failures)


def kind_ring_retry(scenario):
    # The third completion-ring write and its rewrite fail while other chunks
    # close. The host takes entries only after their responses.
    ring_error_run(scenario, 2, 2, 240)
    scenario.run.update(wlat_min=50, wlat_max=200, cpl_cons_delay=1000)


def kind_ring_taken(scenario):
    # The host takes each entry as it lands, long before its response, so its
    # consumer index leads the producer index of a 2-entry ring at the error.
    ring_error_run(scenario, 1, 1, 240)
    scenario.run.update(wlat_min=300, wlat_max=768, cpl_cons_delay=0)
    scenario.extra_run["cpl_taken_early"] = 1


def turn_samples(scenario, count):
    # samples that take records in turn, each with its own exact barcode pairs
    rng = scenario.rng
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 4))
    samples = [int(sample) for sample in rng.choice(scenario.build.samples, count, replace=False)]
    scenario.assign_pairs(1.0, samples, [0])
    by_sample = {}
    for id1, id2, sample, _ in scenario.pair_list:
        by_sample.setdefault(sample, []).append((id1, id2))
    return samples, by_sample


def kind_tracker_full(scenario):
    # 16 KiB chunks take 128 records of 4 beats, so completions are rare and
    # record bursts can hold all 252 shared slots while responses take 2,500
    # cycles or more. Eight samples in turn close their chunks together. The
    # first four completions fill a 4-entry completion ring, and the host takes
    # them only 4,000 cycles later, when the other four have left the tracker
    # and record bursts hold the shared slots again, so those four ring writes
    # go out in the reserve. Both ring bases sit 16 bytes off, so each entry is
    # a write of its own.
    config = scenario.configure(SPACE_SHAPE, chunk_kib=16, cpl_log2=2, evt_log2=4)
    config.cpl_base += 0x10
    config.evt_base += 0x10
    samples, by_sample = turn_samples(scenario, 8)
    for number in range(1800):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    scenario.run.update(wlat_min=2500, wlat_max=3000, cpl_cons_delay=4000, cons_delay=200)
    scenario.extra_run["tracker_fill"] = 1


# all 256 outstanding-burst slots in use
# The stream offers a beat in 25 percent of cycles and responses take 8,000
# cycles or more, so record bursts keep the 252 shared slots taken. Eight
# samples close their 16 KiB chunks within a few records of each other. Their
# completions fill an 8-entry ring at a 32-byte aligned base, and the host
# takes them only 60,000 cycles later, when the next eight wait in the ring
# unit. The host's consumer index frees no burst slot, so the four beats of
# these entries go out while the shared slots are still all taken.

BURST_LIMIT = 256


def kind_tracker_limit(scenario):
    scenario.configure(SPACE_SHAPE, chunk_kib=16, cpl_log2=3, evt_log2=5)
    samples, by_sample = turn_samples(scenario, 8)
    for number in range(3200):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    scenario.run.update(wlat_min=8000, wlat_max=8800, gap_pct=75, cons_delay=200,
                        cpl_cons_delay=60000)
    scenario.extra_run.update(tracker_fill=1, tracker_limit=BURST_LIMIT)


# parity errors on the ingress beats of malformed records
# The bench flips one bit of an index byte of one malformed record and of a
# template byte of another on their way from ingress to the parser and the
# adapter finder. Both records are dropped at ingress, so nothing of them is
# stored or written, and each upset leaves one log entry with the sequence
# number of the next good record.

def kind_parity_malformed(scenario):
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 8)
    layout = scenario.config.layout()
    index_start = next(start for kind, start, _, _ in layout if kind == INDEX)
    template_start = next(start for kind, start, _, _ in layout if kind == TEMPLATE)
    targets = ((ERR_INDEX_BYTES, index_start + 2), (ERR_TEMPLATE_BYTES, template_start + 5))
    good = 0
    upsets = []
    for source, base in targets:
        for _ in range(20):
            sample_record(scenario, by_sample, samples[int(rng.integers(len(samples)))])
            good += 1
        plans = [ReadPlan() for _ in scenario.template_lengths()]
        beats = corrupt(rng, build_good(scenario, plans), "keep_last")
        beat = 1 + base // BEAT_BYTES
        if beat >= len(beats) - 1:
            raise ValueError("the upset byte must lie before the last beat")
        upsets.append((scenario.record_count, beat, 9 * (base % BEAT_BYTES) + int(rng.integers(8)),
                       source, good))
        scenario.add_beats(beats)
    for _ in range(20):
        sample_record(scenario, by_sample, samples[int(rng.integers(len(samples)))])
    block = scenario.simulate()
    block.delivery.errors += [(source, beat, sequence) for _, beat, _, source, sequence in upsets]
    scenario.check_error_log = True
    scenario.extra_run["beat_upsets"] = len(upsets)
    for number, (record, beat, bit_index, _, _) in enumerate(upsets):
        scenario.extra_run.update({"beat_upset%d_record" % number: record,
                                   "beat_upset%d_beat" % number: beat,
                                   "beat_upset%d_bit" % number: bit_index})


# ring writes in flight
# 1,024-byte records fill a 4 KiB chunk every 4 records and post a yield event
# about every 9 records of a sample, while responses take 1,800 cycles or more.
# More completions and events wait for their ring write responses than the
# ring unit keeps (8 and 4), with few record bursts outstanding, and both ring
# bases sit 16 bytes off so that no two entries share a write.

def kind_ring_load(scenario):
    config = scenario.configure(full_beat_structure(32), cpl_log2=4, evt_log2=4)
    config.cpl_base += 0x10
    config.evt_base += 0x10
    samples, by_sample = turn_samples(scenario, 2)
    for number in range(240):
        sample_record(scenario, by_sample, samples[number % 2])
    scenario.run.update(wlat_min=1800, wlat_max=2000, cons_delay=0, cpl_cons_delay=0)


# free-ring read errors

def kind_read_error(scenario):
    # The host raises its producer index one entry at a time while reads take
    # over 1,000 cycles, so many one-entry reads are in flight, and the sixth
    # read is answered with SLVERR. Prefetch stops until the resume command and
    # then reads again from its consumer index, so every chunk is used in ring
    # order as without the error.
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 48)
    for _ in range(240):
        sample_record(scenario, by_sample, samples[int(rng.integers(len(samples)))])
    block = scenario.simulate()
    block.delivery.errors.append((ERR_READ_RESPONSE, UNKNOWN_FIELD, 0))
    scenario.check_error_log = True
    scenario.run.update(rlat_min=1000, rlat_max=1400, rresp_err_at=5)
    scenario.extra_run.update(free_trickle=len(scenario.free_entries) - 8, trickle_gap=16,
                              read_error=1)


# space-saving table

SPACE_SHAPE = [(TEMPLATE, 38), (INDEX, 10), (INDEX, 10), (TEMPLATE, 38)]
LOW_QUALITY = ReadPlan(quality_low=2, quality_high=15)


class UndeterminedPool:
    # index read pairs that go to undetermined with route 1, 2 or 3, drawn with a
    # skew: a few frequent ones and a long tail with weights 1 / rank
    def __init__(self, scenario, close_pair, tail):
        rng = scenario.rng
        self.scenario = scenario
        self.used = {tuple(bases) for _, bases in scenario.barcode_sets[0]}
        self.close_pair = close_pair
        unknown = [pair for pair in scenario.unassigned]
        rng.shuffle(unknown)
        self.frequent = [("unknown", unknown[0]), ("unknown", unknown[1]),
                         ("none", self.fresh_sequence()), ("ambiguous", None)]
        self.tail = [("unknown", pair) for pair in unknown[2:2 + tail // 2]]
        while len(self.tail) < tail:
            self.tail.append(("none", self.fresh_sequence()))
        weights = 1.0 / np.arange(1, len(self.tail) + 1)
        self.tail_weights = weights / weights.sum()

    def fresh_sequence(self):
        # at distance 3 or more from every barcode of index read 1 and every earlier one
        rng = self.scenario.rng
        while True:
            candidate = tuple(int(base) for base in rng.integers(0, 4, 10))
            if all(sum(a != b for a, b in zip(candidate, other)) >= 3 for other in self.used):
                self.used.add(candidate)
                return candidate

    def reads(self, source):
        scenario = self.scenario
        rng = scenario.rng
        kind, value = source
        ids2 = [barcode_id for barcode_id, _ in scenario.barcode_sets[1]]
        if kind == "unknown":
            return scenario.indexes_for(value, ["exact", "exact"])
        second = index_calls(rng, scenario.barcode(1, ids2[int(rng.integers(len(ids2)))]),
                             "exact")
        if kind == "none":
            return [index_calls(rng, value, "exact"), second]
        return [index_calls(rng, halfway(rng, *self.close_pair), "exact"), second]

    def draw(self):
        rng = self.scenario.rng
        if rng.random() < 0.3:
            return self.frequent[int(rng.integers(len(self.frequent)))]
        return self.tail[int(rng.choice(len(self.tail), p=self.tail_weights))]


def space_record(scenario, reads, low_quality):
    plan = LOW_QUALITY if low_quality else ReadPlan()
    scenario.add_record(reads, [plan, plan])


def space_traffic(scenario, pool, count):
    rng = scenario.rng
    for number in range(count):
        low_quality = rng.random() < 0.1
        if rng.random() < 0.3:
            id1, id2, _, _ = scenario.pair_list[int(rng.integers(len(scenario.pair_list)))]
            space_record(scenario, scenario.indexes_for((id1, id2), ["exact", "exact"]),
                         low_quality)
        else:
            space_record(scenario, pool.reads(pool.draw()), low_quality)
        # back-to-back misses, and a miss followed by a hit on the new key
        if number % 97 == 96:
            first = ("none", pool.fresh_sequence())
            second = ("none", pool.fresh_sequence())
            for source in (first, second, first, ("none", pool.fresh_sequence()), first):
                space_record(scenario, pool.reads(source), False)


def kind_space_saving(scenario):
    rng = scenario.rng
    config = scenario.configure(SPACE_SHAPE, cpl_log2=8)
    first = random_barcodes(rng, 10, 12)
    # two barcodes at distance two, so a read between them is ambiguous
    close = list(first[0])
    close[1] = (close[1] + 1) % 4
    close[8] = (close[8] + 2) % 4
    close = tuple(close)
    if any(sum(a != b for a, b in zip(close, other)) < 3 for other in first[1:]):
        raise ValueError("the close barcode lies near a third one")
    scenario.set_barcodes(0, first + [close])
    scenario.set_barcodes(1, random_barcodes(rng, 10, 12))
    samples = rng.choice(scenario.build.samples, 8, replace=False)
    scenario.assign_pairs(0.5, samples, [2])
    # a failing sample record goes to undetermined with route 4, and a failing
    # undetermined record is dropped, which still updates the table
    config.profiles[1] = Profile(k=38, qmean=20, action=DROP)
    config.profiles[2] = Profile(k=38, qmean=20, action=UNDETERMINED)
    config.undet_profile = 1
    pool = UndeterminedPool(scenario, (first[0], close), 120)
    space_traffic(scenario, pool, 700)
    scenario.upsets.setdefault(scenario.record_count, []).append(("space_clear",))
    scenario.extra_run.update(pause_beats=len(scenario.beats), pause_records=scenario.record_count,
                              space_clear=1)
    space_traffic(scenario, pool, 400)
    scenario.extra_run["space_watch"] = 1
    block = scenario.simulate()
    if sum(block.space.valid) != 64 or block.space.minimum < 2:
        raise ValueError("the table must be full and past its first minimum")


# space-saving keys that share one search signature
# The table used to find a key by a 12-bit fold of its four half keys (half 1A
# as it is, 1B, 2A and 2B rotated left by 3, 5 and 9 bits) and spent a cycle on
# each extra entry with the same fold. Index read 1 is held constant, and each
# change of a base in half 2A is matched by the same change of the base of half
# 2B that lands on the same folded bits, so every key folds to one value.

SIGNATURE_TURNS = (0, 3, 5, 9)
HALF_MASK = 0xFFF
COLLIDE_KEYS = 256
COLLIDE_RECORDS = 6000
COLLIDE_FLOOR = 95


def old_signature(key):
    folded = 0
    for number, turn in enumerate(SIGNATURE_TURNS):
        half = (key >> (12 * number)) & HALF_MASK
        folded ^= ((half << turn) | (half >> (12 - turn))) & HALF_MASK
    return folded


def partner_bases(length):
    # base j of half A moves bits 2j+5 of the fold, and base k of half B bits 2k+9
    length_a, length_b = half_lengths(length)
    pairs = []
    for base_a in range(length_a):
        base_b = (base_a + 4) % 6
        if base_b < length_b:
            pairs.append((base_a, length_a + base_b))
    return pairs


def colliding_reads(root, count):
    pairs = partner_bases(len(root))
    if 4 ** len(pairs) < count:
        raise ValueError("%d bases of index read 2 give fewer than %d keys" % (len(root), count))
    reads = []
    for number in range(count):
        read = list(root)
        for place, (base_a, base_b) in enumerate(pairs):
            change = (number >> (2 * place)) & 3
            read[base_a] ^= change
            read[base_b] ^= change
        reads.append(tuple(read))
    return reads


class CollideBlock(Block):
    def __init__(self, *args):
        super().__init__(*args)
        self.space = TracedSpace()


def kind_space_collide(scenario):
    # Odd seeds use 4 KiB chunks, which the undetermined context closes every
    # 32 records. Even seeds use 64 KiB chunks, so chunk turnover barely moves
    # the acceptance figure.
    rng = scenario.rng
    scenario.block_class = CollideBlock
    chunk_kib = 4 if scenario.seed % 2 else 64
    scenario.configure(SPACE_SHAPE, chunk_kib=chunk_kib, cpl_log2=13, evt_log2=10)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 12))
    samples = rng.choice(scenario.build.samples, 8, replace=False)
    scenario.assign_pairs(0.5, samples, [0])
    scenario.free_spare = 16

    # index read 1 at distance 3 or more from its barcodes, so every record misses
    barcodes_1 = [bases for _, bases in scenario.barcode_sets[0]]
    first = random_barcodes(rng, 10, 1, avoid=barcodes_1)[0]
    root = tuple(int(base) for base in rng.integers(0, 4, 10))
    seconds = colliding_reads(root, COLLIDE_KEYS)
    keys = {pair_key([first, second]) for second in seconds}
    if len(keys) != COLLIDE_KEYS or len({old_signature(key) for key in keys}) != 1:
        raise ValueError("the keys do not share one signature")

    # 64 distinct keys fill the table, then a skewed draw gives hits and misses
    order = [int(number) for number in rng.permutation(COLLIDE_KEYS)]
    weights = 1.0 / np.arange(1, COLLIDE_KEYS + 1)
    weights /= weights.sum()
    picks = order[:SPACE_ENTRIES]
    picks += [order[int(rank)] for rank in
              rng.choice(COLLIDE_KEYS, COLLIDE_RECORDS - SPACE_ENTRIES, p=weights)]
    for pick in picks:
        reads = [index_calls(rng, first, "exact"), index_calls(rng, seconds[pick], "exact")]
        scenario.add_record(reads, [ReadPlan(), ReadPlan()])

    scenario.run.update(wlat_min=200, wlat_max=768, rlat_min=200, rlat_max=768)
    scenario.extra_run.update(space_compare=1, acceptance_floor=COLLIDE_FLOOR)
    block = scenario.simulate()
    if any(record.context != scenario.build.undetermined for record in block.records):
        raise ValueError("a record left the undetermined context")
    hits = sum(1 for _, _, hit in block.space.trace if hit)
    misses = len(block.space.trace) - hits
    if len(block.space.trace) != COLLIDE_RECORDS or min(hits, misses) < COLLIDE_RECORDS // 10:
        raise ValueError("%d hits and %d misses" % (hits, misses))


# space-saving entry upset

class TracedSpace(SpaceSaving):
    # every update as (record sequence, entry, hit)
    def __init__(self):
        self.trace = []
        self.sequence = 0
        super().__init__()

    def update(self, key):
        hit = key in self.where
        entry = super().update(key)
        self.trace.append((self.sequence, entry, hit))
        return entry


class SpaceUpsetBlock(Block):
    def __init__(self, *args):
        super().__init__(*args)
        self.space = TracedSpace()
        self.space_pause = None

    def process(self, header, body, read_id):
        self.space.sequence = len(self.records)
        return super().process(header, body, read_id)

    def apply_upsets(self, sequence):
        upsets = self.upsets.get(sequence, ())
        if any(upset[0] == "space_parity" for upset in upsets):
            self.space_pause = (sequence, self.space.table())
            self.upsets[sequence] = [upset for upset in upsets if upset[0] != "space_parity"]
            super().apply_upsets(sequence)
            self.upsets[sequence] = upsets
            return
        super().apply_upsets(sequence)


# register file row bit of the error field's low byte parity
SPACE_ERROR_PARITY_BIT = 88


def kind_space_upset(scenario):
    # A parity bit of one entry's error field is flipped at a pause. The window
    # read at the pause reports it, and the first record that hits the entry
    # reports it again and rewrites it with fresh parity.
    rng = scenario.rng
    scenario.block_class = SpaceUpsetBlock
    config = scenario.configure(SPACE_SHAPE, cpl_log2=8)
    first = random_barcodes(rng, 10, 12)
    close = list(first[0])
    close[1] = (close[1] + 1) % 4
    close[8] = (close[8] + 2) % 4
    close = tuple(close)
    if any(sum(a != b for a, b in zip(close, other)) < 3 for other in first[1:]):
        raise ValueError("the close barcode lies near a third one")
    scenario.set_barcodes(0, first + [close])
    scenario.set_barcodes(1, random_barcodes(rng, 10, 12))
    samples = rng.choice(scenario.build.samples, 8, replace=False)
    scenario.assign_pairs(0.5, samples, [0])
    pool = UndeterminedPool(scenario, (first[0], close), 40)
    space_traffic(scenario, pool, 250)
    pause = scenario.record_count
    scenario.upsets.setdefault(pause, []).append(("space_parity",))
    scenario.extra_run.update(pause_beats=len(scenario.beats), pause_records=pause)
    space_traffic(scenario, pool, 150)
    block = scenario.simulate()

    # the entry whose next update after the pause is a hit
    first_update = {}
    for sequence, entry, hit in block.space.trace:
        if sequence >= pause and entry not in first_update:
            first_update[entry] = (sequence, hit)
    candidates = sorted((sequence, entry) for entry, (sequence, hit) in first_update.items()
                        if hit)
    if not candidates or block.space_pause is None:
        raise ValueError("no entry is hit after the pause")
    sequence, entry = candidates[0]
    block.delivery.errors += [(ERR_SPACE_SAVING, entry, 0), (ERR_SPACE_SAVING, entry, sequence)]
    scenario.check_error_log = True
    scenario.extra_run.update(upset_kind=UPSET_CODES["space"], upset_index=entry,
                              upset_bit=SPACE_ERROR_PARITY_BIT)
    scenario.extra_run.update(("upset_word%d" % number, word)
                              for number, word in enumerate(block.space_pause[1][entry]))


# drain under traffic
# No context reaches half range, so the only events are the drains' posts and
# markers, whose timing the model cannot know. The bench checks them against
# the model's counter totals instead of an event list.

def kind_drain(scenario):
    rng = scenario.rng
    config = scenario.configure(SPACE_SHAPE, cpl_log2=8, evt_log2=1)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 8))
    samples = rng.choice(scenario.build.samples, 24, replace=False)
    scenario.assign_pairs(1.0, samples, [0, 1])
    config.profiles[1] = Profile(k=38, qmean=20, action=DROP)
    weights = {"exact": 0.9, "mismatch_a": 0.05, "mismatch_b": 0.05}
    kinds = list(MALFORMED_KINDS)
    for number in range(1600):
        plans = [LOW_QUALITY if rng.random() < 0.1 else ReadPlan() for _ in range(2)]
        if rng.random() < 0.02:
            good = build_good(scenario, plans)
            scenario.add_beats(corrupt(rng, good, kinds[int(rng.integers(len(kinds)))]))
        else:
            pair = None if rng.random() < 0.02 else scenario.pick_pair()
            scenario.mixed_record(weights, plans, unknown_rate=1.0 if pair is None else 0.0,
                                  pair=pair)
    # a 2-entry event ring that the host empties every 2,000 cycles stays full
    # through most of each drain, and the stream runs on through both drains
    scenario.run.update(cons_delay=2000, cpl_cons_delay=0, gap_pct=90)
    scenario.extra_run.update(drain_first=150, drain_second=600)
    block = scenario.simulate()
    if block.counters.events:
        raise ValueError("a context reached half range")


# requests that meet at the register port

STATUS_SWEEP_DONE = 1
STATUS_IDLE = 2
CMD_DRAIN = 1
CMD_FLUSH = 2
TBL_READ = 1
TBL_WRITE = 2
PAIR_TABLE = 4


def kind_sweep_meet(scenario):
    # The smoke folder, with window, run and command writes and register reads
    # placed before the sweeps end. STATUS reads 0 after them, so every one of
    # them met the sweeps.
    kind_smoke(scenario)
    scenario.place_tables()
    table, bucket, _ = table_loads(scenario.barcodes, scenario.pairs)[0]
    config = scenario.config
    scenario.csr_prefix = [
        "# window, run and commands while the sweeps run",
        "W %03x %08x" % (REG_TBL_SEL, table),
        "W %03x %08x" % (REG_TBL_INDEX, bucket),
        "E %03x %08x" % (REG_TBL_CMD, TBL_READ),
        "E %03x %08x" % (REG_CTRL, 1),
        "E %03x %08x" % (REG_CMD, CMD_DRAIN),
        "E %03x %08x" % (REG_UNDET_PROFILE, (config.undet_profile + 5) & 15),
        "E %03x %08x" % (REG_CHUNK_SIZE, 1),
        "R %03x %08x" % (REG_CTRL, 0),
        "R %03x %08x" % (REG_UNDET_PROFILE, 0),
        "R %03x %08x" % (REG_CHUNK_SIZE, 0),
        "R %03x %08x" % (REG_TBL_SEL, table),
        "R %03x %08x" % (REG_TBL_INDEX, bucket),
        "R %03x %08x" % (REG_TBL_STATUS, 0),
        "R %03x %08x" % (REG_STATUS, 0)]


def ring_registers(config):
    return ((REG_CPL_RING, config.cpl_base, config.cpl_log2, 0x20),
            (REG_EVT_RING, config.evt_base, config.evt_log2, 0x10),
            (REG_FREE_RING, config.free_base, config.free_log2, 0x8))


def refused_and_kept(offset, value, kept):
    return ["E %03x %08x" % (offset, value), "R %03x %08x" % (offset, kept)]


def kind_idle_meet(scenario):
    # Record 12 is the first of a fifth sample, and the host holds back the free
    # ring after the four chunks that the records before it open, so it waits
    # for a chunk. RUN is cleared while it waits: the block is then not idle,
    # and the window write, the flush and the idle and quiescent classes are
    # refused. Once the chunk comes, the block is idle with chunks open and
    # the quiescent class is still refused.
    samples, by_sample = fault_samples(scenario, 6)
    scenario.place_tables()
    for number in range(12):
        sample_record(scenario, by_sample, samples[number % 4])
    waiting = scenario.record_count
    before = len(scenario.beats)
    sample_record(scenario, by_sample, samples[4])
    for number in range(30):
        sample_record(scenario, by_sample, samples[number % 6])
    block = scenario.simulate()
    earlier = Block(scenario.config, scenario.barcodes, scenario.pairs, scenario.free_entries)
    earlier.run(scenario.beats[:before])
    opened = earlier.delivery.next_free
    chunk_mask = ~(scenario.config.chunk_bytes - 1)
    earlier_chunks = {record.address & chunk_mask for record in earlier.records}
    if block.records[waiting].address & chunk_mask in earlier_chunks:
        raise ValueError("the waiting record must need a chunk of its own")

    config = scenario.config
    table, bucket, words = table_loads(scenario.barcodes, scenario.pairs)[0]
    bucket_bits = (scenario.build.pair_bucket_bits if table == PAIR_TABLE
                   else scenario.build.barcode_bucket_bits)
    code = CHUNK_CODES[config.chunk_kib]
    stalled = ["W %03x %08x" % (REG_CTRL, 0),
               "# a record waits for a chunk with RUN clear, so the block is not idle",
               "R %03x %08x" % (REG_STATUS, STATUS_SWEEP_DONE),
               "W %03x %08x" % (REG_TBL_SEL, table),
               "W %03x %08x" % (REG_TBL_INDEX, bucket),
               "W %03x %08x" % (REG_TBL_DATA0, words[0] ^ 0x5A5A5A5),
               "E %03x %08x" % (REG_TBL_CMD, TBL_WRITE),
               "E %03x %08x" % (REG_CMD, CMD_FLUSH)]
    stalled += refused_and_kept(REG_UNDET_PROFILE, (config.undet_profile + 1) & 15,
                                config.undet_profile)
    stalled += refused_and_kept(REG_CHUNK_SIZE, (code + 1) % 3, code)
    for offset, base, log2_size, step in ring_registers(config):
        stalled += refused_and_kept(offset, (base + step) & 0xFFFFFFFF, base & 0xFFFFFFFF)
        stalled += refused_and_kept(offset + REG_RING_SIZE, log2_size % 15 + 1, log2_size)
    stalled += ["R %03x %08x" % (REG_TBL_STATUS, 0),
                "R %03x %08x" % (REG_STATUS, STATUS_SWEEP_DONE)]

    idle = STATUS_SWEEP_DONE | STATUS_IDLE
    opened_lines = ["# idle with chunks open, so not quiescent",
                    "P %03x %x %x" % (REG_STATUS, STATUS_IDLE, STATUS_IDLE),
                    "R %03x %08x" % (REG_STATUS, idle)]
    opened_lines += refused_and_kept(REG_CHUNK_SIZE, (code + 2) % 3, code)
    for offset, base, log2_size, step in ring_registers(config):
        opened_lines += refused_and_kept(offset, (base + 2 * step) & 0xFFFFFFFF,
                                         base & 0xFFFFFFFF)
        opened_lines += refused_and_kept(offset + REG_RING_SIZE, (log2_size + 1) % 15 + 1,
                                         log2_size)
    opened_lines.append("R %03x %08x" % (REG_STATUS, idle))
    opened_lines.append("# the refused window write left the bucket as stored")
    opened_lines += window_read(table, bucket, words)
    opened_lines.append("# a window write while idle, with the bucket's own words")
    opened_lines += ["W %03x %08x" % (REG_TBL_DATA0 + 4 * slot, word)
                     for slot, word in enumerate(words)]
    opened_lines += ["W %03x %08x" % (REG_TBL_CMD, TBL_WRITE),
                     "P %03x 1 0" % REG_TBL_STATUS]
    opened_lines += window_read(table, bucket, words)

    scenario.scripts = {"meet_stalled.txt": stalled, "meet_idle.txt": opened_lines}
    scenario.extra_run.update(free_hold=opened, hold_records=waiting + 1, meet_table=table,
                              meet_bucket=bucket,
                              meet_other_bucket=(bucket + 1) % (1 << bucket_bits))
    scenario.extra_run.update(("meet_word%d" % slot, word) for slot, word in enumerate(words))


def kind_run_stop(scenario):
    # RUN is cleared three times while a 32-beat record is part way through
    # the stream port. Even seeds add stream gaps and host backpressure.
    rng = scenario.rng
    scenario.configure(full_beat_structure(32))
    samples, by_sample = turn_samples(scenario, 4)
    for number in range(48):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    stops = (5, 17, 30)
    scenario.extra_run["run_stops"] = len(stops)
    for number, record in enumerate(stops):
        scenario.extra_run.update({"run_stop%d_record" % number: record,
                                   "run_stop%d_beat" % number: int(rng.integers(1, 5))})
    if scenario.seed % 2 == 0:
        scenario.run.update(gap_pct=30, ready_pct=70, wlat_max=300)


def kind_window_meet(scenario):
    # Every record carries one barcode pair, so every lookup reads the same
    # buckets, and the bench reads one of them through the window while
    # 4-beat records stream back to back.
    scenario.configure(SPACE_SHAPE, chunk_kib=64)
    samples, by_sample = turn_samples(scenario, 1)
    pair = by_sample[samples[0]][0]
    for _ in range(800):
        scenario.mixed_record({"exact": 1.0}, pair=pair)
    scenario.place_tables()
    body = record_body(scenario.config, next(split_records(scenario.beats[:4])))
    touched = buckets_read(scenario.barcodes, index_reads(scenario.config, body))
    words = scenario.barcodes.words()[0]
    bucket = next(bucket for table, bucket in sorted(touched)
                  if table == 0 and any(words[bucket]))
    scenario.extra_run.update(window_meet=1, meet_table=0, meet_bucket=bucket,
                              acceptance_floor=WINDOW_MEET_FLOOR)
    scenario.extra_run.update(("meet_word%d" % slot, word)
                              for slot, word in enumerate(words[bucket]))


# the lookup is not delayed by window reads, so the port keeps its full rate
WINDOW_MEET_FLOOR = 99
def kind_drain_meet(scenario):
    """The drain kind, with further drain commands while each drain runs."""
    kind_drain(scenario)
    scenario.extra_run["drain_meet"] = 1


# both counter rows of one record
# Sample records meet an upset in their own counter row and in the quarantine
# row, and each reports both rows with its own sequence number. The bench
# reads a space-saving entry whose stored copy took an upset through the
# window once per such record, so each read logs the entry with sequence 0.
# The first read measures how far the window report trails the read and how
# far the record's own row report trails its last beat, and each later read
# is aimed, with a different offset, at the cycle between the record's two
# counter reports. The bench inverts the quarantine row bit again after each
# record has cleared the row. The order of a meeting's three reports depends
# on timing, so they form a group whose order is free.

SPACE_KEYS = 4
PAIR_MEETINGS = 8
PAIR_GAP = 32
ROW_UPSET_BIT = 2


def kind_counter_pair(scenario):
    rng = scenario.rng
    scenario.configure(SPACE_SHAPE, cpl_log2=8, evt_log2=6)
    for index_read in range(2):
        scenario.set_barcodes(index_read, random_barcodes(rng, 10, 6))
    samples = [int(sample) for sample in rng.choice(scenario.build.samples, 12, replace=False)]
    scenario.assign_pairs(0.5, samples, [0])
    by_sample = {}
    for id1, id2, sample, _ in scenario.pair_list:
        by_sample.setdefault(sample, []).append((id1, id2))
    samples = sorted(by_sample)
    if len(samples) < PAIR_MEETINGS + 2:
        raise ValueError("too few samples")
    targets = samples[:PAIR_MEETINGS]
    others = samples[PAIR_MEETINGS:]
    unknown = list(scenario.unassigned)
    keys = [unknown[int(number)] for number in rng.permutation(len(unknown))[:SPACE_KEYS]]
    window_entry = SPACE_KEYS - 1

    def undetermined(pair):
        scenario.add_record(scenario.indexes_for(pair, ["exact", "exact"]),
                            [ReadPlan(), ReadPlan()])

    def filler(count):
        # no target record and no hit on the window entry
        for number in range(count):
            if number % 4 == 0:
                undetermined(keys[int(rng.integers(window_entry))])
            else:
                sample_record(scenario, by_sample, others[int(rng.integers(len(others)))])

    # the keys fill entries 0 to 3 in order, and every sample counts some records
    for pair in keys:
        undetermined(pair)
    for sample in samples:
        for _ in range(3):
            sample_record(scenario, by_sample, sample)
    filler(12)

    pause = scenario.record_count
    pause_beats = len(scenario.beats)
    quarantine = scenario.build.quarantine
    meetings = []
    for target in targets:
        meetings.append(scenario.record_count)
        sample_record(scenario, by_sample, target)
        filler(PAIR_GAP)
    filler(8)

    scenario.upsets[pause] = [("counter", target, ROW_UPSET_BIT) for target in targets]
    for sequence in meetings:
        scenario.upsets.setdefault(sequence, []).append(
            ("counter", quarantine, ROW_UPSET_BIT))
    block = scenario.simulate()
    before = Block(scenario.config, scenario.barcodes, scenario.pairs, scenario.free_entries)
    before.run(scenario.beats[:pause_beats])
    for entry, (id1, id2) in enumerate(keys):
        key = pair_key([scenario.barcode(0, id1), scenario.barcode(1, id2)])
        if before.space.where.get(key) != entry:
            raise ValueError("key %d must sit in entry %d at the pause" % (entry, entry))
    if block.space.table()[window_entry] != before.space.table()[window_entry]:
        raise ValueError("no record may update the window entry after the pause")

    # each meeting's two counter reports and its window read, one group each
    expected = []
    for target, sequence in zip(targets, meetings):
        expected += [(ERR_COUNTER, target, sequence), (ERR_COUNTER, quarantine, sequence)]
    if block.delivery.errors != expected:
        raise ValueError("unexpected reports %s" % block.delivery.errors)
    block.delivery.errors[:] = [
        report for number, sequence in enumerate(meetings) for report in (
            (ERR_COUNTER, targets[number], sequence, number + 1),
            (ERR_COUNTER, quarantine, sequence, number + 1),
            (ERR_SPACE_SAVING, window_entry, 0, number + 1))]
    if [event[0] & 0xFF for event in block.events()] != [2] * (2 * PAIR_MEETINGS):
        raise ValueError("the suspect posts must be the only events")

    # the host takes ring entries only after the last meeting
    scenario.run.update(cons_delay=20000, cpl_cons_delay=20000)
    scenario.extra_run.update(pause_beats=pause_beats, pause_records=pause,
                              upset_kind=UPSET_CODES["counter_pair"], upset_index=targets[0],
                              upset_bit=ROW_UPSET_BIT,
                              pair_quarantine=quarantine, pair_count=PAIR_MEETINGS,
                              space_bit=SPACE_ERROR_PARITY_BIT, window_entry=window_entry)
    for number, (target, sequence) in enumerate(zip(targets, meetings)):
        scenario.extra_run.update({"pair_target%d" % number: target,
                                   "pair_record%d" % number: sequence})
    scenario.extra_run.update(("window_word%d" % number, word)
                              for number, word in enumerate(before.space.table()[window_entry]))


def record_beat_count(beats, records):
    # beats of the first given number of records
    count = 0
    for number, beat in enumerate(beats):
        if records == 0:
            return number
        if beat.last:
            records -= 1
    if records == 0:
        return len(beats)
    raise ValueError("fewer records than asked for")


# the ring unit's completion queue full
# Sixteen samples take 1,024-byte records in turn, so each closes a 4 KiB
# chunk every 64 records and the sixteen close within 16 records of each
# other. The host holds every write response for 20,000 cycles from the 200th
# record on, so the closed chunks wait in the ring unit's completion queue
# until it holds its 16 entries and commit stalls. When the responses flow
# again, the completions become ready together and go out as pairs.

CPL_QUEUE_ENTRIES = 16


def kind_cpl_queue_fill(scenario):
    scenario.configure(full_beat_structure(32), cpl_log2=10, evt_log2=8)
    samples, by_sample = turn_samples(scenario, 16)
    for number in range(640):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    scenario.run.update(wlat_min=100, wlat_max=300, cons_delay=0, cpl_cons_delay=0)
    scenario.extra_run.update(cpl_queue_fill=CPL_QUEUE_ENTRIES, bresp_hold_records=200,
                              bresp_hold_cycles=20000)


# two upsets in one ring entry store row
# The event ring has two entries and the host takes events only 3,000 cycles
# after they land, so later events wait in the ring unit. The bench inverts
# two bits in different bytes of the row of the third event right after the
# row is written. The event must go out with its entry parity flag, and the
# row is logged once with sequence 0.

ERR_RING_STORE = 16
RING_PAIR_EVENT = 2
RING_PAIR_BITS = (0, 63)


def kind_ring_store_pair(scenario):
    samples, by_sample = fault_samples(scenario, 4)
    scenario.config.evt_log2 = 1
    for number in range(400):
        sample_record(scenario, by_sample, samples[number % 4])
    block = scenario.simulate()
    if len(block.events()) <= RING_PAIR_EVENT + 1:
        raise ValueError("too few events")
    block.delivery.errors.append((ERR_RING_STORE, UNKNOWN_FIELD, 0))
    scenario.check_error_log = True
    scenario.run.update(cons_delay=3000, cpl_cons_delay=0)
    scenario.extra_run.update(ring_pair_event=RING_PAIR_EVENT, ring_pair_bit0=RING_PAIR_BITS[0],
                              ring_pair_bit1=RING_PAIR_BITS[1])


# completion and event rings set up again while quiescent
# Records of 1,024 bytes all go to the undetermined context, four to a 4 KiB
# chunk, with a yield post every 9 records. After the first part RUN is
# cleared, the counters are drained, every chunk is flushed and every entry is
# taken. New rings are cleared and set up, and the rest of the records follow.
# The indices are checked after every set-up write. The host then takes the
# producer index that it reads as its consumer index, as software would, and
# takes entries by their phase bit.

REG_RING_PROD = 0x00C
REG_RING_CONS = 0x010
RING_SETUP_SHAPE = [(TEMPLATE, 992)]
RING_SETUP_MOVE = (1 << 32) + 0x300000
# records before and after the set-up, free entries the block reads before it,
# old and new log2 sizes, and the registers written for each ring
RING_SETUP_PLANS = {
    1: dict(first=8, second=60, free_read=10, cpl=(1, 1), evt=(1, 2),
            writes={"cpl": ("lo", "hi", "size"), "evt": ("lo", "hi", "size")}),
    2: dict(first=8, second=60, free_read=10, cpl=(1, 1), evt=(1, 1),
            writes={"cpl": ("lo",), "evt": ("hi",)}),
    3: dict(first=1629, second=40, free_read=458, cpl=(4, 6), evt=(8, 7), free_log2=4,
            writes={"cpl": ("lo", "hi", "size"), "evt": ("size",),
                    "free": ("lo", "hi", "size")}),
    # the host takes the drain and flush entries but leaves its consumer
    # indices behind, 17 completions past a new ring of 4
    4: dict(first=8, second=60, free_read=19, cpl=(8, 2), evt=(1, 1), lag=True,
            writes={"cpl": ("size",), "evt": ("lo", "hi", "size")}),
    # only the free ring is set up, so the other two go on from their indices
    5: dict(first=1629, second=40, free_read=458, cpl=(4, 4), evt=(8, 8), free_log2=4,
            writes={"free": ("lo", "hi", "size")}),
}


def moved_base(base, writes):
    if "lo" in writes:
        base += RING_SETUP_MOVE & 0xFFFFFFFF
    if "hi" in writes:
        base += RING_SETUP_MOVE & ~0xFFFFFFFF
    return base


def kind_ring_setup(scenario):
    plan = RING_SETUP_PLANS[scenario.seed]
    config = scenario.configure(RING_SETUP_SHAPE, cpl_log2=plan["cpl"][0],
                                evt_log2=plan["evt"][0])
    for _ in range(plan["first"]):
        scenario.add_record([], [ReadPlan()])
    pause = scenario.record_count
    pause_beats = len(scenario.beats)
    for _ in range(plan["second"]):
        scenario.add_record([], [ReadPlan()])
    writes = plan["writes"]
    new_log2 = {}
    for name in ("cpl", "evt"):
        names = writes.get(name, ())
        new_log2[name] = None if not names else plan[name][1] if "size" in names else SIZE_KEPT
    scenario.upsets[pause] = [("ring_setup", plan["free_read"], new_log2["cpl"],
                               new_log2["evt"])]
    scenario.pool_extra = plan["free_read"]
    block = scenario.simulate()
    if block.delivery.next_free > len(scenario.free_entries):
        raise ValueError("the free ring holds too few entries")

    # indices before the set-up, with every entry taken
    rings = {"cpl": RingIndices(config.cpl_log2), "evt": RingIndices(config.evt_log2),
             "free": RingIndices(config.free_log2, phased=False)}
    rings["cpl"].producer = rings["cpl"].consumer = block.setup_after[0]
    rings["evt"].producer = rings["evt"].consumer = block.setup_after[1]
    if plan.get("lag"):
        rings["cpl"].consumer, rings["evt"].consumer = block.setup_before
        scenario.extra_run["setup_lag"] = 1
    rings["free"].producer = rings["free"].consumer = plan["free_read"]
    if (block.events()[block.setup_after[1] - 1][0] & 0xFF) != EVT_DRAIN_DONE:
        raise ValueError("the drain marker must be the last event before the set-up")

    registers = {"cpl": (REG_CPL_RING, config.cpl_base, plan["cpl"][1]),
                 "evt": (REG_EVT_RING, config.evt_base, plan["evt"][1]),
                 "free": (REG_FREE_RING, config.free_base, plan.get("free_log2"))}
    lines = ["# indices before the set-up"]
    for name in ("cpl", "evt", "free"):
        offset = registers[name][0]
        lines += ["R %03x %08x" % (offset + REG_RING_PROD, rings[name].producer),
                  "R %03x %08x" % (offset + REG_RING_CONS, rings[name].consumer)]
    new_rings = {}
    for name in ("cpl", "evt", "free"):
        offset, base, log2_size = registers[name]
        names = writes.get(name, ())
        base = moved_base(base, names)
        new_rings[name] = (base, log2_size if "size" in names else rings[name].log2_size)
        if names:
            lines.append("# %s ring set-up" % name)
        for register in names:
            if register == "lo":
                lines.append("W %03x %08x" % (offset, base & 0xFFFFFFFF))
                rings[name].set_up()
            elif register == "hi":
                lines.append("W %03x %08x" % (offset + 4, base >> 32))
                rings[name].set_up()
            else:
                lines.append("W %03x %08x" % (offset + REG_RING_SIZE, log2_size))
                rings[name].set_up(log2_size)
            lines += ["R %03x %08x" % (offset + REG_RING_PROD, rings[name].producer),
                      "R %03x %08x" % (offset + REG_RING_CONS, rings[name].consumer)]
    scenario.scripts["ring_setup.txt"] = lines

    # the host fills the new free ring from its producer index on
    later = scenario.free_entries[plan["free_read"]:]
    free = rings["free"]
    if len(later) > (1 << free.log2_size):
        raise ValueError("the new free ring is too small")
    if "free" in writes:
        scenario.scripts["free_setup.txt"] = [
            "%x %016x" % (free.slot(free.producer + number), entry)
            for number, entry in enumerate(later)]
    scenario.extra_run.update(
        ring_setup=1, pause_beats=pause_beats, pause_records=pause,
        free_first=plan["free_read"], setup_cpl=block.setup_after[0],
        setup_evt=block.setup_after[1], setup_free_prod=free.producer + len(later))
    for name in ("cpl", "evt", "free"):
        if writes.get(name):
            scenario.extra_run.update({"new_%s_base" % name: new_rings[name][0],
                                       "new_%s_log2" % name: new_rings[name][1]})


# drain posts against half-range posts
# 300 samples count one record each, so a drain posts 300 rows. While it runs,
# 200 records that match no barcode go to the undetermined context, whose
# yield reaches half range every 9 records. The drain reads the undetermined
# row at a time that the model cannot know, so the model gives the posts and
# the row left for every number of those records that it can follow.

DRAIN_POSTS_SHAPE = [(INDEX, 8), (TEMPLATE, 984)]
DRAIN_POSTS_SAMPLES = 300
DRAIN_POSTS_MISSES = 200
DRAIN_POSTS_EVT_LOG2 = {1: 5, 2: 1, 3: 2}


class TracedCounters(Counters):
    def __init__(self):
        super().__init__()
        self.trace = []

    def add(self, context, deltas):
        self.trace.append((context, tuple(deltas)))
        super().add(context, deltas)


class DrainPostsBlock(Block):
    def __init__(self, *args):
        super().__init__(*args)
        self.counters = TracedCounters()


def drain_cuts(deltas, context):
    # the undetermined posts and the row left when the drain reads the row
    # after the first cut records
    cuts = []
    for cut in range(len(deltas) + 1):
        counters = Counters()
        drained = None
        for number, delta in enumerate(deltas):
            if number == cut:
                drained = counters.rows.pop(context, None)
            counters.add(context, delta)
        if cut == len(deltas):
            drained = counters.rows.pop(context, None)
        drained = counter_event(context, drained) if drained and any(drained) else None
        cuts.append((counters.events, drained, counters.rows.get(context, [0] * 6)))
    return cuts


def kind_drain_posts(scenario):
    rng = scenario.rng
    config = scenario.configure(DRAIN_POSTS_SHAPE, evt_log2=DRAIN_POSTS_EVT_LOG2[scenario.seed])
    scenario.block_class = DrainPostsBlock
    barcodes = random_barcodes(rng, 8, DRAIN_POSTS_SAMPLES)
    scenario.set_barcodes(0, barcodes)
    samples = rng.choice(scenario.build.samples, DRAIN_POSTS_SAMPLES, replace=False)
    scenario.assign_pairs(1.0, samples, [0])
    if len({sample for _, _, sample, _ in scenario.pair_list}) != DRAIN_POSTS_SAMPLES:
        raise ValueError("every sample needs a pair of its own")
    for id1, id2, _, _ in scenario.pair_list:
        scenario.mixed_record({"exact": 1.0}, pair=(id1, id2))
    pause = scenario.record_count
    pause_beats = len(scenario.beats)
    for _ in range(DRAIN_POSTS_MISSES):
        read = random_barcodes(rng, 8, 1, min_distance=2, avoid=barcodes)[0]
        scenario.add_record([index_calls(rng, read, "exact")], [ReadPlan()])
    scenario.upsets[pause] = [("drain",)]
    scenario.free_spare = 8
    scenario.run.update(wlat_min=2, wlat_max=20)
    if scenario.seed > 1:
        # The records are spread over the drain, so the drain reads the
        # undetermined row between two of them. A slow host keeps the event
        # ring full, so posts wait long for the ring unit.
        scenario.run.update(gap_pct=70, cons_delay=300)
    block = scenario.simulate()

    undetermined = scenario.build.undetermined
    if any(record.context != undetermined for record in block.records[pause:]):
        raise ValueError("a record after the drain matched a barcode")
    deltas = [delta for context, delta in block.counters.trace[pause:]]
    posts = block.counters.events[:DRAIN_POSTS_SAMPLES + 1]
    if (len({words[0] for words in posts[:-1]}) != DRAIN_POSTS_SAMPLES
            or posts[-1][0] != EVT_DRAIN_DONE):
        raise ValueError("the drain must post every sample row once, then its marker")
    lines = ["# undetermined context, then the drain posts of the samples and the marker,",
             "# phase bit clear, then per cut: c cut, h half-range post, d drain post,",
             "# r row left, and p index phase for every index",
             "u %x" % undetermined]
    lines += ["s " + hex_line(words) for words in posts]
    for cut, (events, drained, row) in enumerate(drain_cuts(deltas, undetermined)):
        lines.append("c %x" % cut)
        lines += ["h " + hex_line(words) for words in events]
        if drained:
            lines.append("d " + hex_line(drained))
        lines.append("r " + " ".join("%x" % value for value in row))
    most = len(posts) + len(deltas)
    ring = RingIndices(config.evt_log2)
    lines += ["p %x %x" % (index, ring.phase(index) >> 31) for index in range(most + 1)]
    scenario.scripts["expect_drain_posts.txt"] = lines
    scenario.extra_run.update(drain_posts=1, pause_beats=pause_beats, pause_records=pause)


# driver

def generate_kind(kind, seed, build, out, chunk_kib=None):
    if kind in SCRUB_TIMING_KINDS:
        generate_scrub_timing(kind, seed, build, out)
        return
    if kind not in KINDS:
        import mdk_integrity
        mdk_integrity.generate_kind(kind, seed, build, out)
        return
    if kind == "reset":
        first = Scenario(seed, build, 0)
        kind_mixed(first, 160)
        first.run.update(wlat_max=768, rlat_max=300, ready_pct=70, gap_pct=10)
        first.simulate()
        first.extra_run["reset_after_beats"] = reset_point(first)
        write_test(first, out)
        second = Scenario(seed, build, 1)
        second.checks = True
        kind_mixed(second, 160)
        second.simulate()
        write_test(second, os.path.join(out, "phase2"))
        return
    scenario = Scenario(seed, build)
    if kind == "smoke":
        kind_smoke(scenario)
    elif kind == "match":
        kind_match(scenario)
    elif kind == "actions":
        kind_actions(scenario)
    elif kind == "chunks":
        kind_chunks(scenario, chunk_kib or (16 if seed % 2 == 0 else 64))
    elif kind == "backpressure":
        kind_backpressure(scenario)
    elif kind == "malformed":
        kind_malformed(scenario)
    elif kind == "freering":
        kind_freering(scenario)
    elif kind == "rings":
        kind_rings(scenario)
    elif kind == "throughput12":
        kind_throughput(scenario, [(TEMPLATE, 151), (INDEX, 10), (INDEX, 10), (TEMPLATE, 151)])
    elif kind == "prefetch_upset":
        kind_prefetch_upset(scenario)
    elif kind in ("context_upset", "counter_upset"):
        kind_entry_upset(scenario, kind.split("_")[0])
    elif kind == "bucket_upset":
        kind_bucket_upset(scenario)
    elif kind == "flush":
        kind_flush(scenario)
    elif kind == "flush_meet":
        kind_flush_meet(scenario)
    elif kind == "ring_full":
        kind_ring_full(scenario)
    elif kind == "write_error":
        kind_write_error(scenario)
    elif kind == "space_saving":
        kind_space_saving(scenario)
    elif kind == "drain":
        kind_drain(scenario)
    elif kind == "drain_meet":
        kind_drain_meet(scenario)
    elif kind == "ring_retry":
        kind_ring_retry(scenario)
    elif kind == "ring_taken":
        kind_ring_taken(scenario)
    elif kind == "tracker_full":
        kind_tracker_full(scenario)
    elif kind == "ring_offset":
        kind_ring_offset(scenario)
    elif kind == "read_error":
        kind_read_error(scenario)
    elif kind == "space_upset":
        kind_space_upset(scenario)
    elif kind == "space_collide":
        kind_space_collide(scenario)
    elif kind == "parity_malformed":
        kind_parity_malformed(scenario)
    elif kind == "ring_load":
        kind_ring_load(scenario)
    elif kind == "tracker_limit":
        kind_tracker_limit(scenario)
    elif kind == "throughput4":
        kind_throughput(scenario, [(TEMPLATE, 38), (INDEX, 10), (INDEX, 10), (TEMPLATE, 38)])
    elif kind == "throughput32":
        kind_throughput(scenario, full_beat_structure(32), 6000)
    elif kind == "throughput_mix":
        kind_throughput_mix(scenario, 16, 8000)
    elif kind == "sweep_meet":
        kind_sweep_meet(scenario)
    elif kind == "idle_meet":
        kind_idle_meet(scenario)
    elif kind == "run_stop":
        kind_run_stop(scenario)
    elif kind == "window_meet":
        kind_window_meet(scenario)
    elif kind == "command_rules":
        kind_command_rules(scenario)
    elif kind == "counter_pair":
        kind_counter_pair(scenario)
    elif kind == "cpl_queue_fill":
        kind_cpl_queue_fill(scenario)
    elif kind == "ring_store_pair":
        kind_ring_store_pair(scenario)
    elif kind == "write_error_open":
        kind_write_error_open(scenario)
    elif kind == "parity_open":
        kind_parity_open(scenario)
    elif kind == "write_error_contexts":
        kind_write_error_contexts(scenario)
    elif kind == "records_limit":
        kind_records_limit(scenario)
    elif kind == "ring_setup":
        kind_ring_setup(scenario)
    elif kind == "drain_posts":
        kind_drain_posts(scenario)
    else:
        raise ValueError("unknown test kind %s" % kind)
    if scenario.block is None:
        scenario.simulate()
    write_test(scenario, out)


def generate_scrub_timing(kind, seed, build, out):
    import mdk_integrity
    if kind == "scrub_interval":
        mdk_integrity.generate_kind("scrub_context", seed, build, out)
        lower_scrub_interval(out, mdk_integrity.REG_SCRUB_CTRL)
    elif kind == "scrub_prefetch_traffic":
        # The records after the upset stream at once, so the pass runs under
        # commit traffic, and the bench times the finding against one pass.
        scenario = mdk_integrity.integrity_scenario(seed, build)
        mdk_integrity.kind_scrub_prefetch(scenario)
        scenario.extra_run.update(scrub_deadline=mdk_integrity.PREFETCH_PASS + SCRUB_SLACK,
                                  scrub_source=mdk_integrity.ERR_PREFETCH)
        write_test(scenario, out)
        mdk_integrity.enable_scrub(out)


def lower_scrub_interval(out, register):
    # The slow setting holds for the reads that follow, so the step count is
    # well past 4 when INTERVAL drops to 0. The context pass must still end
    # within the folder's wait, which it only does if the count restarts.
    path = os.path.join(out, "csr.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    at = lines.index("W %03x %08x" % (register, 1))
    slow = 0xFFFF0001
    lines[at:at] = ["W %03x %08x" % (register, slow)] + ["R %03x %08x" % (register, slow)] * 8
    write_lines(path, lines)

    # the bench times the scrub steps after each of these writes
    with open(os.path.join(out, "run.txt"), "a") as handle:
        handle.write("scrub_steps 1\n")


def reset_point(scenario):
    target = len(scenario.beats) // 2
    while scenario.beats[target].last or scenario.beats[target - 1].last:
        target += 1
    return target


def main():
    import mdk_integrity
    parser = argparse.ArgumentParser(description="Generate one top-level test folder.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", required=True,
                        choices=KINDS + mdk_integrity.KINDS + SCRUB_TIMING_KINDS)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="full", choices=sorted(BUILDS))
    parser.add_argument("--chunk-kib", type=int, choices=(4, 16, 64))
    args = parser.parse_args()
    generate_kind(args.test, args.seed, BUILDS[args.build], args.out, args.chunk_kib)
    return 0


if __name__ == "__main__":
    sys.exit(main())
