"""Random-geometry regression: vector files of random full-size sessions, one per seed."""

import argparse
import pathlib
import time
from dataclasses import dataclass

import numpy as np

import benes
import codes
import dem
import model as m
import vectors

SLOTS = m.FULL.slots
Z_SPECIAL = (2, 3, 4, 5, 7, 8, 9, 11, 13, 15, 16, 17, 21, 31, 32, 33, 37, 61, 63, 64)
# expected errors per job, and a few physical error rates far above what a code corrects
ERROR_COUNTS = (0.0, 0.0, 0.5, 1.0, 1.0, 2.0, 3.0, 6.0)
ERROR_RATES = (0.05, 0.2)
CAP_CHOICES = (1, 2, 3, 4, 6, 8, 12, 16, 24, 31, 32)
BIG_DEADLINE = vectors.BIG_DEADLINE
CATEGORIES = ("iteration_zero", "converged", "converged_at_cap", "not_converged", "accepted")
CHAIN_MAX = 6
SLIDING_SHARE = 0.4
OSD_SHARE = 0.5
K_CHOICES = (1, 2, 8, 16, 24, 31, 32)
FW_MAX = m.FULL.nb_max
# share of draws that keep the flag beats at 0, the release framing
RELEASE_SHARE = 0.4
FLAG_DENSITIES = (0.0, 0.002, 0.01, 0.01, 0.03, 0.1, 0.5, 1.0)
# share of draws with DEM columns, and of those the share that sets the enables with NX 0
DEM_SHARE = 0.35
DEM_OFF_SHARE = 0.1
Z_MAX = m.FULL.z_max
NETWORK = m.FULL.network
PERM_POSITION = SLOTS - dem.SLOTS_PER_ROW


@dataclass
class Draw:
    code: codes.QcCode
    slot_words: list
    priors: np.ndarray
    prior_mode: str
    norm: int
    cap: int
    logicals: int
    outcome_map: list
    threshold: int = 0
    mask: int = 0
    parity: np.ndarray = None
    pending_job: tuple = None
    sliding: int = 0
    commit_rounds: int = 0
    commit_mask: int = 0
    osd_enable: int = 0
    osd_accept: int = 0
    osd_k: int = 32
    osd_order: int = 4
    osd_threshold: int = 0
    osd_cost_limit: int = m.OSD_COST_MAX
    flag_beats: int = 0
    erasure_prior: int = 0
    erasure_limit: int = m.ERASED_MAX
    source_words: list = None
    nx: int = 0
    perms: list = None
    dem_commit_mask: int = 0
    dem_source_word: int = 0
    dem_priors: np.ndarray = None
    dem_supports: np.ndarray = None
    dem_parity: np.ndarray = None

    def perm_table(self):
        return self.perms or [[(0, 0, 0)] * dem.SLOTS_PER_ROW for _ in range(m.FULL.mb_max)]

    def description(self):
        """The DEM columns as the decoder model takes them, None without any."""
        if not self.nx:
            return None
        source = (self.dem_source_word & 1, (self.dem_source_word >> 8) & 0x1F)
        return dem.Dem(Z_MAX, self.nx, self.perm_table(), self.dem_commit_mask, source)

    def dem_options(self, logicals=None):
        if not self.nx:
            return {}
        count = self.logicals if logicals is None else logicals
        return {"dem": self.description(), "dem_priors": self.dem_priors, "dem_supports": self.dem_supports[:count]}

    def geometry_word(self):
        c = self.code
        return c.mb | c.nb << 4 | c.z << 9 | c.rounds << 16 | c.bpr << 20

    def decode_word(self):
        return self.norm | self.cap << 8 | self.logicals << 16

    def sliding_word(self):
        return self.sliding | self.commit_rounds << 4

    def osd_word(self):
        return self.osd_enable | self.osd_accept << 1 | self.osd_k << 8 | self.osd_order << 16

    def osd_limits_word(self):
        return self.osd_threshold | self.osd_cost_limit << 16

    def osd_settings(self):
        return (self.osd_k, self.osd_order) if self.osd_enable else None

    def erasure_word(self):
        return self.flag_beats | self.erasure_prior << 8 | self.erasure_limit << 16

    def sources(self):
        """(enable, flag word) of the block-columns below NB, as the decoder model takes them."""
        words = self.source_words or [0] * FW_MAX
        return [(words[col] & 1, (words[col] >> 8) & 0x1F) for col in range(self.code.nb)]

    def shadow(self):
        return Shadow(self.geometry_word(), self.decode_word(), self.slot_words, self.sliding_word(), self.commit_mask,
                      self.osd_word(), self.erasure_word(), list(self.source_words or [0] * FW_MAX), self.nx,
                      self.perm_table(), self.dem_commit_mask, self.dem_source_word)

    def describe(self):
        c = self.code
        weights = np.zeros(c.nb, dtype=int)
        for row in c.rows:
            for col, _ in row:
                weights[col] += 1
        slots = [len(row) for row in c.rows]
        text = (f"MB {c.mb} NB {c.nb} Z {c.z} rounds {c.rounds} BPR {c.bpr} slots {min(slots)}-{max(slots)} "
                f"column weight {weights.max()} norm {self.norm} cap {self.cap} logicals {self.logicals} "
                f"priors {self.prior_mode} threshold {self.threshold} mask {self.mask:04x}")
        if self.sliding:
            text += f" sliding C {self.commit_rounds} commit mask {self.commit_mask:06x}"
        if self.osd_enable:
            text += (f" OSD K {self.osd_k} L {self.osd_order} accept {self.osd_accept} threshold {self.osd_threshold}"
                     f" cost limit {self.osd_cost_limit}")
        if self.flag_beats:
            enabled = sum(enable for enable, _ in self.sources())
            text += (f" FB {self.flag_beats} erasure prior {self.erasure_prior} limit {self.erasure_limit}"
                     f" sources {enabled} of {self.code.nb}")
        if self.perms:
            enabled = sum(slot[0] for row in self.perms[: self.code.mb] for slot in row)
            text += f" NX {self.nx} permutation slots {enabled}"
            if self.nx:
                edges = int(self.dem_parity.sum())
                text += (f" DEM edges {edges} DEM commit mask {self.dem_commit_mask:016x}"
                         f" DEM source {self.dem_source_word:x}")
        return text


@dataclass
class Shadow:
    geometry: int
    decode: int
    slot_words: list
    sliding: int = 0
    commit_mask: int = 0
    osd: int = 0
    erasure: int = m.ERASED_MAX << 16
    source_words: list = None
    nx: int = 0
    perms: list = None
    dem_commit_mask: int = 0
    dem_source_word: int = 0


# commit rules, written from the register description rather than taken from the model


