#!/usr/bin/env python3
"""Stimulus and expected results for the mdk_act unit test."""

import argparse
import os

import numpy as np

# tag and segment encodings
TAG_T0, TAG_T1, TAG_INDEX, TAG_UMI, TAG_SKIP, TAG_HEADER, TAG_PAD = range(7)
SEG_TEMPLATE, SEG_INDEX, SEG_UMI, SEG_SKIP = range(4)
OUT_DELIVERED, OUT_FLAGGED, OUT_DROPPED, OUT_QUARANTINED = range(4)
ROUTE_SAMPLE, ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR, ROUTE_FAILED = range(5)
ACT_DROP, ACT_FLAG, ACT_UNDET = range(3)
SAMPLES = 4096
CTX_UNDET = SAMPLES
CTX_QUAR = SAMPLES + 1
LANES = 32
PROFILES = 16
UMI_MAX = 12
Q30 = 30
KEY_ROW_BITS = 48 + 6

# record fields, most significant first, as the bench's packed structs
PHASE_FIELDS = [
    ("rs_count", 4), ("rs_type", 16), ("rs_len", 80),
    ("prof_k", 112), ("prof_qmean", 96), ("prof_nocall", 112),
    ("prof_minlen", 160), ("prof_mask", 16), ("prof_action", 32),
    ("first_rec", 16), ("num_recs", 16),
    ("ready_pct", 8), ("store_pct", 8), ("result_pct", 8),
    ("release_pct", 8), ("release_wait", 8), ("cmt_spacing", 1),
    ("reset_at", 16), ("measure", 2),
]
REC_FIELDS = [
    ("nbeats", 6), ("beat_base", 20),
    ("ctx", 13), ("profile", 4), ("route", 3), ("one_mm", 1), ("pair_perr", 1),
    ("seq", 16), ("key", 48),
    ("adp_len", 20), ("adp_trimmed", 2), ("adp_perr", 1),
    ("qsum", 24), ("nocall", 14), ("umi", 108), ("st_perr", 1),
    ("exp_k", 7),
    ("exp_ctx", 13), ("exp_outcome", 8), ("exp_beats", 6),
    ("exp_pass", 1), ("exp_fail", 1), ("exp_one_mm", 1), ("exp_trim", 1),
    ("exp_q30", 10), ("exp_yield", 10), ("exp_ss", 1),
    ("row_base", 20), ("err_mask", 32),
    ("key_upset", 1), ("key_bit", 6),
]
BEAT_FIELDS = [("tag", 96), ("data", 288)]


