import os

from mdk_gen import (SCRUB_SLACK, UPSET_CODES, Scenario, fault_samples, random_adapter,
                     random_profiles, sample_record, write_lines, write_test)
from mdk_model import (DROP, ERR_BARCODE_BUCKET, ERR_CONTEXT, ERR_COUNTER, ERR_PREFETCH, FLAG,
                       INDEX, SKIP, TEMPLATE, UMI, UNKNOWN_FIELD, Block, ModelError, index_reads,
                       match_indexes, record_body, split_records)
from mdk_stim import random_barcodes
from mdk_tables import MATCH_ONE, buckets_read

KINDS = ("scrub_bucket", "scrub_pair", "scrub_context", "scrub_counter", "scrub_prefetch",
         "scrub_meet", "scrub_rewrite", "campaign", "context_meet", "scrub_tracker_traffic",
         "campaign_replay")

ERR_PAIR_BUCKET = 5
ERR_TRACKER = 10
PAIR_SELECT = 4
REG_SCRUB_CTRL = 0x030

# scrub pass lengths at INTERVAL 0, in cycles
BUCKET_PASS = 4096
ENTRY_PASS = 16384
PREFETCH_PASS = 1024
TRACKER_PASS = 1024

# campaign
CAMPAIGN_RECORDS = 3000
CAMPAIGN_UPSETS = 280

# Each target has its instances, rows and row width as the RTL stores them,
# and the error log sources that report it. Every target gets CAMPAIGN_FLOOR
# of the upsets and the rest is shared by stored bits, so the small register
# files still see a few dozen upsets. The bench stops on a folder whose
# geometry differs from its instances.
CAMPAIGN_TARGETS = (
    ("barcode", 4, 1024, 124, (4,)),
    ("pair", 1, 1024, 238, (5,)),
    ("context", 1, 4096, 68, (7,)),
    ("counter", 1, 4096, 77, (8,)),
    ("store", 1, 256, 288, (1,)),
    ("wbuf", 1, 128, 288, (9, 6)),
    ("prefetch", 4, 64, 64, (11,)),
    ("tracker", 1, 256, 126, (10,)),
    ("ringstore", 1, 32, 126, (16,)),
    ("keyqueue", 1, 64, 54, (17,)),
    ("writequeue", 1, 8, 36, (18,)),
    ("respflags", 1, 16, 18, (19,)),
    ("parityflags", 1, 16, 18, (19,)),
    ("ringqueue", 1, 16, 17, (20,)),
    ("spacesaving", 1, 64, 90, (15,)),
    ("prefetchmarks", 1, 32, 16, (11,)),
)
CAMPAIGN_FLOOR = 0.03
CAMPAIGN_RAMS = tuple(target[0] for target in CAMPAIGN_TARGETS)
# The replay keeps the plan of the first campaign, eight targets with fixed
# weights: in its folder of seed 3, upset 23 (write buffer, stream beat 4428)
# changes a data byte of record 385, and upset 27 (tracker, beat 4916) flips
# bit 36 of the address in the entry of that record's burst. The replay stops
# after it.
REPLAY_PLAN = (252, (22, 10, 16, 16, 14, 10, 6, 6))
REPLAY_UPSETS = 27
CAMPAIGN_SHAPES = (
    [(TEMPLATE, 151), (INDEX, 10), (INDEX, 10), (TEMPLATE, 151)],
    [(UMI, 8), (TEMPLATE, 100), (INDEX, 8), (INDEX, 8), (SKIP, 3), (TEMPLATE, 97)],
    [(TEMPLATE, 120), (INDEX, 10), (UMI, 4), (SKIP, 7), (TEMPLATE, 151)],
    [(INDEX, 6), (INDEX, 12), (TEMPLATE, 200), (UMI, 5), (TEMPLATE, 81)],
)


