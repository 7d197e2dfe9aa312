"""Random-geometry regression: vector files of random full-size sessions, one per seed."""

import argparse
import pathlib
import time
from dataclasses import dataclass

import numpy as np

import codes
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

    def geometry_word(self):
        c = self.code
        return c.mb | c.nb << 4 | c.z << 9 | c.rounds << 16 | c.bpr << 20

    def decode_word(self):
        return self.norm | self.cap << 8 | self.logicals << 16

    def describe(self):
        c = self.code
        weights = np.zeros(c.nb, dtype=int)
        for row in c.rows:
            for col, _ in row:
                weights[col] += 1
        slots = [len(row) for row in c.rows]
        return (f"MB {c.mb} NB {c.nb} Z {c.z} rounds {c.rounds} BPR {c.bpr} slots {min(slots)}-{max(slots)} "
                f"column weight {weights.max()} norm {self.norm} cap {self.cap} logicals {self.logicals} "
                f"priors {self.prior_mode} threshold {self.threshold} mask {self.mask:04x}")


# commit rules, written from the register description rather than taken from the model


def rule_errors(geometry, decode, slot_words, build=m.FULL):
    mb, nb, z = geometry & 0xF, (geometry >> 4) & 0x1F, (geometry >> 9) & 0x7F
    rounds, bpr = (geometry >> 16) & 0xF, (geometry >> 20) & 0xF
    norm, cap, logicals = decode & 0x1F, (decode >> 8) & 0x3F, (decode >> 16) & 0x1F
    error = 0
    if not (1 <= mb <= build.mb_max and 1 <= nb <= build.nb_max and 2 <= z <= build.z_max):
        error |= 1 << 0
    if not (rounds >= 1 and bpr >= 1 and rounds * bpr == mb):
        error |= 1 << 1
    weight = {}
    for row in range(min(mb, build.mb_max)):
        named = []
        for word in slot_words[row][: build.slots]:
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
    return error


def model_errors(geometry, decode, slot_words):
    block = m.Block(m.FULL)
    block.write_config(m.REG_GEOMETRY, geometry)
    block.write_config(m.REG_DECODE, decode)
    for row, words in enumerate(slot_words):
        for slot, word in enumerate(words):
            block.write_config(m.REG_SLOT_BASE + (16 * row + slot) * 4, word)
    return block.shadow.validate()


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
        priors.flat[int(rng.integers(priors.size))] = int(rng.choice([-128, 127]))
    return priors.astype(np.int64), mode