def pack(fields, values):
    word = 0
    width = 0
    for name, bits in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << bits), (name, value)
        word = (word << bits) | value
        width += bits
    return format(word, "0%dx" % ((width + 3) // 4))


def pack_list(values, bits):
    """Element 0 in the low bits."""
    word = 0
    for i, value in enumerate(values):
        assert 0 <= value < (1 << bits)
        word |= int(value) << (i * bits)
    return word


def lane_of(byte):
    """Byte with its odd parity bit on top."""
    parity = 1 ^ (bin(byte).count("1") & 1)
    return (parity << 8) | byte


LANE_OF = [lane_of(b) for b in range(256)]


def lane_bad(lane):
    return bin(lane).count("1") % 2 == 0


PAD_LANE = lane_of(0)
NOCALL_LANE = lane_of(0x00)


class ReadStructure:
    def __init__(self, segments):
        self.segments = segments
        self.bases = sum(length for _, length in segments)
        self.beats = 1 + (self.bases + LANES - 1) // LANES
        self.templates = [length for kind, length in segments if kind == SEG_TEMPLATE]
        assert len(segments) <= 8 and len(self.templates) <= 2
        assert 65 <= self.bases <= 992
        body = (self.beats - 1) * LANES
        self.tags = [TAG_HEADER] * LANES + [self.tag_of(base)[0] for base in range(body)]
        self.poss = [0] * LANES + [self.tag_of(base)[1] for base in range(body)]

    def tag_of(self, base):
        """Tag and segment position of body base `base`."""
        start = 0
        template = 0
        for kind, length in self.segments:
            if base < start + length:
                pos = base - start
                if kind == SEG_TEMPLATE:
                    return (TAG_T0 if template == 0 else TAG_T1), pos
                return {SEG_INDEX: TAG_INDEX, SEG_UMI: TAG_UMI, SEG_SKIP: TAG_SKIP}[kind], pos
            if kind == SEG_TEMPLATE:
                template += 1
            start += length
        return TAG_PAD, 0

    def words(self):
        types = [kind for kind, _ in self.segments] + [0] * (8 - len(self.segments))
        lengths = [length for _, length in self.segments] + [0] * (8 - len(self.segments))
        return len(self.segments), pack_list(types, 2), pack_list(lengths, 10)


def random_structure(rng):
    while True:
        segments = []
        for _ in range(int(rng.integers(0, 3))):
            segments.append((SEG_TEMPLATE, int(rng.integers(1, 400))))
        for _ in range(int(rng.integers(0, 3))):
            segments.append((SEG_INDEX, int(rng.integers(6, 13))))
        umi_left = 12
        for _ in range(int(rng.integers(0, 3))):
            if umi_left > 0:
                length = int(rng.integers(1, umi_left + 1))
                segments.append((SEG_UMI, length))
                umi_left -= length
        for _ in range(int(rng.integers(0, 3))):
            segments.append((SEG_SKIP, int(rng.integers(1, 60))))
        if not segments or len(segments) > 8:
            continue
        order = rng.permutation(len(segments))
        segments = [segments[i] for i in order]
        total = sum(length for _, length in segments)
        if 65 <= total <= 992:
            return ReadStructure(segments)


def random_profiles(rng, structure):
    longest = max(structure.templates + [1])
    profiles = []
    for _ in range(PROFILES):
        profiles.append({
            "k": int(rng.choice([0, int(rng.integers(1, 65)), 64])),
            "qmean": int(rng.integers(10, 30)),
            "nocall": int(rng.integers(0, 10)),
            "minlen": int(rng.integers(0, longest + 20)) if rng.random() < 0.6 else 0,
            "mask": int(rng.integers(0, 2)),
            "action": int(rng.integers(0, 3)),
        })
    return profiles


def profile_words(profiles):
    return {
        "prof_k": pack_list([p["k"] for p in profiles], 7),
        "prof_qmean": pack_list([p["qmean"] for p in profiles], 6),
        "prof_nocall": pack_list([p["nocall"] for p in profiles], 7),
        "prof_minlen": pack_list([p["minlen"] for p in profiles], 10),
        "prof_mask": pack_list([p["mask"] for p in profiles], 1),
        "prof_action": pack_list([p["action"] for p in profiles], 2),
    }


class Generator:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.phases = []
        self.recs = []
        self.beats = []
        self.rows = []
        self.stats = {"records": 0, "quarantined": 0, "dropped": 0, "flagged": 0,
                      "flush": 0, "parity_rows": 0, "empty_body": 0,
                      "key_upsets": 0}

    # one record through the rewrite rules
    def record(self, structure, profiles, rates, over):
        rng = self.rng
        index = len(self.recs)
        nbases = structure.bases
        nbeats = structure.beats

        # input bytes
        header = [0x4D, 0x01, nbases & 0xFF, nbases >> 8]
        header += [int(x) for x in rng.integers(0, 256, 28)]
        level = over.get("quality", int(rng.integers(5, 40)))
        nocall_rate = over.get("nocall_rate", float(rng.choice([0.0, 0.02, 0.2])))
        quality = np.clip(np.rint(rng.normal(level, 8, nbases)), 1, 63).astype(int)
        quality[rng.random(nbases) < nocall_rate] = 0
        bases = [int(b) for b in (quality << 2) | rng.integers(0, 4, nbases)]
        body = bases + [0] * ((nbeats - 1) * LANES - nbases)
        lanes = [LANE_OF[b] for b in header + body]

        # tags from the read structure
        tags = structure.tags
        poss = structure.poss

        # parity upsets carried in from the record store
        flips = list(over.get("flip", []))
        if not flips and rng.random() < rates["flip"]:
            flips = [int(x) for x in rng.integers(0, len(lanes), int(rng.integers(1, 3)))]
        for where in flips:
            lanes[where] ^= 1 << int(rng.integers(0, 9))

        # decision
        profile = over.get("profile", int(rng.integers(0, PROFILES)))
        route = over.get("route", int(rng.choice(
            [ROUTE_SAMPLE] * 6 + [ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR])))
        pair_perr = over.get("pair_perr", int(rng.random() < rates["perr"]))
        if pair_perr:
            ctx = CTX_QUAR
        elif route == ROUTE_SAMPLE:
            ctx = int(rng.integers(0, SAMPLES))
        else:
            ctx = CTX_UNDET
        one_mm = int(route == ROUTE_SAMPLE and rng.random() < 0.3)
        seq = (index + 0xFF00) & 0xFFFF
        key = int(rng.integers(0, 1 << 48))

        # adapter results
        present = [len(structure.templates) > r for r in range(2)]
        lengths = structure.templates + [0] * (2 - len(structure.templates))
        adp_len = [0, 0]
        adp_trim = [0, 0]
        for r in range(2):
            if present[r]:
                if rng.random() < 0.4 and lengths[r] > 0:
                    adp_len[r] = int(rng.integers(0, lengths[r]))
                    adp_trim[r] = 1
                else:
                    adp_len[r] = lengths[r]
        if "adp_len" in over:
            adp_len = list(over["adp_len"])
            adp_trim = [int(adp_len[r] < lengths[r]) for r in range(2)]
        adp_perr = over.get("adp_perr", int(rng.random() < rates["perr"]))

        # statistics that the parser reports on the read pass
        prof = profiles[profile]
        k = prof["k"]
        qsum = [0, 0]
        nocall = [0, 0]
        umi = []
        template = 0
        start = 0
        for kind, length in structure.segments:
            seg_bytes = [lanes[LANES + start + i] for i in range(length)]
            if kind == SEG_TEMPLATE:
                first = seg_bytes[:min(k, length)]
                qsum[template] = sum((b & 0xFF) >> 2 for b in first)
                nocall[template] = sum(1 for b in first if (b & 0xFF) >> 2 == 0)
                template += 1
            elif kind == SEG_UMI:
                umi += seg_bytes
            start += length
        umi_lanes = umi + [PAD_LANE] * (UMI_MAX - len(umi))
        if over.get("umi_flip"):
            umi_lanes[0] ^= 0x100
        st_perr = over.get("st_perr", int(rng.random() < rates["perr"]))

        # trimmed lengths
        quar_start = bool(pair_perr or adp_perr)
        trim = [0, 0]
        for r in range(2):
            if present[r]:
                trim[r] = lengths[r] if quar_start else adp_len[r]

        # body rewrite
        out = []
        yield_bases = 0
        q30 = 0
        for i in range(LANES, nbeats * LANES):
            tag, pos, lane = tags[i], poss[i], lanes[i]
            if tag in (TAG_T0, TAG_T1):
                if pos < trim[tag]:
                    out.append(lane)
                    yield_bases += 1
                    q30 += int(((lane & 0xFF) >> 2) >= Q30)
                elif prof["mask"]:
                    out.append(NOCALL_LANE)
            elif tag == TAG_INDEX:
                out.append(lane)
        nbytes = len(out)
        body_rows = (nbytes + LANES - 1) // LANES
        out += [PAD_LANE] * (body_rows * LANES - nbytes)

        # profile tests
        qual_fail = nocall_fail = len_fail = False
        if not quar_start:
            for r in range(2):
                if not present[r]:
                    continue
                kk = min(k, lengths[r])
                if k != 0 and qsum[r] < prof["qmean"] * kk:
                    qual_fail = True
                if k != 0 and nocall[r] > prof["nocall"]:
                    nocall_fail = True
                if trim[r] < prof["minlen"]:
                    len_fail = True
        fail = qual_fail or nocall_fail or len_fail
        quar_pre = quar_start or bool(st_perr)
        action = prof["action"]
        if quar_pre:
            outcome = OUT_QUARANTINED
        elif not fail:
            outcome = OUT_DELIVERED
        elif action == ACT_DROP:
            outcome = OUT_DROPPED
        else:
            outcome = OUT_FLAGGED
        to_undet = fail and action == ACT_UNDET and not quar_pre
        route_pre = ROUTE_FAILED if (to_undet and route == ROUTE_SAMPLE) else route
        ctx_pre = CTX_QUAR if quar_pre else (CTX_UNDET if to_undet else ctx)
        trimmed = int(not quar_start and any(adp_trim[r] and present[r] for r in range(2)))
        outcome_byte = (outcome | (route_pre << 2) | (one_mm << 5) | (trimmed << 6)
                        | (int(quar_pre) << 7))
        profile_byte = (profile | (int(qual_fail) << 4) | (int(nocall_fail) << 5)
                        | (int(len_fail) << 6))

        # header row
        hdr = [PAD_LANE] * LANES
        hdr[0:2] = lanes[0:2]
        hdr[2] = lane_of(nbytes & 0xFF)
        hdr[3] = lane_of(nbytes >> 8)
        hdr[4:12] = lanes[4:12]
        hdr[12] = lane_of(ctx_pre & 0xFF)
        hdr[13] = lane_of(ctx_pre >> 8)
        hdr[14] = lane_of(outcome_byte)
        hdr[15] = lane_of(profile_byte)
        hdr[16] = lane_of(trim[0] & 0xFF)
        hdr[17] = lane_of(trim[0] >> 8)
        hdr[18] = lane_of(trim[1] & 0xFF)
        hdr[19] = lane_of(trim[1] >> 8)
        hdr[20:32] = umi_lanes
        out_rows = [hdr] + [out[r * LANES:(r + 1) * LANES] for r in range(body_rows)]

        # output parity check
        err_mask = 0
        for r, row in enumerate(out_rows):
            if any(lane_bad(lane) for lane in row):
                err_mask |= 1 << r
        # key queue upset, made by the bench in the stored row
        key_rate = rates.get("key", 0.0)
        key_upset = over.get("key_upset", int(key_rate > 0 and rng.random() < key_rate))
        key_bit = int(rng.integers(0, KEY_ROW_BITS)) if key_upset else 0

        quar = quar_pre or err_mask != 0 or bool(key_upset)
        if quar:
            outcome_final = (OUT_QUARANTINED | (route << 2) | (one_mm << 5) | (trimmed << 6)
                             | (1 << 7))
            ctx_final = CTX_QUAR
        else:
            outcome_final = outcome_byte
            ctx_final = ctx_pre
        final = outcome_final & 3
        route_final = (outcome_final >> 2) & 7
        dropped = final == OUT_DROPPED
        passing = quar or final == OUT_DELIVERED

        self.stats["records"] += 1
        self.stats["quarantined"] += int(quar)
        self.stats["dropped"] += int(dropped)
        self.stats["flagged"] += int(final == OUT_FLAGGED)
        self.stats["flush"] += int(nbytes % LANES != 0)
        self.stats["parity_rows"] += bin(err_mask).count("1")
        self.stats["key_upsets"] += key_upset
        self.stats["empty_body"] += int(nbytes == 0)

        beat_base = len(self.beats)
        for b in range(nbeats):
            sl = slice(b * LANES, (b + 1) * LANES)
            self.beats.append(pack(BEAT_FIELDS, {
                "tag": pack_list(tags[sl], 3),
                "data": pack_list(lanes[sl], 9),
            }))
        row_base = len(self.rows)
        for row in out_rows:
            self.rows.append(format(pack_list(row, 9), "072x"))

        self.recs.append(pack(REC_FIELDS, {
            "nbeats": nbeats, "beat_base": beat_base,
            "ctx": ctx, "profile": profile, "route": route, "one_mm": one_mm,
            "pair_perr": pair_perr, "seq": seq, "key": key,
            "adp_len": pack_list(adp_len, 10), "adp_trimmed": pack_list(adp_trim, 1),
            "adp_perr": adp_perr,
            "qsum": pack_list(qsum, 12), "nocall": pack_list(nocall, 7),
            "umi": pack_list(umi_lanes, 9), "st_perr": st_perr,
            "exp_k": k,
            "exp_ctx": ctx_final, "exp_outcome": outcome_final, "exp_beats": 1 + body_rows,
            "exp_pass": int(passing), "exp_fail": int(not passing),
            "exp_one_mm": (outcome_final >> 5) & 1, "exp_trim": (outcome_final >> 6) & 1,
            "exp_q30": 0 if dropped else q30, "exp_yield": 0 if dropped else yield_bases,
            "exp_ss": int(not quar and route_final in
                          (ROUTE_NO_MATCH, ROUTE_AMBIGUOUS, ROUTE_UNKNOWN_PAIR)),
            "row_base": row_base, "err_mask": err_mask,
            "key_upset": key_upset, "key_bit": key_bit,
        }))

    def phase(self, structure, profiles, count, knobs=None, rates=None, directed=None):
        knobs = dict(knobs or {})
        rates = dict(rates or {})
        rates.setdefault("flip", 0.03)
        rates.setdefault("perr", 0.02)
        first = len(self.recs)
        for over in directed or []:
            self.record(structure, profiles, rates, over)
        for _ in range(count):
            self.record(structure, profiles, rates, {})
        rs_count, rs_type, rs_len = structure.words()
        values = {"rs_count": rs_count, "rs_type": rs_type, "rs_len": rs_len,
                  "first_rec": first, "num_recs": len(self.recs) - first,
                  "ready_pct": 100, "store_pct": 100, "result_pct": 100,
                  "release_pct": 100, "release_wait": 0, "cmt_spacing": 0,
                  "reset_at": 0xFFFF, "measure": 0}
        values.update(profile_words(profiles))
        values.update(knobs)
        if values["reset_at"] != 0xFFFF:
            values["reset_at"] += first
        self.phases.append(pack(PHASE_FIELDS, values))

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        for name, lines in (("phase", self.phases), ("rec", self.recs),
                            ("beat", self.beats), ("row", self.rows)):
            with open(os.path.join(out_dir, name + ".hex"), "w") as f:
                f.write("\n".join(lines) + "\n")
        with open(os.path.join(out_dir, "count.hex"), "w") as f:
            f.write("%08x\n" % len(self.phases))


def fixed_profiles():
    """Profiles for the directed phases."""
    base = {"k": 0, "qmean": 0, "nocall": 0, "minlen": 0, "mask": 0, "action": ACT_FLAG}
    profiles = [dict(base) for _ in range(PROFILES)]
    profiles[1].update(mask=1)
    profiles[2].update(minlen=1000, action=ACT_DROP)
    profiles[3].update(minlen=1000, action=ACT_FLAG, mask=1)
    profiles[4].update(minlen=1000, action=ACT_UNDET)
    profiles[5].update(k=64, qmean=40, action=ACT_FLAG)
    profiles[6].update(k=64, qmean=1, nocall=0, action=ACT_DROP)
    profiles[7].update(k=10, qmean=20, nocall=2, minlen=30, mask=1, action=ACT_UNDET)
    profiles[8].update(k=64, qmean=63, action=ACT_DROP, mask=1)
    return profiles


def build(seed):
    gen = Generator(seed)
    rng = gen.rng
    fast = {"measure": 2}

    # acceptance read structure with directed cases
    accept = ReadStructure([(SEG_TEMPLATE, 151), (SEG_INDEX, 10), (SEG_INDEX, 10),
                            (SEG_TEMPLATE, 151)])
    directed = [
        {"profile": 0, "adp_len": [151, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [0, 0], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 1, "adp_len": [0, 0], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [12, 140], "pair_perr": 1, "adp_perr": 0, "st_perr": 0},
        {"profile": 2, "adp_len": [12, 140], "pair_perr": 0, "adp_perr": 1, "st_perr": 0},
        {"profile": 2, "adp_len": [12, 140], "pair_perr": 0, "adp_perr": 0, "st_perr": 1},
        {"profile": 0, "adp_len": [151, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0,
         "flip": [32 + 5]},
        {"profile": 0, "adp_len": [3, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0,
         "flip": [32 + 100]},
        {"profile": 1, "adp_len": [3, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0,
         "flip": [32 + 100]},
        {"profile": 0, "adp_len": [151, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0,
         "flip": [7]},
        {"profile": 0, "adp_len": [151, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0,
         "flip": [20]},
        {"profile": 2, "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 3, "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 4, "route": ROUTE_SAMPLE, "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 4, "route": ROUTE_AMBIGUOUS, "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 5, "pair_perr": 0, "adp_perr": 0, "st_perr": 0, "quality": 20},
        {"profile": 6, "pair_perr": 0, "adp_perr": 0, "st_perr": 0, "nocall_rate": 0.5},
        {"profile": 7, "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 8, "pair_perr": 0, "adp_perr": 0, "st_perr": 0, "quality": 63},
        {"profile": 0, "adp_len": [149, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [150, 151], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [151, 31], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
    ]
    gen.phase(accept, fixed_profiles(), 20, directed=directed)

    # UMI, skip and templates shorter than K
    short = ReadStructure([(SEG_UMI, 6), (SEG_TEMPLATE, 40), (SEG_INDEX, 8), (SEG_SKIP, 3),
                           (SEG_INDEX, 8), (SEG_UMI, 6), (SEG_TEMPLATE, 35)])
    directed = [
        {"profile": 5, "pair_perr": 0, "adp_perr": 0, "st_perr": 0, "quality": 45},
        {"profile": 5, "pair_perr": 0, "adp_perr": 0, "st_perr": 0, "quality": 35},
        {"profile": 0, "pair_perr": 0, "adp_perr": 0, "st_perr": 0, "umi_flip": True},
        {"profile": 1, "adp_len": [0, 0], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [0, 0], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
    ]
    gen.phase(short, fixed_profiles(), 60, directed=directed)

    # back-to-back streams for the throughput figures
    gen.phase(accept, random_profiles(rng, accept), 300, knobs=fast)
    small = ReadStructure([(SEG_TEMPLATE, 40), (SEG_INDEX, 8), (SEG_INDEX, 8), (SEG_TEMPLATE, 40)])
    gen.phase(small, random_profiles(rng, small), 400, knobs=fast)
    large = ReadStructure([(SEG_TEMPLATE, 480), (SEG_INDEX, 12), (SEG_INDEX, 12),
                           (SEG_TEMPLATE, 488)])
    gen.phase(large, random_profiles(rng, large), 40, knobs={"measure": 1})

    # commit at most every fourth cycle and rows released some cycles later
    paced = {"measure": 2, "cmt_spacing": 1, "release_wait": 12}
    gen.phase(accept, random_profiles(rng, accept), 200, knobs=paced, rates={"key": 0.05})
    gen.phase(small, random_profiles(rng, small), 300, knobs=paced)

    # short records under a slow commit fill every slot before the buffer
    gen.phase(small, random_profiles(rng, small), 150, knobs={"ready_pct": 15})

    # one template read, and none
    one = ReadStructure([(SEG_TEMPLATE, 200), (SEG_INDEX, 8)])
    gen.phase(one, random_profiles(rng, one), 80)
    none = ReadStructure([(SEG_INDEX, 12), (SEG_UMI, 8), (SEG_SKIP, 50), (SEG_INDEX, 12)])
    gen.phase(none, random_profiles(rng, none), 60)

    # random structures under backpressure
    slow_knobs = [
        {"ready_pct": 30},
        {"ready_pct": 100, "cmt_spacing": 1, "release_pct": 40, "release_wait": 40},
        {"store_pct": 30, "result_pct": 50},
        {"ready_pct": 60, "release_pct": 70, "release_wait": 120, "result_pct": 20},
        {"ready_pct": 80, "cmt_spacing": 1, "store_pct": 70},
        {"ready_pct": 10, "release_pct": 20},
    ]
    for knobs in slow_knobs:
        structure = random_structure(rng)
        gen.phase(structure, random_profiles(rng, structure), 120, knobs=knobs,
                  rates={"flip": 0.08, "perr": 0.05, "key": 0.05})

    # reset in mid-traffic
    gen.phase(accept, random_profiles(rng, accept), 120, knobs={"reset_at": 50},
              rates={"key": 0.1})
    structure = random_structure(rng)
    gen.phase(structure, random_profiles(rng, structure), 120,
              knobs={"reset_at": 70, "ready_pct": 40, "release_pct": 50})
    gen.phase(small, random_profiles(rng, small), 60)

    # trimmed lengths that end next to a beat boundary, with both template
    # reads starting inside a beat
    offset = ReadStructure([(SEG_SKIP, 5), (SEG_TEMPLATE, 90), (SEG_INDEX, 8),
                            (SEG_TEMPLATE, 100), (SEG_INDEX, 8)])
    directed = []
    for lengths in ([26, 24], [27, 25], [28, 26], [59, 57], [90, 100], [0, 0], [1, 1],
                    [90, 0], [0, 100]):
        for profile in (0, 1):
            directed.append({"profile": profile, "adp_len": lengths, "pair_perr": 0,
                             "adp_perr": 0, "st_perr": 0})
    gen.phase(offset, fixed_profiles(), 0, knobs=fast, directed=directed)

    # UMI bytes that span a beat boundary
    crossing = ReadStructure([(SEG_TEMPLATE, 28), (SEG_UMI, 8), (SEG_INDEX, 8), (SEG_UMI, 4),
                              (SEG_INDEX, 8), (SEG_TEMPLATE, 60)])
    gen.phase(crossing, random_profiles(rng, crossing), 80, knobs=fast)

    # back-to-back 4-beat records whose body beats each fill a row, so that
    # every header meets a body row on the write port
    full = ReadStructure([(SEG_TEMPLATE, 48), (SEG_INDEX, 8), (SEG_INDEX, 8), (SEG_TEMPLATE, 32)])
    untrimmed = {"profile": 0, "adp_len": [48, 32], "pair_perr": 0, "adp_perr": 0, "st_perr": 0}
    gen.phase(full, fixed_profiles(), 0, knobs=fast, directed=[untrimmed] * 60)
    gen.phase(full, random_profiles(rng, full), 200, knobs=fast)

    # the same with commit and row release held back
    held = {"ready_pct": 10, "release_pct": 30, "release_wait": 60}
    gen.phase(full, fixed_profiles(), 0, knobs=held, directed=[untrimmed] * 40)
    gen.phase(full, random_profiles(rng, full), 100, knobs=held)

    # the longest record: kept whole, masked whole and cut to its index bases
    directed = [
        {"profile": 0, "adp_len": [480, 488], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 1, "adp_len": [0, 0], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [0, 0], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
        {"profile": 0, "adp_len": [479, 488], "pair_perr": 0, "adp_perr": 0, "st_perr": 0},
    ] * 4
    gen.phase(large, fixed_profiles(), 0, knobs={"measure": 1}, directed=directed)
    return gen


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    gen = build(args.seed)
    gen.write(args.out)
    print("act model: %d phases, %d records, %d beats, %d rows; %s" % (
        len(gen.phases), len(gen.recs), len(gen.beats), len(gen.rows),
        ", ".join("%s %d" % item for item in gen.stats.items())))


if __name__ == "__main__":
    main()