class IntegrityBlock(Block):
    # Scrub findings happen at a pause in the stream, before the record of the
    # given sequence number, and are logged with sequence 0.

    def apply_upsets(self, sequence):
        upsets = self.upsets.get(sequence, ())
        own = [upset for upset in upsets if upset[0].startswith("scrub_")]
        if not own:
            super().apply_upsets(sequence)
            return
        self.upsets[sequence] = [upset for upset in upsets if not upset[0].startswith("scrub_")]
        super().apply_upsets(sequence)
        self.upsets[sequence] = upsets
        for upset in own:
            self.scrub_finding(upset)

    def scrub_finding(self, upset):
        kind = upset[0]
        errors = self.delivery.errors
        if kind == "scrub_bucket":
            _, table, bucket, passes = upset
            source = ERR_PAIR_BUCKET if table == PAIR_SELECT else ERR_BARCODE_BUCKET
            index = bucket if table == PAIR_SELECT else (table << 10) | bucket
            for _ in range(passes):
                errors.append((source, index, 0))
        elif kind == "scrub_bucket_read":
            # a bucket that records read: the scrub finds it first, and every
            # later record that reads it is quarantined as at lookup
            _, table, bucket, slot, bit = upset
            self.barcodes.flip_slot_bit(table, bucket, slot, bit)
            self.bad_buckets.add((table, bucket))
            errors.append((ERR_BARCODE_BUCKET, (table << 10) | bucket, 0))
        elif kind == "scrub_context":
            _, context, bit = upset
            self.delivery.close_corrupt(context, bit)
            errors.append((ERR_CONTEXT, context, 0))
        elif kind == "scrub_counter":
            _, context, bit = upset
            row = self.counters.post_suspect(context, bit)
            self.suspect_counted += row[0] + row[1]
            errors.append((ERR_COUNTER, context, 0))
        elif kind == "scrub_prefetch":
            # the discard at the head logs the row a second time
            _, row, bit = upset
            if row < self.delivery.prefetched:
                raise ModelError("prefetch position %d already taken" % row)
            self.delivery.prefetch_upsets[row] = bit
            errors.append((ERR_PREFETCH, row % 256, 0))
        else:
            raise ModelError("unknown scrub upset %s" % kind)


def integrity_scenario(seed, build):
    scenario = Scenario(seed, build)
    scenario.block_class = IntegrityBlock
    return scenario


def scrub_pause(scenario, at, model_upset, bench_kind, wait, **fields):
    # at: records and beats streamed before the pause
    records, beats = at
    scenario.upsets.setdefault(records, []).append(model_upset)
    scenario.extra_run.update(pause_beats=beats, pause_records=records,
                              upset_kind=UPSET_CODES[bench_kind], scrub_wait=wait)
    scenario.extra_run.update(("upset_" + name, value) for name, value in fields.items())


def position(scenario):
    return scenario.record_count, len(scenario.beats)


def all_buckets_read(scenario):
    touched = set()
    for beats in split_records(scenario.beats):
        body = record_body(scenario.config, beats)
        if body is not None:
            touched |= buckets_read(scenario.barcodes, index_reads(scenario.config, body))
    return touched


def pair_buckets_read(scenario):
    touched = set()
    for beats in split_records(scenario.beats):
        touched |= record_pair_buckets(scenario, beats)
    return touched


def record_pair_buckets(scenario, beats):
    body = record_body(scenario.config, beats)
    if body is None:
        return set()
    matches = match_indexes(scenario.barcodes, index_reads(scenario.config, body))
    if not matches or any(match.status != MATCH_ONE for match in matches):
        return set()
    id2 = matches[1].barcode_id if len(matches) > 1 else 0
    key = scenario.pairs.key(matches[0].barcode_id, id2)
    return {scenario.pairs.table.candidate(key, choice)[0] for choice in (0, 1)}