def draw_code(rng, index):
    mb = int(rng.integers(1, 9))
    z = draw_z(rng)
    nb = int(rng.integers(1, 25))
    if rng.random() < 0.2:
        nb = 24
    # a column weight of six bounds MB / NB
    nb = max(nb, -(-mb // codes.COL_WEIGHT_LIMIT))
    rounds = int(rng.choice(divisors(mb)))
    rows = draw_rows(rng, mb, nb, z)
    slot_words = draw_slot_words(rng, rows, nb, z)
    code = codes.QcCode(f"random{index}", z, nb, ordered_rows(slot_words), rounds=rounds)
    code.kinds = np.full(nb, codes.DATA, dtype=np.uint8)
    logicals = int(rng.integers(0, codes.LOGICAL_LIMIT + 1))
    density = float(rng.choice([0.02, 0.1, 0.3]))
    code.logicals = (rng.random((logicals, nb, z)) < density).astype(np.uint8)
    code.check_limits()
    priors, mode = draw_priors(rng, nb, z)
    norm = int(rng.integers(1, 17)) if rng.random() < 0.4 else int(rng.choice([10, 12, 13, 14, 16]))
    cap = int(rng.choice(CAP_CHOICES)) if rng.random() < 0.6 else int(rng.integers(1, 33))
    outcome_map = [int(rng.integers(1 << 16)) for _ in range(m.OUTCOME_W)]
    if rng.random() < 0.3:
        outcome_map = [1 << i for i in range(m.OUTCOME_W)]
    draw = Draw(code, slot_words, priors, mode, norm, cap, logicals, outcome_map)
    draw.parity = code.parity()
    error = rule_errors(draw.geometry_word(), draw.decode_word(), slot_words)
    assert error == 0, f"drawn code breaks commit rules {error:#x}: {draw.describe()}"
    assert model_errors(draw.geometry_word(), draw.decode_word(), slot_words) == 0
    return draw


# draws that break one rule each


def broken_draws(rng, draw):
    """(label, geometry, decode, slot rows, expected COMMIT_ERROR) that differ from a legal draw in one rule."""
    c = draw.code
    geometry, decode = draw.geometry_word(), draw.decode_word()
    words = [list(row) for row in draw.slot_words]

    def geo(mb=c.mb, nb=c.nb, z=c.z, rounds=c.rounds, bpr=c.bpr):
        return mb | nb << 4 | z << 9 | rounds << 16 | bpr << 20

    def dec(norm=draw.norm, cap=draw.cap, logicals=draw.logicals):
        return norm | cap << 8 | logicals << 16

    def first_valid(row):
        return next(i for i, w in enumerate(words[row]) if (w >> 16) & 1)

    cases = []
    cases.append(("z one", geo(z=1), decode, words))
    cases.append(("z 65", geo(z=65), decode, words))
    cases.append(("nb zero", geo(nb=0), decode, words))
    cases.append(("nb 25", geo(nb=25), decode, words))
    if c.mb > 1:
        cases.append(("rounds times bpr", geo(rounds=c.mb, bpr=c.mb), decode, words))
    cases.append(("bpr zero", geo(rounds=c.mb, bpr=0), decode, words))
    cases.append(("cap zero", geometry, dec(cap=0), words))
    cases.append(("cap 33", geometry, dec(cap=33), words))
    cases.append(("norm zero", geometry, dec(norm=0), words))
    cases.append(("norm 17", geometry, dec(norm=17), words))
    cases.append(("logicals 17", geometry, dec(logicals=17), words))

    row = int(rng.integers(c.mb))
    slot = first_valid(row)
    col, shift = (words[row][slot] >> 8) & 0x1F, words[row][slot] & 0x3F
    if c.nb < 24:
        bad = [list(r) for r in words]
        bad[row][slot] = shift | int(rng.integers(c.nb, 32)) << 8 | 1 << 16
        cases.append(("slot column at or above NB", geometry, decode, bad))
    if c.z < 64:
        bad = [list(r) for r in words]
        bad[row][slot] = int(rng.integers(c.z, 64)) | col << 8 | 1 << 16
        cases.append(("shift at or above Z", geometry, decode, bad))
    others = [i for i, w in enumerate(words[row]) if not (w >> 16) & 1]
    if others:
        bad = [list(r) for r in words]
        bad[row][others[0]] = int(rng.integers(c.z)) | col << 8 | 1 << 16
        cases.append(("duplicate block-column", geometry, decode, bad))
    named = [r for r in range(c.mb) if any((w >> 16) & 1 and (w >> 8) & 0x1F == col for w in words[r])]
    open_rows = [r for r in range(c.mb) if r not in named and any(not (w >> 16) & 1 for w in words[r])]
    if len(named) + len(open_rows) > codes.COL_WEIGHT_LIMIT:
        bad = [list(r) for r in words]
        for r in open_rows[: codes.COL_WEIGHT_LIMIT + 1 - len(named)]:
            free = next(i for i, w in enumerate(bad[r]) if not (w >> 16) & 1)
            bad[r][free] = col << 8 | 1 << 16
        cases.append(("column weight seven", geometry, decode, bad))

    out = []
    for label, g, d, rows in cases:
        expected = rule_errors(g, d, rows)
        got = model_errors(g, d, rows)
        assert got == expected, f"{label}: model gives {got:#x}, rules give {expected:#x}"
        if expected == 0:
            continue
        out.append((label, g, d, rows, expected))
    return out


# session


class RandomSession(vectors.Session):
    def __init__(self, name, rng):
        super().__init__(name, m.FULL)
        self.rng = rng
        self.counts = dict.fromkeys(CATEGORIES, 0)
        self.events = {"codes": 0, "mid_job_commits": 0, "commits_with_jobs_queued": 0, "refused_commits": 0,
                       "snapshots": 0, "reads_in_traffic": 0, "tag_gaps": 0}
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

    def write_shadow(self, draw):
        self.write(m.REG_GEOMETRY, draw.geometry_word())
        self.write(m.REG_DECODE, draw.decode_word())
        self.write(m.REG_THRESHOLD, draw.threshold | draw.mask << 16)
        self.write(m.REG_DEADLINE, BIG_DEADLINE)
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

    def refused_commit(self, draw):
        cases = broken_draws(self.rng, draw)
        label, geometry, decode, rows, expected = cases[int(self.rng.integers(len(cases)))]
        self.note(f"refused commit: {label}")
        self.write(m.REG_GEOMETRY, geometry)
        self.write(m.REG_DECODE, decode)
        self.write_slots(rows)
        self.commit()
        assert self.block.commit_error == expected
        self.read(m.REG_COMMIT_ERROR)
        self.read(m.REG_IRQ_STATUS, 0x3)
        self.write(m.REG_IRQ_STATUS, 0x2)
        self.events["refused_commits"] += 1

    # jobs

    def plan_jobs(self, draw, count):
        """Detectors drawn from several error rates, decoded once to place the threshold."""
        code = draw.code
        rates = np.array(self.rng.choice(ERROR_COUNTS, size=count)) / code.n
        high = self.rng.random(count) < 0.1
        rates[high] = self.rng.choice(ERROR_RATES, size=int(high.sum()))
        errors = (self.rng.random((count, code.n)) < rates[:, None]).astype(np.int64)
        detectors = ((errors @ draw.parity.T.astype(np.int64)) & 1).reshape(count, code.mb, code.z).astype(np.uint8)
        supports = code.logicals[: draw.logicals]
        result = m.decoder.decode(code.rows, code.nb, code.z, draw.priors, detectors, supports, draw.norm, draw.cap)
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
        return detectors, outcomes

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
        self.decided += 1

    def send(self, detectors, outcome, first=0, count=None, tag=None):
        """Beats first .. first + count - 1 of one job."""
        code = self.draw.code
        tag = self.tag if tag is None else tag
        raw = m.raw_beats(detectors, code.bpr)
        last_beat = code.mb if count is None else first + count
        before = len(self.block.decisions)
        for k in range(first, last_beat):
            if k == first and self.rng.random() < 0.2:
                self.gap(int(self.rng.integers(1, 600)))
            last = k == code.mb - 1
            self.beat(m.pack_lanes(raw[k]), tag, (k // code.bpr) % 8, last, outcome if last else 0)
        for word in self.block.decisions[before:]:
            self.count(word, self.job_cap)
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
        elif choice == 2:
            self.read(m.REG_IRQ_STATUS, 0x3)
            self.read(m.REG_COMMIT_ERROR)
        elif choice == 3:
            self.read(m.REG_GEOMETRY)
            self.read(m.REG_DECODE)
            self.read(m.REG_THRESHOLD)
        elif choice == 4:
            code = self.draw.code
            column, word = int(self.rng.integers(code.nb)), int(self.rng.integers((code.z + 3) // 4))
            self.read(m.REG_LLR_BASE + column * 64 + 4 * word)
        else:
            self.read(m.REG_ID)
            self.read(m.REG_CTRL)
            self.read(m.REG_IRQ_ENABLE)

    def quiet_checks(self):
        """After a drain every counter and interrupt bit is settled."""
        self.snapshot()
        self.events["snapshots"] += 1
        self.read(m.REG_IRQ_STATUS)
        self.write(m.REG_IRQ_STATUS, int(self.rng.integers(32)))
        self.read(m.REG_IRQ_STATUS)
        self.read(m.REG_STATUS, 0x1F)
        if self.rng.random() < 0.3:
            self.write(m.REG_CMD, m.CMD_CLEAR)
            self.snapshot()

    # code switches

    def switch(self, draw):
        old = self.draw
        self.note(f"code {self.events['codes']}: {draw.describe()}")
        self.events["codes"] += 1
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
            detectors, outcome = old.pending_job
            tag = self.start_job()
            taken = int(self.rng.integers(3, old.code.mb))
            self.send(detectors, outcome, 0, taken, tag)
            self.note("commit with a job open on the old bank")
            self.write(m.REG_CMD, m.CMD_COMMIT)
            self.write(m.REG_THRESHOLD, int(self.rng.integers(1 << 32)))
            self.write(m.REG_CMD, m.CMD_COMMIT)
            self.wait_switch()
            self.read(m.REG_STATUS, 0xF)
            self.gap(int(self.rng.integers(0, 200)))
            self.send(detectors, outcome, taken, old.code.mb - taken, tag)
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
        detectors, outcomes = self.plan_jobs(draw, count + 1)
        self.switch(draw)
        draw.pending_job = (detectors[count], outcomes[count])
        for index in range(count):
            if index == count - 1 and not self.block.settled:
                self.settle()
            tag = self.start_job()
            self.send(detectors[index], outcomes[index], tag=tag)
            if self.rng.random() < 0.08:
                self.traffic_reads()
            if self.rng.random() < 0.01 and self.block.settled:
                self.drain()
                self.quiet_checks()


def session(seed, jobs):
    rng = np.random.default_rng([seed, 0x5EED])
    s = RandomSession(f"random_{seed}", rng)
    s.note(f"random regression, seed {seed}, {jobs} jobs")
    s.write(m.REG_IRQ_ENABLE, int(rng.integers(32)))
    index = 0
    while s.decided < jobs:
        draw = draw_code(rng, index)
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
    for seed in [int(text) for text in args.seeds.replace(",", " ").split()]:
        began = time.time()
        s = session(seed, args.jobs)
        (args.out / f"random_{seed}.vec").write_text(s.text())
        for key in CATEGORIES:
            totals[key] += s.counts[key]
        counts = ", ".join(f"{key.replace('_', ' ')} {value}" for key, value in s.counts.items())
        events = ", ".join(f"{key.replace('_', ' ')} {value}" for key, value in s.events.items())
        print(f"random_{seed}: {s.decided} decided ({counts}); {events}; {time.time() - began:.1f} s", flush=True)
    print("total: " + ", ".join(f"{key.replace('_', ' ')} {value}" for key, value in totals.items()))
    missing = [key for key in CATEGORIES if totals[key] == 0]
    if missing:
        raise SystemExit("no job of kind " + ", ".join(missing))


if __name__ == "__main__":
    main()