def rule_errors(shadow, build=m.FULL):
    """COMMIT_ERROR of a shadow bank, and the bits that the rule table leaves open for it."""
    geometry, decode, slot_words = shadow.geometry, shadow.decode, shadow.slot_words
    mb, nb, z = geometry & 0xF, (geometry >> 4) & 0x1F, (geometry >> 9) & 0x7F
    rounds, bpr = (geometry >> 16) & 0xF, (geometry >> 20) & 0xF
    norm, cap, logicals = decode & 0x1F, (decode >> 8) & 0x3F, (decode >> 16) & 0x1F
    error = 0
    if not (1 <= mb <= build.mb_max and 1 <= nb <= build.nb_max and 2 <= z <= build.z_max):
        error |= 1 << 0
    if not (rounds >= 1 and bpr >= 1 and rounds * bpr == mb):
        error |= 1 << 1
    perms = shadow.perms or [[(0, 0, 0)] * dem.SLOTS_PER_ROW for _ in range(build.mb_max)]

    def circulant(row):
        """Slot words of a block-row that are not enabled permutation slot positions."""
        words = slot_words[row][: build.slots] if row < len(slot_words) else []
        return [word for position, word in enumerate(words)
                if position < PERM_POSITION or not perms[row][position - PERM_POSITION][0]]

    weight = {}
    for row in range(min(mb, build.mb_max)):
        named = []
        for word in circulant(row):
            if not (word >> 16) & 1:
                continue
            col, shift = (word >> 8) & 0x1F, word & 0x3F
            named.append(col)
            weight[col] = weight.get(col, 0) + 1
            if col >= nb:
                error |= 1 << 2
            if shift >= z:
                error |= 1 << 4
        if len(set(named)) != len(named):
            error |= 1 << 3
    if weight and max(weight.values()) > codes.COL_WEIGHT_LIMIT:
        error |= 1 << 5
    if not 1 <= cap <= 32:
        error |= 1 << 6
    if not (1 <= norm <= 16 and logicals <= 16):
        error |= 1 << 7

    # whether a slot of a committed block-row that names a block-column at or above NB fails
    # rule 8 is left open, because mask bits there are ignored, so that bit is not compared
    open_bits = 0
    if shadow.sliding & 1:
        commit_rounds = (shadow.sliding >> 4) & 0xF
        named = set()
        for row in range(min(commit_rounds * bpr, build.mb_max)):
            for word in circulant(row):
                if (word >> 16) & 1:
                    named.add((word >> 8) & 0x1F)
        unmasked = {col for col in named if col < nb and not (shadow.commit_mask >> col) & 1}
        legal = rounds >= 2 and 1 <= commit_rounds < rounds
        if not legal or unmasked:
            error |= 1 << 8
        elif any(col >= nb for col in named):
            open_bits |= 1 << 8
    if shadow.osd & 1:
        k, order = (shadow.osd >> 8) & 0x3F, (shadow.osd >> 16) & 0x7
        if not (1 <= k <= build.k_max and order <= 4):
            error |= 1 << 9
    flag_beats = shadow.erasure & 0x1F
    if flag_beats:
        words = rounds * flag_beats
        sources = (shadow.source_words or [])[: min(nb, build.nb_max)]
        if words > build.nb_max or any(word & 1 and (word >> 8) & 0x1F >= words for word in sources):
            error |= 1 << 10
        if shadow.nx and shadow.dem_source_word & 1 and (shadow.dem_source_word >> 8) & 0x1F >= words:
            error |= 1 << 10
    if shadow.nx:
        error |= dem_rule_errors(shadow, mb, z, bpr, build)
    return error, open_bits


def dem_rule_errors(shadow, mb, z, bpr, build=m.FULL):
    """Rules 11 to 13 from the register description, the permutations taken from the network alone."""
    nx, error = shadow.nx, 0
    if nx > build.z_max:
        error |= 1 << 11
    committed_rows = min((shadow.sliding >> 4 & 0xF) * bpr, mb) if shadow.sliding & 1 else 0
    weight = [0] * build.z_max
    for row in range(min(mb, build.mb_max)):
        connected = set()
        for enable, setting, mask in shadow.perms[row]:
            if not enable:
                continue
            if mask >> min(z, build.z_max):
                error |= 1 << 11
            source = build.network.permutation(setting)
            for lane in range(min(z, build.z_max)):
                if not (mask >> lane) & 1:
                    continue
                column = int(source[lane])
                if column >= nx:
                    error |= 1 << 11
                weight[column] += 1
                if (lane, column) in connected:
                    error |= 1 << 12
                connected.add((lane, column))
                if row < committed_rows and column < nx and not (shadow.dem_commit_mask >> column) & 1:
                    error |= 1 << 13
    if max(weight) > dem.COL_WEIGHT_MAX:
        error |= 1 << 12
    return error


def model_errors(shadow):
    block = m.Block(m.FULL)
    block.write_config(m.REG_GEOMETRY, shadow.geometry)
    block.write_config(m.REG_DECODE, shadow.decode)
    block.write_config(m.REG_SLIDING, shadow.sliding)
    block.write_config(m.REG_COMMIT_MASK, shadow.commit_mask)
    block.write_config(m.REG_OSD, shadow.osd)
    block.write_config(m.REG_ERASURE, shadow.erasure)
    for col, word in enumerate(shadow.source_words or []):
        block.write_config(m.REG_ERASURE_SOURCE_BASE + 4 * col, word)
    for row, words in enumerate(shadow.slot_words):
        for slot, word in enumerate(words):
            block.write_config(m.REG_SLOT_BASE + (16 * row + slot) * 4, word)
    for addr, word in dem_words(shadow):
        block.write_config(addr, word)
    return block.shadow.validate()


def dem_words(shadow):
    """(address, data) of the DEM registers and the permutation slots of a shadow bank."""
    words = [(m.REG_DEM, shadow.nx), (m.REG_DEM_SOURCE, shadow.dem_source_word),
             (m.REG_DEM_COMMIT_MASK, shadow.dem_commit_mask & 0xFFFFFFFF),
             (m.REG_DEM_COMMIT_MASK + 4, shadow.dem_commit_mask >> 32)]
    for row, slots in enumerate(shadow.perms or []):
        for k, (enable, setting, mask) in enumerate(slots):
            base = m.REG_PERM_BASE + m.PERM_ROW_BYTES * row + m.PERM_SLOT_BYTES * k
            words.append((base, enable))
            words += [(base + 4 * (m.PERM_MASK_WORD + h), (mask >> (32 * h)) & 0xFFFFFFFF) for h in range(2)]
            words += [(base + 4 * (m.PERM_SETTING_WORD + t), word) for t, word in enumerate(NETWORK.words(setting))]
    return words


# code draw


def draw_z(rng):
    pick = rng.random()
    if pick < 0.15:
        return 64
    if pick < 0.55:
        return int(rng.choice(Z_SPECIAL))
    return int(rng.integers(2, 65))


def divisors(value):
    return [d for d in range(1, value + 1) if value % d == 0]


def draw_rows(rng, mb, nb, z):
    """Block-rows of 1 to 12 slots on distinct block-columns, column weight at most the drawn cap."""
    weight_cap = int(rng.integers(1, codes.COL_WEIGHT_LIMIT + 1))
    if mb > nb * weight_cap:
        weight_cap = codes.COL_WEIGHT_LIMIT
    weight = np.zeros(nb, dtype=int)
    rows = []
    for row in range(mb):
        free = np.flatnonzero(weight < weight_cap)
        rows_left = mb - row - 1
        # keep room so that every later block-row still finds a column
        spare = int((weight_cap - weight).sum()) - rows_left
        most = min(SLOTS, len(free), spare)
        count = 1 if most <= 1 else int(rng.integers(1, most + 1))
        if rng.random() < 0.3:
            count = most
        light = free[np.argsort(weight[free] + rng.random(len(free)), kind="stable")]
        if rng.random() < 0.5:
            chosen = rng.choice(free, size=count, replace=False)
        else:
            chosen = light[:count]
        cols = sorted(int(c) for c in chosen)
        weight[cols] += 1
        rows.append([(col, int(rng.integers(z))) for col in cols])
    return rows