def unread_bucket(scenario, table):
    # an occupied bucket that no record reads, so only the scrub can find it
    if table == PAIR_SELECT:
        read = pair_buckets_read(scenario)
        occupied = scenario.pairs.table.occupied()
        words = scenario.pairs.words()
    else:
        read = {bucket for select, bucket in all_buckets_read(scenario) if select == table}
        occupied = scenario.barcodes.tables[table].occupied()
        words = scenario.barcodes.words()[table]
    for bucket in occupied:
        if bucket not in read:
            slot = first_slot(words[bucket])
            return bucket, slot, words[bucket][slot]
    raise ValueError("every occupied bucket of table %d is read" % table)


# scrub tests

def first_slot(words):
    return next((number for number, word in enumerate(words) if word), 0)


def spare_barcode_samples(scenario, used, spare):
    # the spare barcodes of each index read are placed but never streamed
    rng = scenario.rng
    samples, _ = fault_samples(scenario, 8, barcode_count=used + spare)
    kept = [{barcode_id for barcode_id, _ in barcodes[:used]}
            for barcodes in scenario.barcode_sets]
    by_sample = {}
    for id1, id2, sample, _ in scenario.pair_list:
        if id1 in kept[0] and id2 in kept[1]:
            by_sample.setdefault(sample, []).append((id1, id2))
    scenario.place_tables()
    return sorted(by_sample), by_sample


def kind_scrub_bucket(scenario, table, rewrite=False):
    rng = scenario.rng
    samples, by_sample = spare_barcode_samples(scenario, 4, 4)
    for number in range(60):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    at = position(scenario)
    for number in range(60):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    bucket, slot, word = unread_bucket(scenario, table)
    bit = int(rng.integers(27 if table != PAIR_SELECT else 30))
    wait = 3 * BUCKET_PASS + 1000
    if rewrite:
        # logged once over three passes, rewritten through the window while
        # idle, upset again and logged again
        second = (bit + 1 + int(rng.integers(20))) % 27
        scrub_pause(scenario, at, ("scrub_bucket", table, bucket, 2), "bucket", wait, table=table,
                    index=bucket, slot=slot, bit=bit, word=word ^ (1 << second))
        scenario.extra_run.update(rewrite_bit=second, rewrite_first_word=word ^ (1 << bit))
        scenario.extra_run.update(("rewrite_word%d" % number, value) for number, value in
                                  enumerate(bucket_words(scenario, table, bucket)))
    else:
        scrub_pause(scenario, at, ("scrub_bucket", table, bucket, 1), "bucket", wait, table=table,
                    index=bucket, slot=slot, bit=bit, word=word ^ (1 << bit))
    block = scenario.simulate()
    if any(record.outcome & 0x80 for record in block.records):
        raise ValueError("a record read the unread bucket")


def bucket_words(scenario, table, bucket):
    if table == PAIR_SELECT:
        return scenario.pairs.words()[bucket]
    return scenario.barcodes.words()[table][bucket]


def kind_scrub_entry(scenario, kind):
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 4)
    for number in range(40):
        sample_record(scenario, by_sample, samples[number % 4])
    target = samples[int(rng.integers(4))]
    if kind == "context":
        # fill bit 2, so the completion shows 128 bytes more or less than used
        bit = 36 + 2
    else:
        bit = int(rng.integers(68))
    scrub_pause(scenario, position(scenario), ("scrub_" + kind, target, bit), kind,
                ENTRY_PASS + 2000,
                index=target, bit=bit)
    for number in range(40):
        sample_record(scenario, by_sample, samples[number % 4])
    block = scenario.simulate()
    later = [record for record in block.records[40:] if record.context == target]
    if not later or any(record.outcome & 0x80 for record in later):
        raise ValueError("records after the finding must reach the sample")


def kind_scrub_prefetch(scenario):
    samples, by_sample = fault_samples(scenario, 16)
    for number in range(20):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    row = 30
    bit = 20
    scrub_pause(scenario, position(scenario), ("scrub_prefetch", row, bit), "prefetch",
                2 * PREFETCH_PASS + 500, index=row, bit=bit)
    for number in range(300):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    block = scenario.simulate()
    scenario.extra_run["prefetch_fill"] = len(scenario.free_entries)
    if block.delivery.prefetch_upsets:
        raise ValueError("no record took the upset prefetch row")
    if len(scenario.free_entries) > 256:
        raise ValueError("the whole free ring must fit the prefetch")


def kind_scrub_meet(scenario):
    # A bucket that records read is upset at a pause. The scrub logs it during
    # the pause, and then lookups and window reads meet it under traffic.
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 8, barcode_count=6)
    scenario.place_tables()
    for number in range(40):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    read = sorted(all_buckets_read(scenario))
    table, bucket = read[int(rng.integers(len(read)))]
    words = scenario.barcodes.words()[table][bucket]
    slot = first_slot(words)
    bit = int(rng.integers(1, 27))
    scrub_pause(scenario, position(scenario), ("scrub_bucket_read", table, bucket, slot, bit),
                "bucket", BUCKET_PASS + 1000, table=table, index=bucket, slot=slot, bit=bit,
                word=words[slot] ^ (1 << bit))
    scenario.extra_run["window_reads"] = 1
    for number in range(80):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    block = scenario.simulate()
    if not any(record.outcome & 0x80 for record in block.records[40:]):
        raise ValueError("no record read the upset bucket")


# a record and a context scrub finding in one commit slot
# The bench aims the first record of the target sample after the pause at the
# scrub step that reads its upset entry. Whether the record reads the entry
# first or the finding takes the slot first depends on the cycle, so the folder
# holds both outcomes and the bench compares with the one whose log entry it
# sees: the record's own sequence number, or 0 for the scrub.

MEET_CONTEXT_BIT = 36 + 11 + 3
MEET_LEADS = (4, 8, 12)
MEET_VARIANT = "scrub_first"