def draw_slot_words(rng, rows, nb, z):
    """Slot registers of each used block-row: valid slots at random positions, other slots holding
    random fields with the valid bit clear."""
    table = []
    for slots in rows:
        positions = sorted(rng.choice(SLOTS, size=len(slots), replace=False).tolist())
        words = []
        order = iter(slots)
        for position in range(SLOTS):
            if position in positions:
                col, shift = next(order)
                words.append(shift | col << 8 | 1 << 16)
            elif rng.random() < 0.5:
                words.append(int(rng.integers(64)) | int(rng.integers(32)) << 8)
            else:
                words.append(0)
        table.append(words)
    return table


def ordered_rows(slot_words):
    rows = []
    for words in slot_words:
        rows.append([((w >> 8) & 0x1F, w & 0x3F) for w in words if (w >> 16) & 1])
    return rows


def draw_priors(rng, nb, z):
    mode = str(rng.choice(["channel"] * 5 + ["wide", "extreme", "low"]))
    if mode == "channel":
        base = int(rng.integers(4, 40))
        priors = base + rng.integers(-3, 4, size=(nb, z))
    elif mode == "wide":
        priors = rng.integers(-128, 128, size=(nb, z))
    elif mode == "extreme":
        priors = rng.integers(20, 128, size=(nb, z))
        spots = rng.random((nb, z))
        priors[spots < 0.05] = 127
        priors[spots > 0.997] = -128
    else:
        priors = rng.integers(0, 9, size=(nb, z))
    priors = np.clip(priors, -128, 127)
    if rng.random() < 0.3:
        priors.flat[int(rng.integers(priors.size))] = 127
    return priors.astype(np.int64), mode


def place_lowest_prior(rng, priors, rows):
    """A prior of -128 in a lane below Z of a block-column that a slot names, so that the
    decoder loads it and clamps it to -127."""
    named = sorted({col for slots in rows for col, _ in slots})
    priors[int(rng.choice(named)), int(rng.integers(priors.shape[1]))] = -128


def draw_sliding(rng, draw):
    """Sliding enable, C and a commit mask that rule 8 takes: every block-column of a committed
    block-row, and in half the draws random other bits, some at or above NB."""
    code = draw.code
    draw.sliding = 1
    draw.commit_rounds = int(rng.integers(1, code.rounds))
    draw.commit_mask = codes.required_mask(code, draw.commit_rounds)
    if rng.random() < 0.5:
        draw.commit_mask |= int(rng.integers(1 << m.FULL.nb_max))


def draw_osd(rng, draw):
    """OSD settings of half the draws. The other half keep the enable clear with random fields,
    K 0 and L above 4 included, which rule 9 leaves alone. Limits are placed by plan_jobs."""
    if rng.random() < OSD_SHARE:
        draw.osd_enable = 1
        draw.osd_accept = int(rng.random() < 0.75)
        draw.osd_k = int(rng.choice(K_CHOICES)) if rng.random() < 0.5 else int(rng.integers(1, m.FULL.k_max + 1))
        draw.osd_order = int(rng.integers(0, 5))
    else:
        draw.osd_accept = int(rng.integers(2))
        draw.osd_k = int(rng.integers(64))
        draw.osd_order = int(rng.integers(8))
        draw.osd_threshold = int(rng.integers(128))
        draw.osd_cost_limit = int(rng.integers(1 << 13))


def draw_erasure(rng, draw, enable=None):
    """Flag beats, sources and erasure prior within rule 10. Release draws keep FB 0, half of them
    with random sources, prior and limit, which FB 0 leaves alone. The limit is placed by plan_jobs."""
    code = draw.code
    if enable is None:
        enable = rng.random() >= RELEASE_SHARE
    if not enable:
        draw.source_words = [0] * FW_MAX
        if rng.random() < 0.5:
            draw.source_words = [int(rng.integers(2)) | int(rng.integers(32)) << 8 for _ in range(FW_MAX)]
            draw.erasure_prior = int(rng.integers(128))
            draw.erasure_limit = int(rng.integers(1 << 16))
        return
    most = FW_MAX // code.rounds
    pick = rng.random()
    if pick < 0.3:
        draw.flag_beats = 1
    elif pick < 0.5:
        draw.flag_beats = most
    else:
        draw.flag_beats = int(rng.integers(1, most + 1))
    words = code.rounds * draw.flag_beats
    share = float(rng.choice([0.5, 0.9, 1.0]))
    draw.source_words = []
    for col in range(FW_MAX):
        enabled = col < code.nb and rng.random() < share
        if enabled:
            draw.source_words.append(1 | int(rng.integers(words)) << 8)
        else:
            # disabled sources and those at or above NB hold any word index
            draw.source_words.append(int(col >= code.nb and rng.random() < 0.5) | int(rng.integers(32)) << 8)
    pick = rng.random()
    if pick < 0.4:
        draw.erasure_prior = 0
    elif pick < 0.6:
        draw.erasure_prior = int(rng.integers(1, 9))
    elif pick < 0.7:
        draw.erasure_prior = 127
    else:
        draw.erasure_prior = int(rng.integers(128))


def random_setting(rng):
    words = [int(rng.integers(1 << 32)) for _ in range(NETWORK.word_count)]
    return sum(word << (32 * t) for t, word in enumerate(words)) & ((1 << NETWORK.bits) - 1)


def draw_dem(rng, draw):
    """DEM columns on the permutation slot positions that hold no valid circulant slot. Enabled positions
    sometimes hold a stale valid slot word, block-rows at and above MB random slots, and NX 0 draws keep
    their enables, all of which the decoder and the commit rules ignore."""
    code = draw.code
    off = rng.random() < DEM_OFF_SHARE
    draw.nx = 0 if off else (Z_MAX if rng.random() < 0.2 else int(rng.integers(1, Z_MAX + 1)))
    weight = np.zeros(Z_MAX, dtype=int)
    perms = []
    for row in range(m.FULL.mb_max):
        if row >= code.mb:
            perms.append([(int(rng.random() < 0.3), random_setting(rng), int(rng.integers(1 << 62)) << 2)
                          for _ in range(dem.SLOTS_PER_ROW)])
            continue
        slots, used = [], set()
        for k in range(dem.SLOTS_PER_ROW):
            position = PERM_POSITION + k
            if (draw.slot_words[row][position] >> 16) & 1 or rng.random() < 0.2:
                slots.append((0, random_setting(rng) if rng.random() < 0.3 else 0, 0))
                continue
            pairs, columns = [], set()
            if draw.nx:
                lanes = rng.permutation(code.z)[: int(rng.integers(0, code.z + 1))]
                for lane in lanes:
                    free = [j for j in range(draw.nx) if weight[j] < dem.COL_WEIGHT_MAX and j not in columns
                            and (int(lane), j) not in used]
                    if not free:
                        continue
                    column = int(rng.choice(free))
                    pairs.append((int(lane), column))
                    columns.add(column)
                    used.add((int(lane), column))
                    weight[column] += 1
            if pairs:
                setting, mask = benes.route(NETWORK, pairs)
            else:
                setting, mask = random_setting(rng), 0
            slots.append((1, setting, mask))
            if rng.random() < 0.3:
                draw.slot_words[row][position] = int(rng.integers(64)) | int(rng.integers(32)) << 8 | 1 << 16
        perms.append(slots)
    draw.perms = perms
    draw.dem_priors, _ = draw_priors(rng, 1, Z_MAX)
    draw.dem_priors = draw.dem_priors[0]
    density = float(rng.choice([0.02, 0.1, 0.3]))
    draw.dem_supports = (rng.random((codes.LOGICAL_LIMIT, Z_MAX)) < density).astype(np.uint8)
    if draw.nx:
        description = dem.Dem(Z_MAX, draw.nx, perms)
        draw.dem_parity = description.parity(code.mb, code.z)
        if draw.sliding:
            rows = draw.commit_rounds * code.bpr
            for column, checks in enumerate(description.column_checks(rows, code.z)[: draw.nx]):
                if checks:
                    draw.dem_commit_mask |= 1 << column
            if rng.random() < 0.5:
                draw.dem_commit_mask |= int(rng.integers(1 << 62)) << 2 | int(rng.integers(4))
        elif rng.random() < 0.3:
            draw.dem_commit_mask = int(rng.integers(1 << 62))
    words = code.rounds * draw.flag_beats
    if draw.flag_beats and rng.random() < 0.8:
        draw.dem_source_word = 1 | int(rng.integers(words)) << 8
    else:
        draw.dem_source_word = int(rng.integers(2)) * int(not draw.flag_beats) | int(rng.integers(32)) << 8