def kind_context_meet(scenario):
    rng = scenario.rng
    samples, by_sample = fault_samples(scenario, 4)
    for number in range(40):
        sample_record(scenario, by_sample, samples[number % 4])
    target = samples[int(rng.integers(4))]
    other = next(sample for sample in samples if sample != target)
    at = position(scenario)

    # one record of another sample times the path from the stream to commit
    sample_record(scenario, by_sample, other)
    calibrate_beats = len(scenario.beats)
    meet = scenario.record_count
    sample_record(scenario, by_sample, target)
    for number in range(40):
        sample_record(scenario, by_sample, target if number % 2 else samples[number // 2 % 4])
    scenario.extra_run.update(pause_beats=at[1], pause_records=at[0], meet_context=target,
                              meet_bit=MEET_CONTEXT_BIT, meet_calibrate_beats=calibrate_beats,
                              meet_lead=MEET_LEADS[scenario.seed % len(MEET_LEADS)])

    # one chunk pool for both outcomes
    pool = []
    draw = scenario.chunk_pool

    def same_pool(count):
        if not pool:
            pool.extend(draw(count))
        return pool[:count]

    scenario.chunk_pool = same_pool
    scenario.upsets = {meet: [("context", target, MEET_CONTEXT_BIT)]}
    first = scenario.simulate()
    if not first.records[meet].outcome & 0x80:
        raise ValueError("the record must meet the upset entry")
    scenario.alternative = ({meet: [("scrub_context", target, MEET_CONTEXT_BIT)]}, first)


def write_context_meet(scenario, out):
    # the scrub finds the entry first, and the record opens a new chunk
    upsets, first = scenario.alternative
    free_entries = scenario.free_entries
    block = IntegrityBlock(scenario.config, scenario.barcodes, scenario.pairs, pool_of(first))
    block.upsets = upsets
    block.run(scenario.beats)
    if block.delivery.next_free > len(free_entries):
        raise ValueError("the scrub outcome needs more free chunks than the folder holds")
    block.free_entries = free_entries
    block.check_invariants()
    scenario.block = block
    write_test(scenario, os.path.join(out, MEET_VARIANT))
    scenario.block = first


def pool_of(block):
    return block.delivery.free_entries


# tracker scrub under commit traffic
# At three points of the stream the bench flips a bit of the tracker entry
# written last, waits for the scrub to report it and flips the bit back, so the
# burst retires clean and the only trace is one log entry per upset. Responses
# take 1,300 cycles or more, so the entry is still outstanding at the deadline.

TRACKER_UPSETS = 3
TRAFFIC_SHAPE = [(TEMPLATE, 151), (INDEX, 8), (INDEX, 8), (TEMPLATE, 151)]


def kind_scrub_tracker_traffic(scenario):
    samples, by_sample = fault_samples(scenario, 16, shape=TRAFFIC_SHAPE)
    for number in range(480):
        sample_record(scenario, by_sample, samples[number % len(samples)])
    beats = len(scenario.beats)
    scenario.run.update(wlat_min=1300, wlat_max=1500)
    scenario.extra_run.update(tracker_upsets=TRACKER_UPSETS,
                              tracker_deadline=TRACKER_PASS + SCRUB_SLACK)
    scenario.extra_run.update(("tracker_upset%d" % number, beats * (number + 1) // (TRACKER_UPSETS + 1))
                              for number in range(TRACKER_UPSETS))
    block = scenario.simulate()
    block.delivery.errors += [(ERR_TRACKER, UNKNOWN_FIELD, 0)] * TRACKER_UPSETS
    scenario.check_error_log = True


# campaign

def campaign_profiles(rng, lengths):
    profiles = random_profiles(rng, lengths)
    for profile in profiles:
        # a dropped record leaves write buffer rows that are never read out
        if profile.action == DROP:
            profile.action = FLAG
    return profiles


def kind_campaign(scenario, upsets=CAMPAIGN_UPSETS, shares=None):
    rng = scenario.rng
    shape = CAMPAIGN_SHAPES[scenario.seed % len(CAMPAIGN_SHAPES)]
    config = scenario.configure(shape, cpl_log2=12, evt_log2=10)
    kind_mixed_setup(scenario, config)
    for _ in range(CAMPAIGN_RECORDS):
        scenario.mixed_record(unknown_rate=0.05)
    scenario.free_spare = 400
    scenario.run.update(wlat_min=50, wlat_max=768, rlat_min=1, rlat_max=400,
                        ready_pct=85, gap_pct=10, cons_delay=300)
    block = scenario.simulate()
    if block.totals.dropped or block.totals.malformed:
        raise ValueError("the campaign must write every record")
    beats = len(scenario.beats)
    rams = rng.choice(len(CAMPAIGN_RAMS), upsets, p=shares or campaign_shares())
    at = sorted(int(value) for value in rng.integers(beats // 20, beats * 49 // 50, upsets))
    picks = rng.integers(0, 1 << 31, (upsets, 2))
    scenario.campaign = [(beat, int(ram), int(pick), int(bit))
                         for beat, ram, (pick, bit) in zip(at, rams, picks)]
    scenario.extra_run.update(campaign=1, campaign_tail=2 * ENTRY_PASS + 4000,
                              chunk_bytes=config.chunk_bytes)


def kind_campaign_replay(scenario):
    upsets, weights = REPLAY_PLAN
    shares = [weight / sum(weights) for weight in weights]
    shares += [0.0] * (len(CAMPAIGN_TARGETS) - len(weights))
    kind_campaign(scenario, upsets, shares)
    scenario.campaign = scenario.campaign[:REPLAY_UPSETS]


def campaign_shares():
    bits = [instances * rows * width for _, instances, rows, width, _ in CAMPAIGN_TARGETS]
    rest = 1 - CAMPAIGN_FLOOR * len(bits)
    return [CAMPAIGN_FLOOR + rest * stored / sum(bits) for stored in bits]


def kind_mixed_setup(scenario, config):
    rng = scenario.rng
    for index_read, (_, length) in enumerate(
            [segment for segment in config.segments if segment[0] == INDEX]):
        scenario.set_barcodes(index_read, scenario_barcodes(rng, length))
    lengths = scenario.template_lengths()
    config.profiles = campaign_profiles(rng, lengths)
    config.adapters = [random_adapter(rng), random_adapter(rng)]
    config.adapter_sel = int(rng.integers(4))
    config.undet_profile = int(rng.integers(16))
    samples = rng.choice(scenario.build.samples, 200, replace=False)
    scenario.assign_pairs(0.5, samples, list(range(16)))


def scenario_barcodes(rng, length):
    return random_barcodes(rng, length, 24 if length >= 8 else 12)


def write_campaign(scenario, out):
    block = scenario.block
    lines = ["# targets: number name instances rows width sources"]
    lines += ["target %d %s %d %d %d %s" % (number, name, instances, rows, width,
                                          " ".join(str(source) for source in sources))
              for number, (name, instances, rows, width, sources) in enumerate(CAMPAIGN_TARGETS)]
    lines += ["# upsets: beat ram pick bit"]
    lines += ["upset %d %d %d %d" % upset for upset in scenario.campaign]
    write_lines(os.path.join(out, "campaign.txt"), lines)

    # every record with the buckets its lookup reads, pair buckets as table 4
    records = ["# sequence read_id address beats context buckets"]
    for result, beats in zip(block.records, split_records(scenario.beats)):
        body = record_body(scenario.config, beats)
        touched = sorted((table << 10) | bucket for table, bucket in
                         buckets_read(scenario.barcodes, index_reads(scenario.config, body)))
        touched += sorted((PAIR_SELECT << 10) | bucket
                          for bucket in record_pair_buckets(scenario, beats))
        records.append("%d %016x %012x %d %d %d %s" % (
            result.sequence, result.read_id, result.address, len(result.data) // 32,
            result.context, len(touched), " ".join("%x" % code for code in touched)))
    write_lines(os.path.join(out, "expect_rec.txt"), records)


def enable_scrub(out):
    # INTERVAL 0 and ENABLE, written with the configuration
    path = os.path.join(out, "csr.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    at = lines.index("# run")
    lines[at:at] = ["W %03x %08x" % (REG_SCRUB_CTRL, 1), "R %03x %08x" % (REG_SCRUB_CTRL, 1)]
    write_lines(path, lines)


def generate_kind(kind, seed, build, out):
    scenario = integrity_scenario(seed, build)
    if kind == "scrub_bucket":
        kind_scrub_bucket(scenario, 1 + seed % 3)
    elif kind == "scrub_pair":
        kind_scrub_bucket(scenario, PAIR_SELECT)
    elif kind == "scrub_rewrite":
        kind_scrub_bucket(scenario, seed % 4, rewrite=True)
    elif kind == "scrub_context":
        kind_scrub_entry(scenario, "context")
    elif kind == "scrub_counter":
        kind_scrub_entry(scenario, "counter")
    elif kind == "scrub_prefetch":
        kind_scrub_prefetch(scenario)
    elif kind == "scrub_meet":
        kind_scrub_meet(scenario)
    elif kind == "campaign":
        kind_campaign(scenario)
    elif kind == "campaign_replay":
        kind_campaign_replay(scenario)
    elif kind == "context_meet":
        kind_context_meet(scenario)
    elif kind == "scrub_tracker_traffic":
        kind_scrub_tracker_traffic(scenario)
    else:
        raise ValueError("unknown test kind %s" % kind)
    if scenario.block is None:
        scenario.simulate()
    write_test(scenario, out)
    enable_scrub(out)
    if kind == "context_meet":
        write_context_meet(scenario, out)
        enable_scrub(os.path.join(out, MEET_VARIANT))
    if kind in ("campaign", "campaign_replay"):
        write_campaign(scenario, out)