def draw_code(rng, index, sliding=False, erasure=None, with_dem=False, osd=None):
    mb = int(rng.integers(2 if sliding else 1, 9))
    z = draw_z(rng)
    nb = int(rng.integers(1, 25))
    if rng.random() < 0.2:
        nb = 24
    # a column weight of six bounds MB / NB
    nb = max(nb, -(-mb // codes.COL_WEIGHT_LIMIT))
    rounds = int(rng.choice(divisors(mb)[1:] if sliding else divisors(mb)))
    rows = draw_rows(rng, mb, nb, z)
    slot_words = draw_slot_words(rng, rows, nb, z)
    code = codes.QcCode(f"random{index}", z, nb, ordered_rows(slot_words), rounds=rounds)
    code.kinds = np.full(nb, codes.DATA, dtype=np.uint8)
    logicals = int(rng.integers(0, codes.LOGICAL_LIMIT + 1))
    density = float(rng.choice([0.02, 0.1, 0.3]))
    code.logicals = (rng.random((logicals, nb, z)) < density).astype(np.uint8)
    code.check_limits()
    priors, mode = draw_priors(rng, nb, z)
    if rng.random() < 0.3:
        place_lowest_prior(rng, priors, code.rows)
        mode += " with -128"
    norm = int(rng.integers(1, 17)) if rng.random() < 0.4 else int(rng.choice([10, 12, 13, 14, 16]))
    cap = int(rng.choice(CAP_CHOICES)) if rng.random() < 0.6 else int(rng.integers(1, 33))
    outcome_map = [int(rng.integers(1 << 16)) for _ in range(m.OUTCOME_W)]
    if rng.random() < 0.3:
        outcome_map = [1 << i for i in range(m.OUTCOME_W)]
    draw = Draw(code, slot_words, priors, mode, norm, cap, logicals, outcome_map)
    draw.parity = code.parity()
    if sliding:
        draw_sliding(rng, draw)
    draw_osd(rng, draw)
    if osd and not draw.osd_enable:
        draw.osd_enable, draw.osd_accept = 1, 1
        draw.osd_k, draw.osd_order = int(rng.integers(1, m.FULL.k_max + 1)), int(rng.integers(0, 5))
    draw_erasure(rng, draw, erasure)
    if with_dem:
        draw_dem(rng, draw)
    error, _ = rule_errors(draw.shadow())
    assert error == 0, f"drawn code breaks commit rules {error:#x}: {draw.describe()}"
    assert model_errors(draw.shadow()) == 0
    return draw


# draws that break one rule each


def broken_draws(rng, draw):
    """(label, shadow, expected COMMIT_ERROR, bits left open) that differ from a legal draw in one rule."""
    c = draw.code
    geometry, decode = draw.geometry_word(), draw.decode_word()
    words = [list(row) for row in draw.slot_words]

    def geo(mb=c.mb, nb=c.nb, z=c.z, rounds=c.rounds, bpr=c.bpr):
        return mb | nb << 4 | z << 9 | rounds << 16 | bpr << 20

    def dec(norm=draw.norm, cap=draw.cap, logicals=draw.logicals):
        return norm | cap << 8 | logicals << 16

    def shadow(geometry=geometry, decode=decode, rows=words, sliding=draw.sliding_word(), mask=draw.commit_mask,
               osd=draw.osd_word(), erasure=draw.erasure_word(), sources=draw.source_words, nx=draw.nx,
               perms=draw.perm_table(), dem_mask=draw.dem_commit_mask, dem_source=draw.dem_source_word):
        return Shadow(geometry, decode, rows, sliding, mask, osd, erasure, list(sources or [0] * FW_MAX), nx, perms,
                      dem_mask, dem_source)

    def first_valid(row):
        return next(i for i, w in enumerate(words[row]) if (w >> 16) & 1)

    cases = []
    cases.append(("z one", shadow(geometry=geo(z=1))))
    cases.append(("z 65", shadow(geometry=geo(z=65))))
    cases.append(("nb zero", shadow(geometry=geo(nb=0))))
    cases.append(("nb 25", shadow(geometry=geo(nb=25))))
    if c.mb > 1:
        cases.append(("rounds times bpr", shadow(geometry=geo(rounds=c.mb, bpr=c.mb))))
    cases.append(("bpr zero", shadow(geometry=geo(rounds=c.mb, bpr=0))))
    cases.append(("cap zero", shadow(decode=dec(cap=0))))
    cases.append(("cap 33", shadow(decode=dec(cap=33))))
    cases.append(("norm zero", shadow(decode=dec(norm=0))))
    cases.append(("norm 17", shadow(decode=dec(norm=17))))
    cases.append(("logicals 17", shadow(decode=dec(logicals=17))))

    row = int(rng.integers(c.mb))
    slot = first_valid(row)
    col, shift = (words[row][slot] >> 8) & 0x1F, words[row][slot] & 0x3F
    if c.nb < 24:
        bad = [list(r) for r in words]
        bad[row][slot] = shift | int(rng.integers(c.nb, 32)) << 8 | 1 << 16
        cases.append(("slot column at or above NB", shadow(rows=bad)))
    if c.z < 64:
        bad = [list(r) for r in words]
        bad[row][slot] = int(rng.integers(c.z, 64)) | col << 8 | 1 << 16
        cases.append(("shift at or above Z", shadow(rows=bad)))
    others = [i for i, w in enumerate(words[row]) if not (w >> 16) & 1]
    if others:
        bad = [list(r) for r in words]
        bad[row][others[0]] = int(rng.integers(c.z)) | col << 8 | 1 << 16
        cases.append(("duplicate block-column", shadow(rows=bad)))
    named = [r for r in range(c.mb) if any((w >> 16) & 1 and (w >> 8) & 0x1F == col for w in words[r])]
    open_rows = [r for r in range(c.mb) if r not in named and any(not (w >> 16) & 1 for w in words[r])]
    if len(named) + len(open_rows) > codes.COL_WEIGHT_LIMIT:
        bad = [list(r) for r in words]
        for r in open_rows[: codes.COL_WEIGHT_LIMIT + 1 - len(named)]:
            free = next(i for i, w in enumerate(bad[r]) if not (w >> 16) & 1)
            bad[r][free] = col << 8 | 1 << 16
        cases.append(("column weight seven", shadow(rows=bad)))

    # rule 8
    if draw.sliding:
        word = draw.sliding_word() & ~0xF0
        cases.append(("sliding C 0", shadow(sliding=word)))
        cases.append(("sliding C equal to W", shadow(sliding=word | c.rounds << 4)))
        cases.append(("sliding C above W", shadow(sliding=word | int(rng.integers(c.rounds + 1, 16)) << 4)))
        cases.append(("sliding one round", shadow(geometry=geo(rounds=1, bpr=c.mb))))
        required = codes.required_mask(c, draw.commit_rounds)
        missing = int(rng.choice([b for b in range(c.nb) if (required >> b) & 1]))
        cases.append(("sliding committed column missing", shadow(mask=draw.commit_mask & ~(1 << missing))))
    elif c.mb > 1:
        cases.append(("sliding enable with C 0", shadow(sliding=1, mask=int(rng.integers(1 << 24)))))

    # rule 9
    if draw.osd_enable:
        word = draw.osd_word() & ~(0x3F << 8)
        cases.append(("OSD K 0", shadow(osd=word)))
        cases.append(("OSD K above K_MAX", shadow(osd=word | int(rng.integers(m.FULL.k_max + 1, 64)) << 8)))
        cases.append(("OSD order above 4", shadow(osd=draw.osd_word() & ~(0x7 << 16) | int(rng.integers(5, 8)) << 16)))
    else:
        cases.append(("OSD enable with K 0", shadow(osd=1 | int(rng.integers(8)) << 16)))

    # rule 10
    keep = draw.erasure_word() & ~0x1F
    too_many = FW_MAX // c.rounds + 1
    cases.append(("flag beats over FW_MAX", shadow(erasure=keep | int(rng.integers(too_many, 32)))))
    if draw.flag_beats:
        sources = list(draw.source_words)
        col = int(rng.integers(c.nb))
        sources[col] = 1 | int(rng.integers(c.rounds * draw.flag_beats, 32)) << 8
        cases.append(("erasure source past the flag words", shadow(sources=sources)))
    else:
        sources = [1 | 31 << 8] * FW_MAX
        cases.append(("flag beats with a source past the flag words", shadow(erasure=keep | 1, sources=sources)))

    # rules 11 to 13
    if draw.nx:
        perms = draw.perm_table()
        cases.append(("NX above Z_MAX", shadow(nx=int(rng.integers(Z_MAX + 1, 128)))))
        enabled = [(r, k) for r in range(c.mb) for k in range(2) if perms[r][k][0]]
        if enabled and c.z < Z_MAX:
            r, k = enabled[int(rng.integers(len(enabled)))]
            bad = [list(row) for row in perms]
            enable, setting, mask = bad[r][k]
            bad[r][k] = (enable, setting, mask | 1 << int(rng.integers(c.z, Z_MAX)))
            cases.append(("permutation mask bit at or above Z", shadow(perms=bad)))
        both = [r for r in range(c.mb) if perms[r][0][0] and perms[r][1][0] and perms[r][0][2]]
        if both:
            r = both[int(rng.integers(len(both)))]
            source = NETWORK.permutation(perms[r][0][1])
            lane = next(i for i in range(c.z) if (perms[r][0][2] >> i) & 1)
            bad = [list(row) for row in perms]
            bad[r][1] = (1, *benes.route(NETWORK, [(lane, int(source[lane]))]))
            cases.append(("one check to one DEM column through both slots", shadow(perms=bad)))
        if draw.sliding:
            required = [j for j, checks in enumerate(draw.description().column_checks(draw.commit_rounds * c.bpr, c.z))
                        if checks and j < draw.nx]
            if required:
                missing = int(rng.choice(required))
                cases.append(("DEM commit mask misses a committed column",
                              shadow(dem_mask=draw.dem_commit_mask & ~(1 << missing))))
        if draw.flag_beats:
            word = 1 | int(rng.integers(c.rounds * draw.flag_beats, 32)) << 8
            cases.append(("DEM source past the flag words", shadow(dem_source=word)))

    out = []
    for label, case in cases:
        expected, open_bits = rule_errors(case)
        got = model_errors(case)
        assert got & ~open_bits == expected, f"{label}: model gives {got:#x}, rules give {expected:#x}"
        if expected == 0:
            continue
        out.append((label, case, expected, open_bits))
    return out


# session


class RandomSession(vectors.Session):
    def __init__(self, name, rng):
        super().__init__(name, m.FULL)
        self.rng = rng
        self.counts = dict.fromkeys(CATEGORIES, 0)
        self.events = {"codes": 0, "sliding_codes": 0, "attempts": 0, "middle_windows": 0, "mid_job_commits": 0,
                       "commits_with_jobs_queued": 0, "refused_commits": 0, "snapshots": 0, "reads_in_traffic": 0,
                       "tag_gaps": 0, "jobs_with_prior_-128": 0, "osd_codes": 0, "osd_sliding_codes": 0,
                       "osd_decisions": 0, "osd_accepts": 0, "erasure_codes": 0, "erasure_sliding_codes": 0,
                       "erased_decisions": 0, "erased_accepts": 0, "jobs_over_limit": 0, "dem_codes": 0,
                       "dem_sliding_codes": 0, "dem_osd_codes": 0, "dem_erasure_codes": 0, "dem_off_codes": 0}
        self.decided = 0
        self.draw = None

    def gap(self, cycles):
        if cycles:
            super().gap(cycles)

    def write_slots(self, slot_words):
        for row, words in enumerate(slot_words):
            self.write_slots_row(row, words)

    def write_slots_row(self, row, words):
        for slot, word in enumerate(words):
            addr = m.REG_SLOT_BASE + (row * 16 + slot) * 4
            if self.block.read_config(addr) != word:
                self.write(addr, word)

    def write_erasure(self, erasure, source_words):
        if self.block.read_config(m.REG_ERASURE) != erasure:
            self.write(m.REG_ERASURE, erasure)
        for col, word in enumerate(source_words):
            addr = m.REG_ERASURE_SOURCE_BASE + 4 * col
            if self.block.read_config(addr) != word:
                self.write(addr, word)

    def write_shadow(self, draw):
        self.write(m.REG_GEOMETRY, draw.geometry_word())
        self.write(m.REG_DECODE, draw.decode_word())
        self.write(m.REG_THRESHOLD, draw.threshold | draw.mask << 16)
        self.write(m.REG_DEADLINE, BIG_DEADLINE)
        self.program_sliding(draw.sliding, draw.commit_rounds, draw.commit_mask)
        if self.block.read_config(m.REG_OSD) != draw.osd_word():
            self.write(m.REG_OSD, draw.osd_word())
        if self.block.read_config(m.REG_OSD_LIMITS) != draw.osd_limits_word():
            self.write(m.REG_OSD_LIMITS, draw.osd_limits_word())
        self.write_erasure(draw.erasure_word(), draw.source_words)
        for i, row in enumerate(draw.outcome_map):
            if self.block.shadow.outcome_map[i] != row:
                self.write(m.REG_OUTCOME_MAP + 4 * i, row)
        self.write_slots(draw.slot_words)
        for row in range(draw.code.mb, m.FULL.mb_max):
            self.write_slots_row(row, [0] * SLOTS)
        code = draw.code
        priors = draw.priors & 0xFF
        for col in range(code.nb):
            for word in range((code.z + 3) // 4):
                lanes = range(4 * word, min(4 * word + 4, code.z))
                value = sum(int(priors[col, lane]) << (8 * (lane - 4 * word)) for lane in lanes)
                self.write(m.REG_LLR_BASE + col * 64 + 4 * word, value)
        for col in range(code.nb):
            for logical in range(draw.logicals):
                for half in range((code.z + 31) // 32):
                    bits = code.logicals[logical, col, 32 * half: min(32 * half + 32, code.z)]
                    self.write(m.REG_SUPPORT_BASE + col * 128 + logical * 8 + 4 * half, m.pack_lanes(bits))
        self.write_dem(draw.shadow())
        if draw.nx:
            self.program_dem_priors(draw.dem_priors)
            self.program_dem_supports(draw.dem_supports[: draw.logicals])

    def write_dem(self, shadow):
        for addr, word in dem_words(shadow):
            self.write_changed(addr, word)

    def refused_commit(self, draw):
        cases = broken_draws(self.rng, draw)
        label, shadow, expected, open_bits = cases[int(self.rng.integers(len(cases)))]
        self.note(f"refused commit: {label}")
        self.write(m.REG_GEOMETRY, shadow.geometry)
        self.write(m.REG_DECODE, shadow.decode)
        self.program_sliding(shadow.sliding & 1, shadow.sliding >> 4, shadow.commit_mask)
        if self.block.read_config(m.REG_OSD) != shadow.osd:
            self.write(m.REG_OSD, shadow.osd)
        self.write_erasure(shadow.erasure, shadow.source_words)
        self.write_slots(shadow.slot_words)
        self.write_dem(shadow)
        self.commit()
        assert self.block.commit_error & ~open_bits == expected
        self.read(m.REG_COMMIT_ERROR, 0xFFFFFFFF & ~open_bits)
        self.read(m.REG_IRQ_STATUS, 0x3)
        self.write(m.REG_IRQ_STATUS, 0x2)
        self.events["refused_commits"] += 1

    # jobs

    def error_rates(self, count, columns):
        rates = np.array(self.rng.choice(ERROR_COUNTS, size=count)) / columns
        high = self.rng.random(count) < 0.1
        rates[high] = self.rng.choice(ERROR_RATES, size=int(high.sum()))
        return rates

    def window_syndromes(self, draw, rates, erased=None, dem_erased=None):
        """Syndromes at the given error rates, with every erased column in error at one half. DEM columns
        are in error at the same rates."""
        code = draw.code
        count = len(rates)
        errors = (self.rng.random((count, code.n)) < rates[:, None]).astype(np.int64)
        if erased is not None:
            errors ^= (erased.reshape(count, code.n) & (self.rng.random((count, code.n)) < 0.5)).astype(np.int64)
        syndromes = (errors @ draw.parity.T.astype(np.int64)) & 1
        if draw.nx:
            dem_errors = (self.rng.random((count, draw.nx)) < rates[:, None]).astype(np.int64)
            if dem_erased is not None:
                dem_errors ^= (dem_erased & (self.rng.random((count, draw.nx)) < 0.5)).astype(np.int64)
            syndromes ^= (dem_errors @ draw.dem_parity.T.astype(np.int64)) & 1
        return syndromes.reshape(count, code.mb, code.z).astype(np.uint8)

    def flag_words(self, draw, rounds):
        """Flag words of one job or attempt, FB per round, at a density drawn per job. Lanes at and
        above Z carry random bits in some jobs, because ingest must ignore them."""
        z = draw.code.z
        count = rounds * draw.flag_beats
        density = float(self.rng.choice(FLAG_DENSITIES))
        lanes = self.rng.random((count, z)) < density
        words = [m.pack_lanes(row) for row in lanes]
        if z < 64 and self.rng.random() < 0.3:
            words = [word | int(self.rng.integers(1 << (64 - z))) << z for word in words]
        elif z < 64 and draw.nx > z:
            # the DEM source reads the bits up to NX, so they take the job's density too
            high = self.rng.random((count, 64 - z)) < density
            words = [word | m.pack_lanes(row) << z for word, row in zip(words, high)]
        return words

    def flag_lanes(self, words, lanes):
        bits = [[(word >> lane) & 1 for lane in range(lanes)] for word in words]
        return np.array(bits, dtype=bool).reshape(-1, lanes)

    def window_dem_erased(self, draw, words):
        """Erased DEM columns (nx,) of a window from its flag words, None without DEM columns."""
        if not draw.nx:
            return None
        return draw.description().erased(self.flag_lanes(words, Z_MAX)[None], draw.flag_beats)[0]

    def window_erased(self, draw, words):
        """Erased columns (nb, z) of a window from its flag words."""
        z = draw.code.z
        lanes = np.array([[(word >> lane) & 1 for lane in range(z)] for word in words], dtype=bool).reshape(-1, z)
        return m.decoder.erased_columns(lanes[None], draw.sources(), draw.code.nb, z)[0]

    def plan_jobs(self, draw, count):
        """Detectors drawn from several error rates, with their flag words, decoded once to place the
        threshold and the erasure limit. An attempt of k + 1 windows takes the new rounds of each later
        window from a window syndrome of its own, all at the attempt's error rate."""
        code = draw.code
        supports = code.logicals[: draw.logicals]
        rates = self.error_rates(count, code.n)
        osd_bit, cost = np.zeros(count, bool), np.zeros(count, np.int64)
        flags = [[] for _ in range(count)]
        options = draw.dem_options()
        dem_supports = {key: options[key] for key in ("dem", "dem_supports") if key in options}
        if not draw.sliding:
            erased = dem_erased = None
            if draw.flag_beats:
                flags = [self.flag_words(draw, code.rounds) for _ in range(count)]
                erased = np.array([self.window_erased(draw, words) for words in flags])
                if draw.nx:
                    dem_erased = np.array([self.window_dem_erased(draw, words) for words in flags])
            detectors = self.window_syndromes(draw, rates, erased, dem_erased)
            result = m.decoder.decode(code.rows, code.nb, code.z, draw.priors, detectors, supports, draw.norm, draw.cap,
                                      erased=erased, erasure_prior=draw.erasure_prior, dem_erased=dem_erased, **options)
            if draw.osd_enable:
                batch = m.decoder.post_process(code.rows, code.nb, code.z, result, detectors, supports, draw.osd_k,
                                               draw.osd_order, **dem_supports)
                result.correction, osd_bit, cost = batch.correction, batch.solved, batch.cost
        else:
            step = draw.commit_rounds * code.bpr
            chains = self.rng.integers(0, CHAIN_MAX + 1, size=count)
            detectors = []
            for index, (k, rate) in enumerate(zip(chains, rates)):
                erased = dem_erased = None
                if draw.flag_beats:
                    flags[index] = self.flag_words(draw, code.rounds + k * draw.commit_rounds)
                    span = draw.commit_rounds * draw.flag_beats
                    window_words = [flags[index][j * span : j * span + code.rounds * draw.flag_beats]
                                    for j in range(k + 1)]
                    erased = np.array([self.window_erased(draw, words) for words in window_words])
                    if draw.nx:
                        dem_erased = np.array([self.window_dem_erased(draw, words) for words in window_words])
                windows = self.window_syndromes(draw, np.full(k + 1, rate), erased, dem_erased)
                detectors.append(np.concatenate([windows[0]] + [w[code.mb - step :] for w in windows[1:]]))
            result = m.decoder.AttemptResult(np.zeros(count, bool), np.zeros(count, int), np.zeros(count, int),
                                             np.zeros(count, np.int64), [])
            result.erased = np.zeros(count, np.int64)
            for k in np.unique(chains):
                chosen = np.flatnonzero(chains == k)
                lanes = None
                if draw.flag_beats:
                    width = Z_MAX if draw.nx else code.z
                    lanes = np.array([[[(word >> lane) & 1 for lane in range(width)] for word in flags[i]]
                                      for i in chosen], dtype=bool)
                part = m.decoder.decode_attempt(code.rows, code.nb, code.z, draw.priors, [detectors[i] for i in chosen],
                                                supports, draw.norm, draw.cap, code.bpr, draw.commit_rounds,
                                                draw.commit_mask, osd=draw.osd_settings(), flags=lanes,
                                                flag_beats=draw.flag_beats, sources=draw.sources(),
                                                erasure_prior=draw.erasure_prior, **options)
                for name in ("converged", "iterations", "confidence", "correction"):
                    getattr(result, name)[chosen] = getattr(part, name)
                if draw.flag_beats:
                    result.erased[chosen] = part.erased
                if draw.osd_enable:
                    osd_bit[chosen], cost[chosen] = part.osd, part.osd_cost
        if draw.osd_enable:
            self.place_osd_limits(draw, result.confidence[osd_bit], cost[osd_bit])
        if draw.flag_beats:
            self.place_erasure_limit(draw, result.erased)
            self.events["jobs_over_limit"] += int((result.erased[:-1] > draw.erasure_limit).sum())
        seen = result.confidence[result.converged]
        pick = self.rng.random()
        if len(seen) and pick < 0.7:
            draw.threshold = int(np.clip(int(self.rng.choice(seen)) + int(self.rng.integers(-1, 2)), 0, 127))
        elif pick < 0.85:
            draw.threshold = 0
        else:
            draw.threshold = int(self.rng.integers(128))
        draw.mask = int(self.rng.choice([0, 0xFFFF, int(self.rng.integers(1 << 16))]))
        outcomes = []
        for index in range(count):
            correction = int(result.correction[index])
            clean = 0
            for i in range(m.OUTCOME_W):
                clean |= m.parity16(draw.outcome_map[i] & correction) << i
            pick = self.rng.random()
            if pick < 0.5:
                outcomes.append(clean)
            elif pick < 0.75:
                outcomes.append(clean ^ (1 << int(self.rng.integers(16))))
            else:
                outcomes.append(int(self.rng.integers(1 << 16)))
        return list(zip(detectors, flags)), outcomes

    def place_erasure_limit(self, draw, counts):
        """Off, 0, or at or next to the erased-column count of a planned job."""
        pick = self.rng.random()
        if pick < 0.3:
            draw.erasure_limit = m.ERASED_MAX
        elif pick < 0.75 and len(counts):
            draw.erasure_limit = int(np.clip(int(self.rng.choice(counts)) + int(self.rng.integers(-1, 2)), 0,
                                             m.ERASED_MAX))
        elif pick < 0.85:
            draw.erasure_limit = 0
        else:
            draw.erasure_limit = int(self.rng.integers(0, 64))

    def place_osd_limits(self, draw, confidences, costs):
        """Threshold and cost limit at or next to a value that a frame of the draw reaches, or at the ends."""
        pick = self.rng.random()
        if len(confidences) and pick < 0.6:
            draw.osd_threshold = int(np.clip(int(self.rng.choice(confidences)) + int(self.rng.integers(-1, 2)), 0, 127))
        elif pick < 0.8:
            draw.osd_threshold = 0
        else:
            draw.osd_threshold = int(self.rng.integers(128))
        pick = self.rng.random()
        if len(costs) and pick < 0.5:
            draw.osd_cost_limit = int(np.clip(int(self.rng.choice(costs)) + int(self.rng.integers(-1, 2)), 0,
                                              m.OSD_COST_MAX))
        elif pick < 0.8:
            draw.osd_cost_limit = m.OSD_COST_MAX
        else:
            draw.osd_cost_limit = int(self.rng.integers(0, 400))

    def count(self, word, cap):
        converged, iterations = (word >> 9) & 1, (word >> 12) & 0x3F
        if converged and iterations == 0:
            self.counts["iteration_zero"] += 1
        elif converged and iterations < cap:
            self.counts["converged"] += 1
        elif converged:
            self.counts["converged_at_cap"] += 1
        else:
            self.counts["not_converged"] += 1
        self.counts["accepted"] += (word >> 8) & 1
        self.events["osd_decisions"] += (word >> 57) & 1
        self.events["osd_accepts"] += (word >> 57) & (word >> 8) & 1
        self.events["erased_decisions"] += (word >> 58) & 1
        self.events["erased_accepts"] += (word >> 58) & (word >> 8) & 1
        self.decided += 1

    def send(self, job, outcome, first=0, count=None, tag=None):
        """Beats first .. first + count - 1 of one job or attempt, each round its detector beats
        and then its flag beats."""
        draw = self.draw
        code = draw.code
        detectors, flags = job
        tag = self.tag if tag is None else tag
        raw = m.raw_beats(detectors, code.bpr)
        beats = []
        for round_number in range(len(raw) // code.bpr):
            rows = raw[round_number * code.bpr : (round_number + 1) * code.bpr]
            words = flags[round_number * draw.flag_beats : (round_number + 1) * draw.flag_beats]
            beats += [(m.pack_lanes(row), round_number) for row in rows] + [(word, round_number) for word in words]
        last_beat = len(beats) if count is None else first + count
        before = len(self.block.decisions)
        for k in range(first, last_beat):
            if k == first and self.rng.random() < 0.2:
                self.gap(int(self.rng.integers(1, 600)))
            last = k == len(beats) - 1
            data, round_number = beats[k]
            self.beat(data, tag, m.round_index(round_number), last, outcome if last else 0)
        for word in self.block.decisions[before:]:
            self.count(word, self.job_cap)
        if last_beat == len(beats):
            if draw.sliding:
                self.events["attempts"] += 1
                self.events["middle_windows"] += (len(raw) - code.mb) // (draw.commit_rounds * code.bpr)
            if draw.priors.min() == -128:
                self.events["jobs_with_prior_-128"] += 1
        return tag

    def start_job(self):
        if self.rng.random() < 0.03:
            self.tag = (self.tag + int(self.rng.integers(2, 200))) & 0xFF
            self.events["tag_gaps"] += 1
        self.job_cap = self.draw.cap
        return self.next_tag()

    def traffic_reads(self):
        """Registers whose value does not depend on cycle timing while jobs are in flight."""
        self.events["reads_in_traffic"] += 1
        choice = int(self.rng.integers(6))
        if not self.block.settled and choice in (0, 2, 3, 4):
            # the commit may still be copying, so busy, commit done and the shadow are not known
            self.read(m.REG_STATUS, 0x5)
        elif choice == 0:
            self.read(m.REG_STATUS, 0x7)
        elif choice == 1:
            self.read(m.REG_STAT_BASE + 4 * int(self.rng.integers(len(m.STAT_NAMES))))
            self.read(m.REG_HIST_BASE + 4 * int(self.rng.integers(m.HIST_BINS)))
            self.read(int(self.rng.choice([m.REG_STAT_OSD_RUNS + 4 * int(self.rng.integers(3)),
                                           m.REG_OSD_CONF_HIST_BASE + 4 * int(self.rng.integers(m.HIST_BINS)),
                                           m.REG_OSD_COST_HIST_BASE + 4 * int(self.rng.integers(m.HIST_BINS)),
                                           m.REG_STAT_ERASED + 4 * int(self.rng.integers(3)),
                                           m.REG_ERASED_HIST_BASE + 4 * int(self.rng.integers(m.HIST_BINS))])))
        elif choice == 2:
            self.read(m.REG_IRQ_STATUS, 0x3)
            self.read(m.REG_COMMIT_ERROR)
        elif choice == 3:
            self.read(m.REG_GEOMETRY)
            self.read(m.REG_DECODE)
            self.read(m.REG_THRESHOLD)
            self.read(m.REG_OSD)
            self.read(m.REG_OSD_LIMITS)
            self.read(m.REG_ERASURE)
            self.read(m.REG_ERASURE_SOURCE_BASE + 4 * int(self.rng.integers(FW_MAX)))
            self.read(m.REG_DEM)
            self.read(m.REG_DEM_COMMIT_MASK + 4)
            # a DEM word holds unknown content until software writes it
            if self.block.dem_written:
                self.read(m.REG_LLR_DEM + 4 * int(self.rng.integers(m.FULL.llr_words)))
        elif choice == 4:
            code = self.draw.code
            column, word = int(self.rng.integers(code.nb)), int(self.rng.integers((code.z + 3) // 4))
            self.read(m.REG_LLR_BASE + column * 64 + 4 * word)
        else:
            self.read(m.REG_ID)
            self.read(m.REG_CTRL)
            self.read(m.REG_IRQ_ENABLE)

    def quiet_checks(self):
        """After a drain every counter and interrupt bit is settled, but for the overruns."""
        self.snapshot_windows()
        self.read_osd_statistics()
        self.read_erasure_statistics()
        self.events["snapshots"] += 1
        self.read_irq()
        self.write(m.REG_IRQ_STATUS, int(self.rng.integers(64)))
        self.read_irq()
        self.read(m.REG_STATUS, 0x1F)
        if self.rng.random() < 0.3:
            self.write(m.REG_CMD, m.CMD_CLEAR)
            self.snapshot_windows()

    # code switches

    def switch(self, draw):
        old = self.draw
        self.note(f"code {self.events['codes']}: {draw.describe()}")
        self.events["codes"] += 1
        self.events["sliding_codes"] += draw.sliding
        self.events["osd_codes"] += draw.osd_enable
        self.events["osd_sliding_codes"] += draw.osd_enable & draw.sliding
        self.events["erasure_codes"] += draw.flag_beats > 0
        self.events["erasure_sliding_codes"] += draw.flag_beats > 0 and draw.sliding
        if draw.nx:
            self.events["dem_codes"] += 1
            self.events["dem_sliding_codes"] += draw.sliding
            self.events["dem_osd_codes"] += draw.osd_enable
            self.events["dem_erasure_codes"] += draw.flag_beats > 0 and draw.dem_source_word & 1
        elif draw.perms:
            self.events["dem_off_codes"] += 1
        if old is None:
            self.write_shadow(draw)
            self.commit()
            self.enable()
            self.draw = draw
            return

        # a first beat is bound at ingest, which the port does not show, so a commit may only act
        # once a later beat proves that every job sent so far has been taken
        style = self.rng.random()
        self.write_shadow(draw)
        if old.code.mb >= 4 and style < 0.35:
            job, outcome = old.pending_job
            tag = self.start_job()
            taken = int(self.rng.integers(3, old.code.mb))
            self.send(job, outcome, 0, taken, tag)
            self.note("commit with a job open on the old bank")
            self.write(m.REG_CMD, m.CMD_COMMIT)
            self.write(m.REG_THRESHOLD, int(self.rng.integers(1 << 32)))
            self.write(m.REG_CMD, m.CMD_COMMIT)
            self.wait_switch()
            self.read(m.REG_STATUS, 0xF)
            self.gap(int(self.rng.integers(0, 200)))
            self.send(job, outcome, taken, len(job[0]) + len(job[1]) - taken, tag)
            self.events["mid_job_commits"] += 1
        elif old.code.mb >= 3 and style < 0.7:
            self.note("commit with jobs of the old bank queued, new jobs follow at once")
            self.write(m.REG_CMD, m.CMD_COMMIT)
            self.block.settled = False
            self.wait_switch()
            self.read(m.REG_STATUS, 0x5)
            self.events["commits_with_jobs_queued"] += 1
        else:
            if old.code.mb < 3:
                self.drain()
            self.commit()
        self.draw = draw

    def wait_switch(self):
        """The bank switches MB_MAX + 4 cycles after the command, and every read takes at least two."""
        for _ in range(m.FULL.mb_max):
            self.read(m.REG_ID)

    def run_code(self, draw, count):
        jobs, outcomes = self.plan_jobs(draw, count + 1)
        self.switch(draw)
        draw.pending_job = (jobs[count], outcomes[count])
        for index in range(count):
            if index == count - 1 and not self.block.settled:
                self.settle()
            tag = self.start_job()
            self.send(jobs[index], outcomes[index], tag=tag)
            if self.rng.random() < 0.08:
                self.traffic_reads()
            if self.rng.random() < 0.01 and self.block.settled:
                self.drain()
                self.quiet_checks()


def session(seed, jobs):
    rng = np.random.default_rng([seed, 0x5EED])
    s = RandomSession(f"random_{seed}", rng)
    s.note(f"random regression, seed {seed}, {jobs} jobs")
    s.write(m.REG_IRQ_ENABLE, int(rng.integers(64)))
    index = 0
    while s.decided < jobs:
        # every session holds window-mode jobs and sliding attempts
        # the first code keeps the release framing and the second, an attempt code, has flag beats
        sliding = index == 1 or (index > 1 and rng.random() < SLIDING_SHARE)
        # the second and third codes have DEM columns, the third in window mode with OSD and flag beats
        with_dem = index in (1, 2) or (index > 2 and rng.random() < DEM_SHARE)
        if index == 2:
            sliding = False
        draw = draw_code(rng, index, sliding=sliding, erasure={0: False, 1: True, 2: True}.get(index),
                         with_dem=with_dem, osd=index == 2)
        while index in (1, 2) and not (draw.nx and draw.dem_source_word & 1):
            draw = draw_code(rng, index, sliding=sliding, erasure=True, with_dem=True, osd=index == 2)
        index += 1
        count = min(jobs - s.decided, int(rng.integers(4, 40)))
        s.run_code(draw, max(1, count))
        if rng.random() < 0.25:
            s.refused_commit(draw)
    s.drain()
    s.quiet_checks()
    return s


def main():
    parser = argparse.ArgumentParser(description="write the random-geometry regression vector files")
    parser.add_argument("out", type=pathlib.Path, help="output folder")
    parser.add_argument("--seeds", default="1", help="seeds, comma- or space-separated")
    parser.add_argument("--jobs", type=int, default=500, help="decided jobs per seed")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for old in args.out.glob("random_*.vec"):
        old.unlink()
    totals = dict.fromkeys(CATEGORIES, 0)
    event_totals = {}
    for seed in [int(text) for text in args.seeds.replace(",", " ").split()]:
        began = time.time()
        s = session(seed, args.jobs)
        (args.out / f"random_{seed}.vec").write_text(s.text())
        for key in CATEGORIES:
            totals[key] += s.counts[key]
        for key, value in s.events.items():
            event_totals[key] = event_totals.get(key, 0) + value
        counts = ", ".join(f"{key.replace('_', ' ')} {value}" for key, value in s.counts.items())
        events = ", ".join(f"{key.replace('_', ' ')} {value}" for key, value in s.events.items())
        print(f"random_{seed}: {s.decided} decided ({counts}); {events}; {time.time() - began:.1f} s", flush=True)
    print("total: " + ", ".join(f"{key.replace('_', ' ')} {value}" for key, value in totals.items()))
    missing = [key for key in CATEGORIES if totals[key] == 0]
    missing += [key for key in ("middle_windows", "jobs_with_prior_-128", "osd_decisions", "osd_accepts",
                                "erasure_codes", "erasure_sliding_codes", "erased_decisions", "erased_accepts",
                                "jobs_over_limit", "dem_codes", "dem_sliding_codes", "dem_osd_codes",
                                "dem_erasure_codes")
                if event_totals[key] == 0]
    if missing:
        raise SystemExit("no job of kind " + ", ".join(missing))


if __name__ == "__main__":
    main()
