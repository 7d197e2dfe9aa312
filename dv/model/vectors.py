"""Vector files for the top-level testbench, one per named test."""

import argparse
import functools
import pathlib
import time

import numpy as np

import benes
import codes
import dem
import model as m

BIG_DEADLINE = 0xFFF
SETTLE_CYCLES = 4000
FLUSH_PAUSE = 1000
# a commit probe reads STATUS this many cycles before or after the edge it checks
COMMIT_PROBE_MARGIN = 1
OSD_DEFAULTS = {"enable": 0, "accept": 0, "order": m.OSD_ORDER_RESET, "threshold": 0, "cost_limit": m.OSD_COST_MAX}


class Session:
    """Drives the model and records the operations in the vector format.

    Expected decisions are written before the operation that closes their job,
    so every expectation is queued before the decision can appear."""

    def __init__(self, name, build=m.FULL):
        self.name = name
        self.build = build
        self.block = m.Block(build)
        self.lines = []
        self.tag = 0

    def note(self, text):
        self.lines.append(f"# {text}")

    def emit_decisions(self, words):
        for word in words:
            self.lines.append(f"D {word:016x}")

    def write(self, addr, data):
        before = len(self.block.decisions)
        error = self.block.apb_write(addr, data)
        self.emit_decisions(self.block.decisions[before:])
        self.lines.append(f"{'X' if error else 'W'} {addr:04x} {data & 0xFFFFFFFF:08x}")
        return error

    def write_strobed(self, addr, data, strobes):
        """S writes only the bytes whose strobe is set, here on configuration registers only."""
        bytes_kept = sum(0xFF << (8 * i) for i in range(4) if (strobes >> i) & 1)
        merged = (self.block.read_config(addr) & ~bytes_kept) | (data & bytes_kept)
        assert self.block.apb_write(addr, merged) == 0
        self.lines.append(f"S {addr:04x} {data & 0xFFFFFFFF:08x} {strobes & 0xF:x}")

    def read(self, addr, mask=0xFFFFFFFF):
        """R expects an accepted read, E one refused with PSLVERR."""
        data, error = self.block.apb_read(addr)
        self.lines.append(f"{'E' if error else 'R'} {addr:04x} {data & mask:08x} {mask:08x}")
        return data

    def commit(self):
        assert not self.block.busy and self.block.settled
        self.block.apb_write(m.REG_CMD, m.CMD_COMMIT)
        self.lines.append("C")

    def gap(self, cycles):
        self.lines.append(f"G {cycles}")

    def drain(self):
        self.lines.append("Q")

    def pause(self, cycles):
        """Holds the next operation, beat or register access, for the given cycles."""
        self.lines.append(f"P {cycles}")

    def settle(self):
        """Wait out a commit copy that started when a job closed. The gap only
        delays the next beat, so a beat must follow before any APB operation."""
        self.drain()
        self.gap(SETTLE_CYCLES)
        self.block.settled = True

    def beat(self, data, tag, round_index, last, outcome=0):
        tuser = (tag & 0xFF) | (round_index & 7) << 8 | (outcome & 0xFFFF) << 11
        words = self.block.beat(data, tuser, int(last))
        self.emit_decisions(words)
        self.lines.append(f"B {data & ((1 << 64) - 1):016x} {tuser:07x} {int(last)}")

    def snapshot(self):
        self.drain()
        self.write(m.REG_CMD, m.CMD_SNAPSHOT)
        for index in range(len(m.STAT_NAMES)):
            self.read(m.REG_STAT_BASE + 4 * index)
        for index in range(m.HIST_BINS):
            self.read(m.REG_HIST_BASE + 4 * index)

    def snapshot_windows(self, paced=False):
        """Every counter with the window and overrun counters. The overrun count is
        only known when every window was paced at least T(b) after the one before."""
        assert self.block.state != m.OPEN, "middle windows of an open attempt may still be decoding"
        self.snapshot()
        self.read(m.REG_STAT_WINDOWS)
        self.read(m.REG_STAT_OVERRUNS, 0xFFFFFFFF if paced else 0)

    def snapshot_osd(self):
        """Every counter and histogram, the OSD ones included."""
        self.snapshot()
        self.read_osd_statistics()

    def read_osd_statistics(self):
        for index in range(len(m.OSD_STAT_NAMES)):
            self.read(m.REG_STAT_OSD_RUNS + 4 * index)
        for base in (m.REG_OSD_CONF_HIST_BASE, m.REG_OSD_COST_HIST_BASE):
            for index in range(m.HIST_BINS):
                self.read(base + 4 * index)

    def read_irq(self, paced=False):
        self.read(m.REG_IRQ_STATUS, m.IRQ_BITS if paced else m.IRQ_BITS & ~(1 << m.IRQ_OVERRUN))

    # configuration

    def program(self, code, priors, norm=12, cap=32, logicals=None, threshold=16, mask=0,
                deadline=BIG_DEADLINE, outcome_map=None, commit=True, sliding=(0, 0, 0), osd=None, erasure=None):
        logicals = len(code.logicals) if logicals is None else logicals
        geometry = code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20
        self.write(m.REG_GEOMETRY, geometry)
        self.write(m.REG_DECODE, norm | cap << 8 | logicals << 16)
        self.write(m.REG_THRESHOLD, threshold | mask << 16)
        self.write(m.REG_DEADLINE, deadline)
        self.program_sliding(*sliding)
        self.program_osd(osd)
        rows = outcome_map or [1 << i for i in range(m.OUTCOME_W)]
        for i, row in enumerate(rows):
            if self.block.shadow.outcome_map[i] != row:
                self.write(m.REG_OUTCOME_MAP + 4 * i, row)
        self.program_slots(code.rows)
        priors = np.asarray(priors, dtype=np.int64) & 0xFF
        for col in range(code.nb):
            for word in range((code.z + 3) // 4):
                lanes = range(4 * word, min(4 * word + 4, code.z))
                value = sum(int(priors[col, lane]) << (8 * (lane - 4 * word)) for lane in lanes)
                self.write(m.REG_LLR_BASE + col * 64 + 4 * word, value)
        for col in range(code.nb):
            for logical in range(min(logicals, len(code.logicals))):
                for half in range((code.z + 31) // 32):
                    bits = code.logicals[logical, col, 32 * half : min(32 * half + 32, code.z)]
                    self.write(m.REG_SUPPORT_BASE + col * 128 + logical * 8 + 4 * half, m.pack_lanes(bits))
        if erasure is not None:
            self.program_erasure(**erasure)
        if commit:
            self.commit()

    def program_sliding(self, enable, commit_rounds, commit_mask):
        word = enable | commit_rounds << 4
        if self.block.read_config(m.REG_SLIDING) != word:
            self.write(m.REG_SLIDING, word)
        if self.block.read_config(m.REG_COMMIT_MASK) != commit_mask:
            self.write(m.REG_COMMIT_MASK, commit_mask)

    def program_osd(self, osd):
        """osd is None for the reset values, or a dict of enable, accept, k, order, threshold and cost_limit.
        A missing K takes the reset value of the build."""
        osd = {**OSD_DEFAULTS, "k": self.build.osd_k_reset, **(osd or {})}
        word = osd["enable"] | osd["accept"] << 1 | osd["k"] << 8 | osd["order"] << 16
        limits = osd["threshold"] | osd["cost_limit"] << 16
        if self.block.read_config(m.REG_OSD) != word:
            self.write(m.REG_OSD, word)
        if self.block.read_config(m.REG_OSD_LIMITS) != limits:
            self.write(m.REG_OSD_LIMITS, limits)

    def program_slots(self, rows):
        for r, slots in enumerate(rows):
            for j in range(self.build.slots):
                value = 0
                if j < len(slots):
                    col, shift = slots[j]
                    value = shift | col << 8 | 1 << 16
                addr = m.REG_SLOT_BASE + (r * 16 + j) * 4
                if self.block.read_config(addr) != value or value == 0:
                    self.write(addr, value)

    def enable(self):
        self.write(m.REG_CTRL, 1)

    # detector-error-model columns

    def write_changed(self, addr, value):
        if self.block.read_config(addr) != value:
            self.write(addr, value)

    def program_perm(self, r, k, slot):
        enable, setting, mask = (int(v) for v in slot)
        base = m.REG_PERM_BASE + m.PERM_ROW_BYTES * r + m.PERM_SLOT_BYTES * k
        self.write_changed(base, enable)
        for h in range(self.build.support_halves):
            self.write_changed(base + 4 * (m.PERM_MASK_WORD + h), (mask >> (32 * h)) & 0xFFFFFFFF)
        for t, word in enumerate(self.build.network.words(setting)):
            self.write_changed(base + 4 * (m.PERM_SETTING_WORD + t), word)

    def program_dem(self, description, priors=None, supports=None, clear=True):
        """NX, source, commit mask and the permutation slots of the block-rows the description lists. With
        clear, the slots of the other block-rows are disabled. The DEM table words are written when given."""
        self.write_changed(m.REG_DEM, description.nx)
        enable, word = description.source
        self.write_changed(m.REG_DEM_SOURCE, enable | word << 8)
        for h in range(2):
            self.write_changed(m.REG_DEM_COMMIT_MASK + 4 * h, (description.commit_mask >> (32 * h)) & 0xFFFFFFFF)
        for r in range(self.build.mb_max):
            if r < len(description.perms):
                for k, slot in enumerate(description.perms[r]):
                    self.program_perm(r, k, slot)
            elif clear:
                for k in range(2):
                    self.write_changed(m.REG_PERM_BASE + m.PERM_ROW_BYTES * r + m.PERM_SLOT_BYTES * k, 0)
        if priors is not None:
            self.program_dem_priors(priors)
        if supports is not None:
            self.program_dem_supports(supports)

    def program_dem_priors(self, priors):
        priors = [int(v) & 0xFF for v in priors]
        for word in range(-(-len(priors) // 4)):
            lanes = range(4 * word, min(4 * word + 4, len(priors)))
            self.write(m.REG_LLR_DEM + 4 * word, sum(priors[j] << (8 * (j - 4 * word)) for j in lanes))

    def program_dem_supports(self, supports):
        """supports holds one row of DEM column bits per logical."""
        for logical, bits in enumerate(np.asarray(supports, dtype=np.uint8)):
            for half in range(max(1, -(-len(bits) // 32))):
                self.write(m.REG_SUPPORT_DEM + 8 * logical + 4 * half, m.pack_lanes(bits[32 * half : 32 * half + 32]))

    # jobs

    def job(self, code, detectors, outcome=0, tag=None, pace=0, commit_rounds=1, flags=None):
        """A job, or in sliding mode an attempt of any number of rounds. With pace, every
        window after the first ends that many cycles after the beat before it. flags holds
        the flag words of every round, FB a round, as lane bits or as whole TDATA values."""
        tag = self.next_tag() if tag is None else tag
        raw = m.raw_beats(detectors, code.bpr)
        if flags is not None:
            return self.flagged_job(code, raw, flags, outcome, tag, pace, commit_rounds)
        step = commit_rounds * code.bpr
        for k in range(len(raw)):
            last = k == len(raw) - 1
            if pace and k >= code.mb and (k - code.mb + 1) % step == 0:
                self.gap(pace)
            self.beat(m.pack_lanes(raw[k]), tag, m.round_index(k // code.bpr), last, outcome if last else 0)
        return tag

    def flagged_job(self, code, raw, flags, outcome, tag, pace, commit_rounds):
        flag_beats = len(flags) * code.bpr // len(raw)
        beats = interleave(raw, flags, code.bpr, flag_beats)
        span = code.bpr + flag_beats
        for k, (data, index) in enumerate(beats):
            last = k == len(beats) - 1
            window_end = (k + 1) % span == 0 and k // span >= code.rounds
            if pace and window_end and (k // span - code.rounds + 1) % commit_rounds == 0:
                self.gap(pace)
            value = data if np.isscalar(data) else m.pack_lanes(data)
            self.beat(int(value), tag, index, last, outcome if last else 0)
        return tag

    def program_erasure(self, flag_beats, prior=0, limit=m.ERASED_MAX, sources=(), bin_shift=0):
        """sources lists (enable, word) from block-column 0 up; the rest are left as they are."""
        word = flag_beats | bin_shift << 5 | prior << 8 | limit << 16
        if self.block.read_config(m.REG_ERASURE) != word:
            self.write(m.REG_ERASURE, word)
        for col, (enable, index) in enumerate(sources):
            addr = m.REG_ERASURE_SOURCE_BASE + 4 * col
            value = enable | index << 8
            if self.block.read_config(addr) != value:
                self.write(addr, value)

    def read_erasure_statistics(self):
        for index in range(len(m.ERASED_STAT_NAMES)):
            self.read(m.REG_STAT_ERASED + 4 * index)
        for index in range(m.HIST_BINS):
            self.read(m.REG_ERASED_HIST_BASE + 4 * index)

    def snapshot_erasure(self):
        """Every counter and histogram, the OSD and erasure ones included."""
        self.snapshot_osd()
        self.read_erasure_statistics()

    def next_tag(self):
        tag = self.tag
        self.tag = (self.tag + 1) & 0xFF
        return tag

    def text(self):
        return "\n".join(self.lines) + "\n"


def interleave(raw, flags, bpr, flag_beats):
    """(data, round index) of every beat: each round's BPR detector beats, then its flag beats."""
    beats = []
    for t in range(len(raw) // bpr):
        index = m.round_index(t)
        beats += [(raw[t * bpr + p], index) for p in range(bpr)]
        beats += [(flags[t * flag_beats + f], index) for f in range(flag_beats)]
    return beats


def erasure_sources(code, flag_beats):
    """Source of every block-column: the columns of round t, in order, take words t FB to t FB + FB - 1
    in turn, so at FB = columns per round each column has a word of its own. None at FB 0."""
    if not flag_beats:
        return []
    rounds = code.column_rounds if code.column_rounds is not None else np.zeros(code.nb, dtype=int)
    sources, seen = [], {}
    for col in range(code.nb):
        t = int(rounds[col])
        position = seen.get(t, 0)
        seen[t] = position + 1
        sources.append((1, t * flag_beats + position % flag_beats))
    return sources


def prior_table(code, p_data, p_meas, prior_max=14, jitter=0, rng=None):
    llr = np.log((1 - np.array([p_data, p_meas])) / np.array([p_data, p_meas]))
    units = np.round(llr * prior_max / llr.max()).astype(int)
    table = np.where(code.kinds[:, None] == codes.MEASUREMENT, units[1], units[0])
    table = np.broadcast_to(table, (code.nb, code.z)).copy()
    if jitter:
        table += rng.integers(-jitter, jitter + 1, size=table.shape)
    return table


def error_syndromes(code, p, frames, rng):
    errors = codes.sample_errors(code, p, p, frames, rng)
    return code.syndrome(errors).reshape(frames, code.mb, code.z).astype(np.uint8), errors


def decode_batch(code, priors, detectors, norm=12, cap=32, logicals=None):
    supports = code.logicals if logicals is None else code.logicals[:logicals]
    return m.decoder.decode(code.rows, code.nb, code.z, priors, detectors, supports, norm, cap)


def random_jobs(session, code, priors, count, rates, rng, outcome_bits=0):
    for _ in range(count):
        p = rates[rng.integers(len(rates))]
        detectors, _ = error_syndromes(code, p, 1, rng)
        outcome = int(rng.integers(1 << 16)) & outcome_bits
        session.job(code, detectors[0], outcome)


def start(name, build=m.FULL):
    session = Session(name, build)
    session.note(f"test {name}")
    return session


# tests


def test_zero_syndrome(rng):
    s = start("zero_syndrome")
    code = codes.gross_code()
    priors = prior_table(code, 0.01, 0.01)
    s.program(code, priors, threshold=100, mask=0x00FF)
    s.enable()
    zero = np.zeros((code.mb, code.z), dtype=np.uint8)
    for outcome in (0, 0xFF00, 0x0001, 0):
        s.job(code, zero, outcome)
    random_jobs(s, code, priors, 4, [0.01], rng)
    s.snapshot()

    s.note("a negative prior disables the iteration-zero decision")
    low = priors.copy()
    low[3, 5] = -2
    low[7, 0] = -128
    s.program(code, low, threshold=10)
    for _ in range(3):
        s.job(code, zero)
    s.snapshot()
    return s


def search(code, priors, rng, predicate, p, frames=4000, norm=12, cap=32, logicals=None):
    detectors, errors = error_syndromes(code, p, frames, rng)
    result = decode_batch(code, priors, detectors, norm, cap, logicals)
    hits = np.flatnonzero(predicate(result))
    return detectors, errors, result, hits


def test_trapping_set(rng):
    s = start("trapping_set")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.03)
    detectors, _, result, hits = search(code, priors, rng, lambda r: ~r.converged, 0.05, 400)
    s.program(code, priors, threshold=0)
    s.enable()
    for index in hits[:4]:
        s.job(code, detectors[index])
    s.note("iteration cap 3")
    detectors, _, _, hits = search(code, priors, rng, lambda r: ~r.converged, 0.04, 400, cap=3)
    s.program(code, priors, threshold=0, cap=3)
    for index in hits[:3]:
        s.job(code, detectors[index])
    s.snapshot()
    return s


def threshold_case(name, offset, rng):
    s = start(name)
    code = codes.gross_code()
    priors = prior_table(code, 0.02, 0.02)
    detectors, _, result, hits = search(
        code, priors, rng, lambda r: r.converged & (r.iterations > 0) & (r.confidence > 4) & (r.confidence < 120), 0.02, 200
    )
    picks = hits[:3]
    first = True
    for index in picks:
        threshold = int(result.confidence[index]) + offset
        s.program(code, priors, threshold=threshold)
        if first:
            s.enable()
            first = False
        s.job(code, detectors[index])
    s.snapshot()
    return s


def test_outcome_map(rng):
    s = start("outcome_map")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.03)
    detectors, _, result, hits = search(code, priors, rng, lambda r: r.converged & (r.correction != 0), 0.04, 600)
    single = [1 << ((i + 3) % 16) for i in range(16)]
    multiple = [int(rng.integers(1, 1 << 16)) for _ in range(16)]
    for rows, mask in ((single, 0xFFFF), (multiple, 0xFFFF), (multiple, 0x0F0F)):
        s.program(code, priors, threshold=0, mask=mask, outcome_map=rows)
        s.enable()
        for index in hits[:6]:
            correction = int(result.correction[index])
            clean = 0
            for i in range(16):
                clean |= m.parity16(rows[i] & correction) << i
            s.job(code, detectors[index], clean)
            s.job(code, detectors[index], clean ^ (1 << int(rng.integers(16))))
            s.job(code, detectors[index], int(rng.integers(1 << 16)))
    s.snapshot()
    return s


def test_zero_logicals(rng):
    s = start("zero_logicals")
    code = codes.hgp_code()
    priors = prior_table(code, 0.01, 0.01)
    s.program(code, priors, logicals=0, threshold=20)
    s.enable()
    random_jobs(s, code, priors, 12, [0.005, 0.02], rng)
    s.snapshot()
    return s


def test_code_switch(rng):
    s = start("code_switch")
    bb, hgp = codes.gross_code(), codes.hgp_code()
    bb_priors, hgp_priors = prior_table(bb, 0.01, 0.01), prior_table(hgp, 0.01, 0.005)
    s.program(bb, bb_priors)
    s.enable()
    random_jobs(s, bb, bb_priors, 2, [0.02], rng)
    s.note("commit while the last bb144 jobs decode")
    s.program(hgp, hgp_priors, threshold=10)
    random_jobs(s, hgp, hgp_priors, 3, [0.01], rng)

    s.note("commit in the middle of a job: it keeps its bank")
    s.program(bb, bb_priors, threshold=12, commit=False)
    detectors, _ = error_syndromes(hgp, 0.01, 1, rng)
    raw = m.raw_beats(detectors[0], hgp.bpr)
    tag = s.next_tag()
    for k in range(3):
        s.beat(m.pack_lanes(raw[k]), tag, 0, False)
    s.write(m.REG_CMD, m.CMD_COMMIT)
    s.write(m.REG_THRESHOLD, 5)
    s.write(m.REG_CMD, m.CMD_COMMIT)
    # the commit check takes a few cycles before the bank switches
    for _ in range(6):
        s.read(m.REG_ID)
    s.read(m.REG_STATUS, 0x7)
    for k in range(3, hgp.mb):
        last = k == hgp.mb - 1
        s.beat(m.pack_lanes(raw[k]), tag, 0, last, 0x5A5A if last else 0)
    s.settle()
    random_jobs(s, bb, bb_priors, 3, [0.01], rng)
    s.read(m.REG_STATUS, 0x7)
    s.read(m.REG_THRESHOLD)
    s.snapshot()
    return s


def framing_session(s, code, priors, rng, rounds_label):
    mb, bpr = code.mb, code.bpr

    def rnd(k):
        return (k // bpr) % 8

    def good(outcome=0):
        detectors, _ = error_syndromes(code, 0.01, 1, rng)
        s.job(code, detectors[0], outcome)

    def partial(count, tag=None, last_at=None, outcome=0x1234):
        tag = s.next_tag() if tag is None else tag
        for k in range(count):
            last = last_at == k
            s.beat(int(rng.integers(1 << 63)), tag, rnd(k), last, outcome if last else 0)
        return tag

    s.note(f"{rounds_label}: lost last beat")
    for count in sorted({1, mb // 2, mb - 1}):
        good()
        partial(count)
    good()

    s.note(f"{rounds_label}: early last beat")
    for position in sorted({0, mb // 2, mb - 2}):
        partial(position + 1, last_at=position, outcome=int(rng.integers(1 << 16)))
        good()

    s.note(f"{rounds_label}: missing last flag")
    tag = partial(mb)
    s.beat(5, tag, 0, False)
    s.beat(6, tag, rnd(1), True)
    good()
    partial(mb)
    good()

    s.note(f"{rounds_label}: wrong round index")
    for position in sorted({1, mb // 2, mb - 1}):
        tag = partial(position)
        wrong = (rnd(position) + 3) % 8 or 1
        s.beat(7, tag, wrong, False)
        for k in range(position + 1, mb):
            s.beat(8, tag, rnd(k), k == mb - 1)
        good()
    tag = partial(2)
    s.beat(7, tag, 5, True)
    good()

    s.note(f"{rounds_label}: tag change")
    for position in sorted({1, mb - 1}):
        tag = partial(position)
        other = (tag + 40) & 0xFF
        s.beat(9, other, rnd(position) or 1, False)
        s.beat(9, other, 0, False)
        good()

    s.note(f"{rounds_label}: idle and discard")
    s.beat(3, s.tag, 2, False)
    s.beat(3, s.tag, 3, True)
    s.beat(3, s.tag, 1, True)
    good()
    tag = partial(mb)
    s.beat(4, tag, 0, False)
    s.beat(4, tag, 0, True)
    good()

    s.note(f"{rounds_label}: flush")
    partial(max(1, mb // 2))
    s.write(m.REG_CMD, m.CMD_FLUSH)
    good()
    tag = partial(mb)
    s.write(m.REG_CMD, m.CMD_FLUSH)
    good()
    s.write(m.REG_CMD, m.CMD_FLUSH)
    good()

    s.note(f"{rounds_label}: tag gap")
    s.tag = (s.tag + 7) & 0xFF
    good()
    good()
    s.tag = (s.tag - 3) & 0xFF
    good()


def test_framing(rng):
    s = start("framing")
    one = codes.gross_code()
    eight = codes.random_code("r8", 8, 16, 16, 6, seed=31, rounds=8)
    s.write(m.REG_IRQ_ENABLE, 0x1F)
    s.program(one, prior_table(one, 0.01, 0.01))
    s.enable()
    framing_session(s, one, prior_table(one, 0.01, 0.01), rng, "one round")
    s.snapshot()
    s.read(m.REG_IRQ_STATUS)
    s.write(m.REG_IRQ_STATUS, 0x1F)
    s.read(m.REG_IRQ_STATUS)
    priors = rng.integers(6, 17, size=(eight.nb, eight.z))
    s.program(eight, priors)
    framing_session(s, eight, priors, rng, "eight rounds")
    s.snapshot()
    s.read(m.REG_IRQ_STATUS)
    return s


def test_commit_errors(rng):
    s = start("commit_errors")
    code = codes.gross_code()
    priors = prior_table(code, 0.01, 0.01)
    s.program(code, priors)
    s.enable()
    random_jobs(s, code, priors, 2, [0.01], rng)
    geometry = code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20
    decode = 12 | 32 << 8 | len(code.logicals) << 16

    def geo(mb=code.mb, nb=code.nb, z=code.z, rounds=code.rounds, bpr=code.bpr):
        return mb | nb << 4 | z << 9 | rounds << 16 | bpr << 20

    row0 = m.REG_SLOT_BASE
    col0, shift0 = code.rows[0][0]
    cases = [
        ("mb zero", m.REG_GEOMETRY, geo(mb=0, rounds=1, bpr=0), geometry),
        ("mb nine", m.REG_GEOMETRY, geo(mb=9, bpr=9), geometry),
        ("nb zero", m.REG_GEOMETRY, geo(nb=0), geometry),
        ("nb 25", m.REG_GEOMETRY, geo(nb=25), geometry),
        ("z one", m.REG_GEOMETRY, geo(z=1), geometry),
        ("z 65", m.REG_GEOMETRY, geo(z=65), geometry),
        ("rounds times bpr", m.REG_GEOMETRY, geo(rounds=2, bpr=2), geometry),
        ("rounds zero", m.REG_GEOMETRY, geo(rounds=0), geometry),
        ("slot column", row0, shift0 | 20 << 8 | 1 << 16, shift0 | col0 << 8 | 1 << 16),
        ("slot duplicate", row0, shift0 | code.rows[0][1][0] << 8 | 1 << 16, shift0 | col0 << 8 | 1 << 16),
        ("shift", row0, 12 | col0 << 8 | 1 << 16, shift0 | col0 << 8 | 1 << 16),
        ("iteration cap zero", m.REG_DECODE, 12 | 0 << 8 | 12 << 16, decode),
        ("iteration cap 33", m.REG_DECODE, 12 | 33 << 8 | 12 << 16, decode),
        ("norm zero", m.REG_DECODE, 0 | 32 << 8 | 12 << 16, decode),
        ("norm 17", m.REG_DECODE, 17 | 32 << 8 | 12 << 16, decode),
        ("logicals 17", m.REG_DECODE, 12 | 32 << 8 | 17 << 16, decode),
        ("cap and norm", m.REG_DECODE, 0 | 0 << 8 | 12 << 16, decode),
    ]
    for label, addr, bad, restore in cases:
        s.note(label)
        s.write(addr, bad)
        s.commit()
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_STATUS, 0x7)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
        s.write(addr, restore)

    s.note("column weight seven")
    weight_rows = []
    for r in range(code.mb):
        weight_rows.append([(0, r)] + [slot for slot in code.rows[r] if slot[0] != 0][:5])
    weight_rows.append([(0, 6)])
    wide = codes.QcCode("weight7", code.z, code.nb, weight_rows + [[(0, 7), (1, 0)]])
    s.write(m.REG_GEOMETRY, geo(mb=8, rounds=1, bpr=8))
    s.program_slots(wide.rows)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_STATUS, 0x7)
    s.write(m.REG_GEOMETRY, geometry)
    s.program_slots(code.rows)

    s.note("the active bank is unchanged")
    random_jobs(s, code, priors, 3, [0.01], rng)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_IRQ_STATUS, 0x3)
    random_jobs(s, code, priors, 2, [0.01], rng)
    s.snapshot()
    return s


def test_regs(rng):
    s = start("regs")
    b = s.block
    s.note("reset values")
    for addr in (m.REG_ID, m.REG_CTRL, m.REG_CMD, m.REG_IRQ_STATUS, m.REG_IRQ_ENABLE, m.REG_COMMIT_ERROR):
        s.read(addr)
    s.read(m.REG_STATUS, 0xF)
    for index in range(len(m.STAT_NAMES)):
        s.read(m.REG_STAT_BASE + 4 * index)
    for index in range(m.HIST_BINS):
        s.read(m.REG_HIST_BASE + 4 * index)
    for addr in (m.REG_GEOMETRY, m.REG_DECODE, m.REG_THRESHOLD, m.REG_DEADLINE):
        s.read(addr)
    for i in range(m.OUTCOME_W):
        s.read(m.REG_OUTCOME_MAP + 4 * i)
    for r in range(b.build.mb_max):
        for j in range(16):
            s.read(m.REG_SLOT_BASE + (r * 16 + j) * 4)

    s.note("read and write")
    s.write(m.REG_CTRL, 0)
    s.read(m.REG_CTRL, 0x1)
    s.write(m.REG_IRQ_ENABLE, 0x15)
    s.read(m.REG_IRQ_ENABLE, 0x1F)
    for _ in range(4):
        s.write(m.REG_GEOMETRY, int(rng.integers(1 << 24)) & 0x00FFFFFF)
        s.read(m.REG_GEOMETRY, 0x00FFFFFF)
        s.write(m.REG_DECODE, int(rng.integers(1 << 21)) & 0x1F3F1F)
        s.read(m.REG_DECODE, 0x1F3F1F)
        s.write(m.REG_THRESHOLD, int(rng.integers(1 << 32)) & 0xFFFF007F)
        s.read(m.REG_THRESHOLD, 0xFFFF007F)
        s.write(m.REG_DEADLINE, int(rng.integers(1 << 12)))
        s.read(m.REG_DEADLINE, 0xFFF)
    for i in range(m.OUTCOME_W):
        s.write(m.REG_OUTCOME_MAP + 4 * i, int(rng.integers(1 << 16)))
    for i in range(m.OUTCOME_W):
        s.read(m.REG_OUTCOME_MAP + 4 * i, 0xFFFF)
    for r in range(b.build.mb_max):
        for j in range(16):
            addr = m.REG_SLOT_BASE + (r * 16 + j) * 4
            s.write(addr, int(rng.integers(1 << 17)) & 0x11F3F)
    for r in range(b.build.mb_max):
        for j in range(16):
            s.read(m.REG_SLOT_BASE + (r * 16 + j) * 4, 0x11F3F)

    s.note("tables")
    cells = [(int(rng.integers(24)), int(rng.integers(16))) for _ in range(24)]
    for col, word in cells:
        s.write(m.REG_LLR_BASE + col * 64 + 4 * word, int(rng.integers(1 << 32)))
    for col, word in cells:
        s.read(m.REG_LLR_BASE + col * 64 + 4 * word)
    cells = [(int(rng.integers(24)), int(rng.integers(16)), int(rng.integers(2))) for _ in range(24)]
    for col, logical, half in cells:
        s.write(m.REG_SUPPORT_BASE + col * 128 + logical * 8 + 4 * half, int(rng.integers(1 << 32)))
    for col, logical, half in cells:
        s.read(m.REG_SUPPORT_BASE + col * 128 + logical * 8 + 4 * half)

    s.note("read-only and unmapped")
    read_only = [m.REG_ID, m.REG_STATUS, m.REG_COMMIT_ERROR, m.REG_STAT_BASE, m.REG_STAT_BASE + 20, m.REG_HIST_BASE, 0x07C]
    for addr in read_only + [0x01C, 0x038, 0x03C, 0x080, 0x0A4, 0x0BC, 0x110, 0x13C]:
        assert s.write(addr, 0xFFFFFFFF) == 1
    s.read(m.REG_ID)
    s.read(m.REG_COMMIT_ERROR)
    unmapped = [0x01C, 0x038, 0x03C, 0x080, 0x0A4, 0x0BC, 0x110, 0x13C, 0x480, 0xFFC,
                m.REG_LLR_BASE + 64 * b.build.nb_max, 0x1FFC, m.REG_SUPPORT_BASE + 128 * b.build.nb_max, 0x3FFC]
    for addr in unmapped:
        s.read(addr)

    s.note("misaligned: refused, the data is not specified")
    misaligned = [0x001, 0x006, 0x00F, 0x012, 0x043, 0x101, 0x142, 0x203, 0x1001, 0x2002]
    for addr in misaligned:
        s.read(addr, 0)
        assert s.write(addr, 0xFFFFFFFF) == 1
    s.read(m.REG_IRQ_STATUS)
    s.read(m.REG_OUTCOME_MAP)
    s.read(m.REG_SLOT_BASE)

    s.note("write one to clear")
    code = codes.gross_code()
    s.program(code, prior_table(code, 0.01, 0.01))
    s.read(m.REG_STATUS, 0x7)
    s.read(m.REG_IRQ_STATUS)
    s.write(m.REG_IRQ_STATUS, 0x2)
    s.read(m.REG_IRQ_STATUS)
    s.write(m.REG_IRQ_STATUS, 0x1)
    s.read(m.REG_IRQ_STATUS)
    s.read(m.REG_GEOMETRY)
    s.read(m.REG_LLR_BASE + 5 * 64 + 4)
    return s


def random_test(name, code_list, rng, count):
    s = start(name)
    first = True
    for code, rates, jitter in code_list:
        priors = prior_table(code, rates[1], rates[1] / 2, jitter=jitter, rng=rng)
        s.program(code, priors, threshold=int(rng.integers(8, 24)), mask=0x0FFF, norm=int(rng.choice([10, 12, 13])))
        if first:
            s.enable()
            first = False
        random_jobs(s, code, priors, count, rates, rng, outcome_bits=0x0F0F)
        s.snapshot()
    return s


def test_converge(rng):
    s = start("converge_1_to_6")
    code = codes.hgp_code()
    priors = prior_table(code, 0.02, 0.02)

    # a few negative priors, so that the initial hard decision can already
    # match the syndrome, because with non-negative priors a job needs a flip
    # and cannot converge before iteration 2
    negative = np.zeros(code.n, dtype=np.uint8)
    negative[rng.choice(code.n // 2, size=4, replace=False)] = 1
    priors = np.where(negative.reshape(code.nb, code.z) == 1, -5, priors)
    frames = 3000
    errors = codes.sample_errors(code, 0.02, 0.02, frames, rng)
    errors[: frames // 4] = 0
    detectors = code.syndrome(errors ^ negative).reshape(frames, code.mb, code.z).astype(np.uint8)
    result = decode_batch(code, priors, detectors)
    s.program(code, priors, threshold=0)
    s.enable()
    for k in range(1, 7):
        hits = np.flatnonzero(result.converged & (result.iterations == k))
        assert len(hits) >= 2, f"no job converges at iteration {k}"
        s.note(f"converges at iteration {k}")
        for index in hits[:3]:
            s.job(code, detectors[index])
    s.snapshot()
    return s


def test_self_hazard(rng):
    one = codes.random_code("mb1", 1, 8, 16, 6, seed=41)
    two = codes.random_code("mb2", 2, 10, 16, 6, seed=42)
    three = codes.random_code("mb3", 3, 8, 8, 5, seed=43, rounds=3)
    plan = [(c, [0.02, 0.05], 4) for c in (one, two, three)]
    for code, _, _ in plan:
        code.kinds[:] = codes.DATA
    return random_test("self_hazard", plan, rng, 16)


def test_small(rng):
    s = start("small_code", m.SMALL)
    s.note("small build")
    first = True
    for code in codes.small_codes():
        code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
        priors = rng.integers(-2, 16, size=(code.nb, code.z))
        s.program(code, priors, threshold=int(rng.integers(0, 12)), norm=int(rng.integers(8, 17)), cap=int(rng.integers(1, 9)))
        if first:
            s.enable()
            first = False
        for _ in range(20):
            detectors = (rng.random((code.mb, code.z)) < 0.2).astype(np.uint8)
            s.job(code, detectors, int(rng.integers(1 << 16)))
        s.snapshot()
    return s


def test_full_size(rng):
    s = start("full_size")
    first = True
    for code in (codes.full_size_code(), codes.full_size_code(rounds=8)):
        code.check_limits()
        priors = rng.integers(8, 17, size=(code.nb, code.z))
        s.program(code, priors, threshold=8)
        if first:
            s.enable()
            first = False
        for p in (0.002, 0.004, 0.008, 0.02):
            detectors, _ = error_syndromes(code, p, 1, rng)
            s.job(code, detectors[0], int(rng.integers(1 << 16)))
        s.snapshot()
    return s


def test_cap_sweep(rng):
    """With non-negative priors no job converges inside iteration 1, so every job
    decided converged at a cap of 1 was found by the check-only sweep."""
    s = start("cap_sweep")
    code = codes.gross_code()
    priors = prior_table(code, 0.01, 0.01)
    first = True
    for cap in (1, 2):
        detectors, _, result, hits = search(
            code, priors, rng, lambda r: r.converged & (r.iterations == cap), 0.01, 400, cap=cap)
        misses = np.flatnonzero(~result.converged)
        s.program(code, priors, threshold=0, cap=cap)
        if first:
            s.enable()
            first = False
        for index in list(hits[:4]) + list(misses[:2]):
            s.job(code, detectors[index])
        s.snapshot()
    return s


def test_timing_jobs(rng):
    """Jobs replayed by the timing tests at chosen deadlines and cycles: the same windows under two
    banks that decide them differently, zero logicals so that no confidence pass follows convergence."""
    s = start("timing_jobs", m.SMALL)
    code = codes.small_codes()[2]
    code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
    priors = rng.integers(4, 13, size=(code.nb, code.z))
    frames = 6000
    detectors = (rng.random((frames, code.mb, code.z)) < 0.15).astype(np.uint8)
    result = decode_batch(code, priors, detectors, norm=12, cap=8, logicals=0)
    zero = np.zeros((code.mb, code.z), dtype=np.uint8)
    picks = [zero]
    counts = sorted({int(k) for k in result.iterations[result.converged] if k > 0})
    assert len(counts) >= 4, "too few iteration counts among the converging jobs"
    for k in counts[:4]:
        hits = np.flatnonzero(result.converged & (result.iterations == k))
        picks += [detectors[index] for index in hits[:2]]
    misses = np.flatnonzero(~result.converged)
    assert len(misses) >= 2, "every job converges"
    picks += [detectors[index] for index in misses[:2]]
    outcomes = [int(rng.integers(1, 1 << 16)) for _ in picks]

    s.note("bank A: cap 8, threshold 0, no mask")
    s.program(code, priors, norm=12, cap=8, logicals=0, threshold=0, mask=0)
    s.enable()
    for tag, (window, outcome) in enumerate(zip(picks, outcomes)):
        s.job(code, window, outcome, tag=tag)
    s.note("bank B: cap 2, every outcome bit checked")
    s.program(code, priors, norm=10, cap=2, logicals=0, threshold=0, mask=0xFFFF)
    for tag, (window, outcome) in enumerate(zip(picks, outcomes)):
        s.job(code, window, outcome, tag=tag)
    s.drain()
    return s


# sliding-window mode


def window_time(code, cap):
    depth = m.decoder.PIPE_DEPTH
    return 16 + 2 * code.nb + (cap + 1) * max(code.mb, depth) + code.mb + 4 * depth


def sliding_words(code, commit_rounds):
    return (1, commit_rounds, codes.commit_mask(code, commit_rounds))


def attempt_errors(code, commit_rounds, windows, p, frames, rng):
    """Detectors and logical flips of whole attempts, measurement errors at half the data rate."""
    whole = codes.attempt_code(code, commit_rounds, windows)
    errors = codes.sample_errors(whole, p, p / 2, frames, rng)
    detectors = whole.syndrome(errors).reshape(frames, whole.mb, whole.z).astype(np.uint8)
    flips = whole.logical_flips(errors) @ (1 << np.arange(len(whole.logicals)))
    return detectors, flips.astype(np.int64)


def decode_attempts(code, priors, detectors, commit_rounds, mask, norm=12, cap=32, logicals=None):
    supports = code.logicals if logicals is None else code.logicals[:logicals]
    return m.decoder.decode_attempt(code.rows, code.nb, code.z, priors, detectors, supports, norm, cap, code.bpr,
                                    commit_rounds, mask)


def space_time_bpr1():
    return codes.random_space_time("st", 8, 1, 32, 2, seed=51)


def space_time_small():
    code = codes.random_space_time("st_small", 3, 1, 4, 1, seed=52, logicals=3)
    code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
    return code


def test_sliding_basic(rng):
    s = start("sliding_basic")
    plans = [
        (space_time_bpr1(), [(1, (0, 1, 2, 12)), (7, (0, 1, 2))]),
        (codes.toric_window(4, 4, 6), [(1, (0, 1, 2, 12)), (3, (0, 1, 2))]),
    ]
    first = True
    for code, settings in plans:
        code.check_limits()
        priors = prior_table(code, 0.01, 0.005)
        for commit_rounds, chains in settings:
            s.note(f"{code.name}: BPR {code.bpr}, C {commit_rounds}, k = {', '.join(map(str, chains))}")
            s.program(code, priors, norm=14, threshold=int(rng.integers(4, 12)), mask=0x00FF,
                      sliding=sliding_words(code, commit_rounds))
            if first:
                s.enable()
                first = False
            for k in chains:
                for p in (0.004, 0.015):
                    detectors, flips = attempt_errors(code, commit_rounds, k + 1, p, 1, rng)
                    s.job(code, detectors[0], int(flips[0]))
            s.snapshot_windows()

    s.note("windows paced at T(b): no overrun")
    code = codes.toric_window(4, 4, 6)
    priors = prior_table(code, 0.01, 0.005)
    s.program(code, priors, norm=14, threshold=6, mask=0x00FF, sliding=sliding_words(code, 3))
    s.drain()
    s.write(m.REG_CMD, m.CMD_CLEAR)
    s.write(m.REG_IRQ_STATUS, 1 << m.IRQ_OVERRUN)
    for k in (1, 2, 2):
        detectors, flips = attempt_errors(code, 3, k + 1, 0.015, 1, rng)
        s.drain()
        s.job(code, detectors[0], int(flips[0]), pace=window_time(code, 32), commit_rounds=3)
    s.snapshot_windows(paced=True)
    s.read_irq(paced=True)
    return s


def test_sliding_w1(rng):
    """A measurement error in the last committed round of a middle window is taken out by
    the carry, so the next window sees nothing of it and the attempt is clean."""
    s = start("sliding_w1")
    first = True
    for code, settings in ((codes.toric_window(4, 4, 6), (1, 2, 3)), (space_time_bpr1(), (1, 4, 7))):
        priors = prior_table(code, 0.01, 0.005)
        for commit_rounds in settings:
            k = 3
            mask = codes.commit_mask(code, commit_rounds)
            whole = codes.attempt_code(code, commit_rounds, k + 1)
            meas_first = whole.nb - whole.rounds * code.bpr

            # the second attempt of each case adds a data error of the final window, on a column of two checks
            data = meas_first // whole.rounds
            weights = whole.parity().sum(axis=0).reshape(whole.nb, code.z)[:, 0]
            data_column = max(range((whole.rounds - 3) * data, (whole.rounds - 2) * data), key=lambda c: weights[c])
            s.note(f"{code.name}: C {commit_rounds}, measurement error in round {commit_rounds} j - 1 of window j")
            s.program(code, priors, norm=14, threshold=4, mask=0xFFFF, sliding=(1, commit_rounds, mask))
            if first:
                s.enable()
                first = False
            sent = 0
            for j in range(k):
                last_committed = j * commit_rounds + commit_rounds - 1
                for row in range(code.bpr):
                    for lane in rng.permutation(code.z):
                        errors = np.zeros((2, whole.n), dtype=np.uint8)
                        errors[:, (meas_first + last_committed * code.bpr + row) * code.z + lane] = 1
                        errors[1, data_column * code.z + int(rng.integers(code.z))] = 1
                        detectors = whole.syndrome(errors).reshape(2, whole.mb, whole.z).astype(np.uint8)
                        flips = whole.logical_flips(errors) @ (1 << np.arange(len(whole.logicals)))
                        result = decode_attempts(code, priors, detectors, commit_rounds, mask, norm=14)
                        exact = np.array_equal(result.correction, flips)
                        if code.name.startswith("toric"):
                            assert exact and result.converged.all(), "toric window misses a committed measurement error"
                        # a window that sees only the first detector of an error, at its last round, may stay
                        # unconverged, so only the committing window of the lone measurement error and the
                        # final window must converge
                        if not (exact and result.windows[j].converged[0] and result.windows[-1].converged.all()):
                            continue
                        for index in range(2):
                            s.job(code, detectors[index], int(flips[index]))
                        sent += 1
                        break
            assert sent >= k
            s.snapshot_windows()
    return s


def test_sliding_zero(rng):
    s = start("sliding_zero", m.SMALL)
    code = space_time_small()
    priors = rng.integers(3, 12, size=(code.nb, code.z))
    first = True
    for cap in (1, 4):
        for commit_rounds in (1, 2):
            k = 3
            mask = codes.commit_mask(code, commit_rounds)
            rows = code.mb + k * commit_rounds * code.bpr
            frames = 3000
            detectors = (rng.random((frames, rows, code.z)) < 0.15).astype(np.uint8)
            detectors[: frames // 4, : code.mb] = 0
            detectors[frames // 4 : frames // 4 + 8] = 0
            result = decode_attempts(code, priors, detectors, commit_rounds, mask, cap=cap)
            windows = result.windows
            middle = windows[:-1]
            nonzero = detectors.reshape(frames, -1).any(axis=1)
            picks = [
                ("every window at iteration zero", ~nonzero),
                ("iteration-zero middle window", (middle[0].iterations == 0) & middle[0].converged & nonzero),
                ("middle window converging before the cap",
                 np.any([w.converged & (w.iterations > 0) & (w.iterations < cap) for w in middle], axis=0)),
                ("middle window converging at the cap", np.any([w.converged & (w.iterations == cap) for w in middle], axis=0)),
                ("middle window not converged", np.any([~w.converged for w in middle], axis=0)),
                ("final window at iteration zero after decoded windows",
                 (windows[-1].iterations == 0) & windows[-1].converged & (middle[0].iterations > 0)),
            ]
            s.note(f"cap {cap}, C {commit_rounds}")
            s.program(code, priors, cap=cap, threshold=int(rng.integers(0, 6)), sliding=(1, commit_rounds, mask))
            if first:
                s.enable()
                first = False
            for label, hits in picks:
                found = np.flatnonzero(hits)
                if cap == 1 and label == "middle window converging before the cap":
                    assert len(found) == 0
                    continue
                assert len(found) >= 2, f"cap {cap}, C {commit_rounds}: no attempt with {label}"
                s.note(label)
                for index in found[:2]:
                    s.job(code, detectors[index], int(rng.integers(1 << 16)))
            s.snapshot_windows()
    return s


def sliding_small_session(name, rng):
    s = start(name, m.SMALL)
    code = space_time_small()
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    return s, code, priors


def small_attempt(code, commit_rounds, k, rng, p=0.05):
    detectors, _ = attempt_errors(code, commit_rounds, k + 1, p, 1, rng)
    return detectors[0]


def test_sliding_errors(rng):
    s, code, priors = sliding_small_session("sliding_errors", rng)
    s.write(m.REG_IRQ_ENABLE, m.IRQ_BITS)
    commit_rounds = 2
    s.program(code, priors, cap=4, threshold=3, sliding=sliding_words(code, commit_rounds))
    s.enable()

    def good(k=None):
        k = int(rng.integers(0, 3)) if k is None else k
        s.job(code, small_attempt(code, commit_rounds, k, rng), int(rng.integers(1 << 16)))

    def beats(tag, detectors, first, count, change=None):
        """Beats first .. first + count - 1 of an attempt; change maps a beat to (index, tag, last)."""
        raw = m.raw_beats(detectors, code.bpr)
        for k in range(first, first + count):
            index, beat_tag, last = m.round_index(k // code.bpr), tag, k == len(raw) - 1
            if change and k in change:
                index, beat_tag, last = change[k]
            s.beat(m.pack_lanes(raw[k]), beat_tag, index, last, 0x1234 if last else 0)

    # window 0 is beats 0 to 2, the middle window beats 3 and 4, the final window beats 5 and 6
    positions = {"window 0": 1, "middle window": 3, "final window": 5}
    for where, position in positions.items():
        index = m.round_index(position)

        s.note(f"early TLAST in the {where}")
        detectors = small_attempt(code, commit_rounds, 2, rng)
        beats(s.next_tag(), detectors, 0, position + 1, {position: (index, s.tag - 1, True)})
        good()

        s.note(f"wrong round index in the {where}")
        tag = s.next_tag()
        beats(tag, detectors, 0, len(detectors), {position: ((index + 3) % 8 or 2, tag, False)})
        good()

        s.note(f"wrong tag in the {where}")
        tag = s.next_tag()
        beats(tag, detectors, 0, len(detectors), {position: (index, (tag + 9) & 0xFF, False)})
        good()

        s.note(f"round index 0 with a new tag in the {where}")
        tag = s.next_tag()
        beats(tag, detectors, 0, position)
        good()

        s.note(f"flush in the {where}")
        tag = s.next_tag()
        beats(tag, detectors, 0, position + 1)
        # a beat that ends a window waits for the decoder, which the model does not time
        s.drain()
        s.pause(FLUSH_PAUSE)
        s.write(m.REG_CMD, m.CMD_FLUSH)
        beats(tag, detectors, position + 1, len(detectors) - position - 1)
        good()

    s.note("TLAST on the first beat of an attempt")
    detectors = small_attempt(code, commit_rounds, 1, rng)
    beats(s.next_tag(), detectors, 0, 1, {0: (0, s.tag - 1, True)})
    good(1)
    s.snapshot_windows()
    s.read_irq()

    s.note("sliding enable clear: a window end without TLAST is rule e")
    s.program(code, priors, cap=4, threshold=3, sliding=(0, commit_rounds, codes.commit_mask(code, commit_rounds)))
    detectors = small_attempt(code, commit_rounds, 2, rng)
    tag = s.next_tag()
    beats(tag, detectors, 0, len(detectors))
    s.job(code, small_attempt(code, commit_rounds, 0, rng), 0x0F0F)
    s.snapshot_windows()

    s.note("CTRL.enable cleared in the middle window")
    s.program(code, priors, cap=4, threshold=3, sliding=sliding_words(code, commit_rounds))
    detectors = small_attempt(code, commit_rounds, 2, rng)
    tag = s.next_tag()
    beats(tag, detectors, 0, 4)
    s.write(m.REG_CTRL, 0)
    beats(tag, detectors, 4, len(detectors) - 4)
    s.read(m.REG_CTRL)
    s.enable()
    good()

    s.note("commit with an attempt in flight: the attempt keeps C 2, the next attempts take C 1")
    s.program(code, priors, cap=3, threshold=5, sliding=sliding_words(code, 1), commit=False)
    detectors = small_attempt(code, commit_rounds, 2, rng)
    tag = s.next_tag()
    beats(tag, detectors, 0, 4)
    s.write(m.REG_CMD, m.CMD_COMMIT)
    s.write(m.REG_THRESHOLD, 7)
    s.write(m.REG_CMD, m.CMD_COMMIT)
    for _ in range(m.SMALL.mb_max + 4):
        s.read(m.REG_ID)
    s.read(m.REG_STATUS, 0x7)
    beats(tag, detectors, 4, len(detectors) - 4)
    s.settle()
    for k in (0, 1, 3):
        s.job(code, small_attempt(code, 1, k, rng), int(rng.integers(1 << 16)))
    s.read(m.REG_SLIDING)
    s.read(m.REG_THRESHOLD)
    s.snapshot_windows()
    s.read_irq()
    return s


def test_sliding_commit(rng):
    s = start("sliding_commit")
    code = codes.toric_window(4, 4, 6)
    priors = prior_table(code, 0.01, 0.005)
    commit_rounds = 2
    mask = codes.commit_mask(code, commit_rounds)
    s.program(code, priors, norm=14, threshold=6, sliding=(1, commit_rounds, mask))
    s.enable()

    def attempts():
        for k in (0, 2):
            detectors, flips = attempt_errors(code, commit_rounds, k + 1, 0.01, 1, rng)
            s.job(code, detectors[0], int(flips[0]))

    attempts()
    geometry = code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20
    decode = 14 | 32 << 8 | len(code.logicals) << 16
    word = 1 | commit_rounds << 4
    committed = [col for col in range(code.nb) if (mask >> col) & 1]
    missing = [committed[0], committed[-1], int(rng.choice(committed))]
    cases = [
        ("one round of eight block-rows", [(m.REG_GEOMETRY, geometry & ~(0xFF << 16) | 1 << 16 | 8 << 20)]),
        ("C 0", [(m.REG_SLIDING, 1)]),
        ("C equal to W", [(m.REG_SLIDING, 1 | 4 << 4)]),
        ("C above W", [(m.REG_SLIDING, 1 | 15 << 4)]),
        ("C 1, a column of block-row 1 missing", [(m.REG_SLIDING, 1 | 1 << 4),
                                                  (m.REG_COMMIT_MASK, mask & ~(1 << code.rows[1][0][0]))]),
        ("C 0 and cap 0", [(m.REG_SLIDING, 1), (m.REG_DECODE, decode & ~(0x3F << 8))]),
        ("three rounds of two block-rows, C 2", [(m.REG_GEOMETRY, geometry & ~(0xF << 16) | 3 << 16)]),
    ]
    cases += [(f"committed column {col} missing", [(m.REG_COMMIT_MASK, mask & ~(1 << col))]) for col in missing]
    restore = {m.REG_GEOMETRY: geometry, m.REG_SLIDING: word, m.REG_COMMIT_MASK: mask, m.REG_DECODE: decode}
    for label, writes in cases:
        s.note(f"refused: {label}")
        for addr, value in writes:
            s.write(addr, value)
        s.commit()
        assert s.block.commit_error
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_STATUS, 0x7)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
        for addr, _ in writes:
            s.write(addr, restore[addr])
    attempts()

    s.note("register fields")
    s.write(m.REG_SLIDING, 0xFFFFFFFF)
    s.read(m.REG_SLIDING)
    s.write(m.REG_COMMIT_MASK, 0xFFFFFFFF)
    s.read(m.REG_COMMIT_MASK)

    s.note("accepted with the enable clear: C 0, C above W, an empty mask")
    for sliding in ((0, 0, mask), (0, 15, 0), (0, 4, mask & 0x5555)):
        s.program(code, priors, norm=14, threshold=6, sliding=sliding)
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
        detectors, flips = attempt_errors(code, commit_rounds, 1, 0.01, 2, rng)
        for index in range(2):
            s.job(code, detectors[index], int(flips[index]))

    s.note("mask bits at and above NB are ignored")
    short = codes.toric_window(2, 4, 6)
    short_priors = prior_table(short, 0.01, 0.005)
    s.program(short, short_priors, norm=14, threshold=6, sliding=(1, 1, codes.commit_mask(short, 1) | 0xFFF000))
    s.read(m.REG_COMMIT_ERROR)
    for k in (1, 3):
        detectors, flips = attempt_errors(short, 1, k + 1, 0.01, 1, rng)
        s.job(short, detectors[0], int(flips[0]))
    s.snapshot_windows()
    return s


def test_commit_rows(rng):
    """Rules 2 to 5 look at block-rows below MB only."""
    s = start("commit_rows", m.SMALL)
    code = codes.small_codes()[0]
    code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
    priors = rng.integers(1, 12, size=(code.nb, code.z))
    s.program(code, priors, cap=6, threshold=2)
    s.enable()
    col = code.rows[0][0][0]
    unused = next(c for c in range(code.nb) if c not in [c2 for c2, _ in code.rows[0]])
    geometry = code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20

    def jobs():
        for _ in range(3):
            s.job(code, (rng.random((code.mb, code.z)) < 0.3).astype(np.uint8), int(rng.integers(1 << 16)))

    jobs()
    above = [
        ("duplicate block-column", [(col, 0), (col, 1)]),
        ("shift at or above Z", [(col, 3)]),
        ("block-column at or above NB", [(5, 0)]),
        ("all three", [(col, 3), (col, 0), (5, 2)]),
    ]
    for label, row in above:
        s.note(f"block-row {code.mb} (at MB): {label}, accepted")
        s.program_slots(code.rows + [row])
        s.commit()
        assert s.block.commit_error == 0
        s.read(m.REG_COMMIT_ERROR)
        jobs()
        s.settle()

    below = [
        ("duplicate block-column", code.rows[1] + [(code.rows[1][0][0], 1)], 1 << m.CERR_SLOT_DUP),
        ("shift at or above Z", [(code.rows[1][0][0], 3)] + code.rows[1][1:], 1 << m.CERR_SHIFT),
        ("both", [(code.rows[1][0][0], 3), (code.rows[1][0][0], 0)], 1 << m.CERR_SLOT_DUP | 1 << m.CERR_SHIFT),
    ]
    for label, row, expected in below:
        s.note(f"block-row 1 (below MB): {label}, refused")
        s.program_slots([code.rows[0], row, [(col, 0), (col, 1)]])
        s.commit()
        assert s.block.commit_error == expected
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
    s.program_slots(code.rows + [[]])
    jobs()
    s.settle()

    s.note("MB 1: block-rows 1 and 2 hold duplicates and large shifts")
    one = codes.QcCode("mb1", code.z, code.nb, [code.rows[0]])
    one.kinds = code.kinds
    one.logicals = code.logicals
    s.write(m.REG_GEOMETRY, geometry & ~0xF & ~(0xFF << 16) | 1 | 1 << 16 | 1 << 20)
    s.program_slots([code.rows[0], [(unused, 3), (unused, 2)], [(col, 3), (col, 1), (unused, 0)]])
    s.commit()
    assert s.block.commit_error == 0
    s.read(m.REG_COMMIT_ERROR)
    for _ in range(3):
        s.job(one, (rng.random((1, code.z)) < 0.4).astype(np.uint8), int(rng.integers(1 << 16)))
    s.snapshot()
    return s


def test_sliding_wrap(rng):
    s, code, priors = sliding_small_session("sliding_wrap", rng)
    first = True
    for commit_rounds, k in ((1, 14), (2, 7)):
        s.note(f"C {commit_rounds}, {code.rounds + k * commit_rounds} rounds: indices 0, 1 .. 7, 1 .. 7, 1 ..")
        s.program(code, priors, cap=4, threshold=2, sliding=sliding_words(code, commit_rounds))
        if first:
            s.enable()
            first = False
        for p in (0.01, 0.05):
            s.job(code, small_attempt(code, commit_rounds, k, rng, p), int(rng.integers(1 << 16)))
        s.snapshot_windows()

    s.note("round 8 with index 0 and the same tag: rule b, the rest is discarded")
    detectors = small_attempt(code, 1, 14, rng)
    raw = m.raw_beats(detectors, code.bpr)
    tag = s.next_tag()
    for n in range(len(raw)):
        index = 0 if n == 8 else m.round_index(n)
        s.beat(m.pack_lanes(raw[n]), tag, index, n == len(raw) - 1, 0x2222 if n == len(raw) - 1 else 0)
    s.job(code, small_attempt(code, 1, 2, rng), 0x1111)

    s.note("round 15 with index 7, as counting modulo 8 would give: rule b")
    tag = s.next_tag()
    for n in range(len(raw)):
        index = 7 if n == 15 else m.round_index(n)
        s.beat(m.pack_lanes(raw[n]), tag, index, n == len(raw) - 1, 0x3333 if n == len(raw) - 1 else 0)
    s.job(code, small_attempt(code, 1, 1, rng), 0x4444)

    s.note("round 8 with index 0 and a new tag: rule a, the beat starts the next attempt")
    tag = s.next_tag()
    for n in range(8):
        s.beat(m.pack_lanes(raw[n]), tag, m.round_index(n), False)
    s.job(code, small_attempt(code, 1, 3, rng), 0x5555)
    s.snapshot_windows()
    s.read_irq()
    return s


def test_sliding_timing(rng):
    """Full-size attempts for the timing tests: BPR 1, W 8, C 6, cap 32, and no window of
    any attempt converges, so each one takes its whole window time."""
    s = start("sliding_timing")
    code = codes.random_code("timing_r8", 8, 24, 64, 12, seed=61, rounds=8)
    code.check_limits()
    commit_rounds = 6
    mask = codes.required_mask(code, commit_rounds)
    priors = rng.integers(8, 17, size=(code.nb, code.z))
    s.note(f"C {commit_rounds}, commit mask {mask:06x}, T(b) {window_time(code, 32)} cycles")
    s.program(code, priors, cap=32, threshold=8, sliding=(1, commit_rounds, mask))
    s.enable()
    for k in (0, 1, 2, 3):
        rows = code.mb + k * commit_rounds
        detectors = (rng.random((8, rows, code.z)) < 0.25).astype(np.uint8)
        result = decode_attempts(code, priors, detectors, commit_rounds, mask)
        stuck = np.all([~w.converged for w in result.windows], axis=0)
        found = np.flatnonzero(stuck)
        assert len(found) >= 2, f"k {k}: too few attempts that never converge"
        s.note(f"k {k}: {k + 1} windows, none converges")
        for index in found[:2]:
            s.job(code, detectors[index], int(rng.integers(1 << 16)))
    s.drain()
    return s


# ordered-statistics post-processor


def osd_settings(**options):
    return {**OSD_DEFAULTS, "enable": 1, "accept": 1, **options}


def osd_search(code, priors, rng, p, frames, k=32, order=4, norm=12, cap=32, logicals=None):
    """Random frames decoded once with OSD; returns the detectors, the decoder result, the OSD
    batch and the per-frame OSD details of every frame that ran."""
    supports = code.logicals if logicals is None else code.logicals[:logicals]
    detectors, _ = error_syndromes(code, p, frames, rng)
    result = m.decoder.decode(code.rows, code.nb, code.z, priors, detectors, supports, norm, cap)
    batch = m.decoder.post_process(code.rows, code.nb, code.z, result, detectors, supports, k, order)
    details = {int(f): m.decoder.osd(code.rows, code.nb, code.z, result.posterior[f], detectors[f], k, order)
               for f in np.flatnonzero(batch.ran)}
    return detectors, result, batch, details


def pick(indices, count):
    indices = list(indices)
    assert len(indices) >= count, f"found {len(indices)} frames of {count}"
    return indices[:count]


def osd_jobs(s, code, detectors, indices, corrections=None, dirty=()):
    """With corrections, each outcome word is the frame's correction, so the identity outcome map leaves
    every corrected bit zero, except for the frames in dirty, which get one bit more."""
    for index in indices:
        outcome = 0 if corrections is None else int(corrections[index]) & 0xFFFF
        if index in dirty:
            outcome ^= 1
        s.job(code, detectors[index], outcome)


def test_osd_solved(rng):
    s = start("osd_solved")
    first = True
    for code, p, cap in ((codes.gross_code(), 0.05, 8), (codes.hgp_code(), 0.03, 8)):
        priors = prior_table(code, 0.03, 0.015)
        detectors, result, batch, _ = osd_search(code, priors, rng, p, 300, cap=cap)
        solved = pick(np.flatnonzero(batch.solved), 6)
        failed = list(np.flatnonzero(batch.ran & ~batch.solved))[:2]
        converged = pick(np.flatnonzero(result.converged), 2)
        s.note(f"{code.name}: cap {cap}, K 32, L 4, solved, failed and converged frames, one solved with a masked bit")
        s.program(code, priors, cap=cap, threshold=8, mask=0x0FFF, osd=osd_settings(threshold=2))
        if first:
            s.enable()
            first = False
        osd_jobs(s, code, detectors, solved + failed + converged, batch.correction, dirty=solved[-1:])
        s.snapshot_osd()
    return s


def test_osd_fail(rng):
    s = start("osd_fail", m.SMALL)
    code = codes.small_codes()[2]
    code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    first = True
    for k in (2, 6):
        detectors, result, batch, _ = osd_search(code, priors, rng, 0.15, 400, k=k, cap=2)
        failed = pick(np.flatnonzero(batch.ran & ~batch.solved), 6)
        solved = pick(np.flatnonzero(batch.solved), 2)
        s.note(f"K {k}: residuals outside the span of the candidates keep the decision of belief propagation")
        s.program(code, priors, cap=2, threshold=0, osd=osd_settings(k=k))
        if first:
            s.enable()
            first = False
        osd_jobs(s, code, detectors, failed + solved, batch.correction)
        s.snapshot_osd()
    return s


def test_osd_dependent(rng):
    s = start("osd_dependent")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, details = osd_search(code, priors, rng, 0.05, 400, k=m.FULL.k_max, cap=6)
    flipped = [f for f, d in details.items() if d.solved and d.winner > 0]
    pairs = [f for f in flipped if details[f].winner > min(4, len(details[f].dependencies))]
    s.note(f"K {m.FULL.k_max}, L 4: dependent candidates, the sweep picks a flipped solution")
    s.program(code, priors, cap=6, threshold=0, osd=osd_settings(k=m.FULL.k_max))
    s.enable()
    osd_jobs(s, code, detectors, pick(flipped, 6) + pairs[:2])
    s.snapshot_osd()
    return s


def test_osd_ties(rng):
    s = start("osd_ties")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    first = True
    for k in (8, 20):
        detectors, result, batch, details = osd_search(code, priors, rng, 0.05, 300, k=k, order=2, cap=4)

        def tied(f):
            keys = np.sort(np.abs(result.posterior[f]).reshape(-1), kind="stable")
            return keys[k - 1] == keys[k]

        frames = [f for f, d in details.items() if tied(f)]
        solved = [f for f in frames if details[f].solved]
        s.note(f"K {k}: the key at list position K - 1 is also held by columns past the list")
        s.program(code, priors, cap=4, threshold=0, osd=osd_settings(k=k, order=2))
        if first:
            s.enable()
            first = False
        osd_jobs(s, code, detectors, pick(solved, 4) + [f for f in frames if f not in solved][:2])
        s.snapshot_osd()
    return s


def test_osd_k(rng):
    s = start("osd_k")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    first = True
    for k in (1, m.FULL.k_max):
        detectors, result, batch, _ = osd_search(code, priors, rng, 0.04, 300, k=k, cap=4)
        s.note(f"K {k}")
        s.program(code, priors, cap=4, threshold=0, osd=osd_settings(k=k))
        if first:
            s.enable()
            first = False
        osd_jobs(s, code, detectors, pick(np.flatnonzero(batch.solved), 3) +
                 list(np.flatnonzero(batch.ran & ~batch.solved))[:2])

    s.note(f"K {m.FULL.k_max} above the 24 active columns of MB 2, NB 3, Z 8")
    tiny = codes.random_code("tiny", 2, 3, 8, 3, seed=71, logicals=4)
    tiny_priors = rng.integers(3, 10, size=(tiny.nb, tiny.z))
    detectors, result, batch, _ = osd_search(tiny, tiny_priors, rng, 0.08, 300, k=m.FULL.k_max, cap=2)
    s.program(tiny, tiny_priors, cap=2, threshold=0, osd=osd_settings(k=m.FULL.k_max))
    osd_jobs(s, tiny, detectors, pick(np.flatnonzero(batch.solved), 4) +
             list(np.flatnonzero(batch.ran & ~batch.solved))[:2])
    s.snapshot_osd()
    return s


def test_osd_order(rng):
    s = start("osd_order")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, details = osd_search(code, priors, rng, 0.05, 400, k=m.FULL.k_max, order=4, cap=6)
    flipped = pick([f for f, d in details.items() if d.solved and d.winner > 0], 3)
    few = pick([f for f, d in details.items() if d.solved and 0 < len(d.dependencies) < 4], 2)
    s.program(code, priors, cap=6, threshold=0, osd=osd_settings(k=m.FULL.k_max, order=0))
    s.enable()
    for order in (0, 4):
        s.note(f"K {m.FULL.k_max}, L {order}: frames whose sweep picks a flip at L 4, and frames with fewer than 4 non-pivots")
        s.program_osd(osd_settings(k=m.FULL.k_max, order=order))
        if order:
            s.commit()
        osd_jobs(s, code, detectors, flipped + few)
    s.snapshot_osd()
    return s


def test_osd_accept(rng):
    s = start("osd_accept")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, _ = osd_search(code, priors, rng, 0.05, 300, cap=6)
    chosen = pick([f for f in np.flatnonzero(batch.solved) if batch.cost[f] > 0 and 0 < result.confidence[f] < 127], 2)
    first = True
    for index in chosen:
        confidence, cost = int(result.confidence[index]), int(batch.cost[index])
        cases = [
            ("OSD accept clear", dict(accept=0)),
            ("threshold at the confidence", dict(threshold=confidence)),
            ("threshold past the confidence", dict(threshold=confidence + 1)),
            ("cost limit at the cost", dict(cost_limit=cost)),
            ("cost limit past the cost", dict(cost_limit=cost - 1)),
        ]
        for label, options in cases:
            s.note(f"confidence {confidence}, cost {cost}: {label}")
            if first:
                s.program(code, priors, cap=6, threshold=127, osd=osd_settings(**options))
                s.enable()
                first = False
            else:
                s.program_osd(osd_settings(**options))
                s.commit()
            s.job(code, detectors[index])

    s.note("a masked outcome bit rejects a solved frame")
    index = chosen[0]
    s.write(m.REG_THRESHOLD, 0 | 0x0001 << 16)
    s.program_osd(osd_settings())
    s.commit()
    s.job(code, detectors[index], 1 ^ (int(batch.correction[index]) & 1))
    s.job(code, detectors[index], int(batch.correction[index]) & 1)
    s.snapshot_osd()
    return s


def test_osd_sliding(rng):
    s, code, priors = sliding_small_session("osd_sliding", rng)
    first = True
    for commit_rounds in (1, 2):
        mask = codes.commit_mask(code, commit_rounds)
        step = commit_rounds * code.bpr
        k = 2
        frames = 3000
        detectors = (rng.random((frames, code.mb + k * step, code.z)) < 0.2).astype(np.uint8)
        # the rounds after window 0 are zero in half the attempts, so that a zero carry leaves nothing to decode
        detectors[: frames // 2, code.mb :] = 0
        result = decode_attempts(code, priors, detectors, commit_rounds, mask, cap=2)
        osd_result = m.decoder.decode_attempt(code.rows, code.nb, code.z, priors, detectors, code.logicals, 12, 2,
                                              code.bpr, commit_rounds, mask, osd=(m.SMALL.k_max, 4))
        windows, batches = osd_result.windows, osd_result.window_osd
        middle_solved = batches[0].solved
        columns = np.array([(mask >> col) & 1 for col in range(code.nb)], dtype=bool)
        unpatched = m.decoder.carry(code.rows, code.z, detectors[:, : code.mb], windows[0].posterior, step, columns)
        picks = [
            ("middle window solved", middle_solved & ~batches[-1].ran),
            ("middle window solved, its carry zero only after the patch, the next window at iteration zero",
             middle_solved & windows[1].converged & (windows[1].iterations == 0)
             & unpatched.reshape(frames, -1).any(axis=1)),
            ("final window solved", batches[-1].solved & ~batches[0].ran),
            ("every window solved or converged, two solved", osd_result.osd & batches[0].solved & batches[-1].solved),
            ("middle window failed", batches[0].ran & ~batches[0].solved),
        ]
        s.note(f"C {commit_rounds}, cap 2, K {m.SMALL.k_max}, L 4")
        s.program(code, priors, cap=2, threshold=0, sliding=(1, commit_rounds, mask), osd=osd_settings(k=m.SMALL.k_max))
        if first:
            s.enable()
            first = False
        for label, hits in picks:
            found = np.flatnonzero(hits)
            if label.startswith("every") and len(found) == 0:
                continue
            assert len(found) >= 2, f"C {commit_rounds}: no attempt with {label}"
            s.note(label)
            for index in found[:2]:
                s.job(code, detectors[index], int(rng.integers(1 << 16)))
        assert (result.converged == osd_result.converged).all()
        s.snapshot_windows()
        s.snapshot_osd()
    return s


def test_osd_hist(rng):
    s = start("osd_hist")
    code = codes.gross_code()
    first = True
    kept = []
    # large priors give large costs, and with no logicals loaded every confidence is 127
    for prior_max, cap, logicals in ((14, 4, None), (60, 2, 0)):
        priors = prior_table(code, 0.03, 0.015, prior_max=prior_max)
        detectors, result, batch, _ = osd_search(code, priors, rng, 0.05, 600, k=m.FULL.k_max, cap=cap, logicals=logicals)
        by_cost, by_confidence = {}, {}
        for f in np.flatnonzero(batch.solved):
            by_cost.setdefault(min(int(batch.cost[f]) >> 4, 15), f)
            by_confidence.setdefault(int(result.confidence[f]) >> 3, f)
        bins = sorted(by_cost)
        spread = [by_cost[b] for b in bins[:: max(1, len(bins) // 8)] + bins[-1:]]
        chosen = list(dict.fromkeys(spread + [by_confidence[b] for b in sorted(by_confidence)]))
        s.note(f"largest prior {prior_max}, cap {cap}: cost bins {bins}, confidence bins {sorted(by_confidence)}")
        s.program(code, priors, cap=cap, logicals=logicals, threshold=0, mask=0x0003,
                  osd=osd_settings(k=m.FULL.k_max, threshold=4, cost_limit=300))
        if first:
            s.enable()
            first = False
        osd_jobs(s, code, detectors, chosen, batch.correction, dirty=chosen[::5])
        kept.append((detectors, chosen[:2], batch.correction))
    s.snapshot_osd()

    s.note("clear, then a snapshot of the cleared counters and one of new decisions")
    s.write(m.REG_CMD, m.CMD_CLEAR)
    s.snapshot_osd()
    detectors, chosen, corrections = kept[-1]
    osd_jobs(s, code, detectors, chosen, corrections)
    s.snapshot_osd()
    return s


def test_osd_disabled(rng):
    s = start("osd_disabled")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, _ = osd_search(code, priors, rng, 0.05, 300, cap=6)
    frames = pick(np.flatnonzero(batch.solved), 4) + pick(np.flatnonzero(result.converged), 2)
    settings = [
        ("reset values", None),
        ("enable clear, the other fields set", dict(OSD_DEFAULTS, accept=1, k=8, order=2, threshold=3)),
        ("enable clear with K 0 and L 7, which rule 9 does not check", dict(OSD_DEFAULTS, k=0, order=7)),
        ("enabled", osd_settings()),
        ("disabled again", None),
    ]
    s.program(code, priors, cap=6, threshold=0)
    s.enable()
    for label, osd in settings:
        s.note(label)
        s.program_osd(osd)
        s.commit()
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_OSD)
        osd_jobs(s, code, detectors, frames)
    s.snapshot_osd()
    return s


def test_osd_regs(rng):
    s = start("osd_regs")
    s.note("reset values")
    for addr in (m.REG_ID, m.REG_OSD, m.REG_OSD_LIMITS):
        s.read(addr)
    for index in range(len(m.OSD_STAT_NAMES)):
        s.read(m.REG_STAT_OSD_RUNS + 4 * index)
    for base in (m.REG_OSD_CONF_HIST_BASE, m.REG_OSD_COST_HIST_BASE):
        for index in range(m.HIST_BINS):
            s.read(base + 4 * index)

    s.note("read and write masks")
    for value in (0xFFFFFFFF, 0, 0x5A5A5A5A, 0xA5A5A5A5):
        s.write(m.REG_OSD, value)
        s.read(m.REG_OSD)
        s.write(m.REG_OSD_LIMITS, value)
        s.read(m.REG_OSD_LIMITS)
    for _ in range(4):
        s.write(m.REG_OSD, int(rng.integers(1 << 32)))
        s.read(m.REG_OSD)
        s.write(m.REG_OSD_LIMITS, int(rng.integers(1 << 32)))
        s.read(m.REG_OSD_LIMITS)

    s.note("read-only statistics and unmapped neighbours")
    for addr in (m.REG_STAT_OSD_RUNS, m.REG_STAT_OSD_SOLVED, m.REG_STAT_OSD_ACCEPTS, m.REG_OSD_CONF_HIST_BASE,
                 m.REG_OSD_CONF_HIST_BASE + 0x3C, m.REG_OSD_COST_HIST_BASE, m.REG_OSD_COST_HIST_BASE + 0x3C):
        assert s.write(addr, 0xFFFFFFFF) == 1
        s.read(addr)
    for addr in (0x0A4, 0x0BC, 0x13C, 0x480, 0x4FC, 0xC00):
        assert s.write(addr, 0xFFFFFFFF) == 1
        s.read(addr)
    for addr in (0x08D, 0x11E, 0x121, 0x402, 0x443):
        s.read(addr, 0)
        assert s.write(addr, 0xFFFFFFFF) == 1

    s.note("rule 9")
    code = codes.gross_code()
    priors = prior_table(code, 0.01, 0.01)
    s.program(code, priors, osd=osd_settings())
    s.enable()
    random_jobs(s, code, priors, 2, [0.01], rng)
    cases = [
        ("K 0", dict(k=0), 1),
        (f"K {m.FULL.k_max + 1}", dict(k=m.FULL.k_max + 1), 1),
        ("K 63", dict(k=63), 1),
        ("L 5", dict(order=5), 1),
        ("L 7 and K 0", dict(order=7, k=0), 1),
        ("K 1", dict(k=1), 0),
        (f"K {m.FULL.k_max}, L 0", dict(k=m.FULL.k_max, order=0), 0),
        ("enable clear, K 0, L 7", dict(enable=0, k=0, order=7), 0),
    ]
    for label, options, refused in cases:
        s.note(f"{label}: {'refused' if refused else 'accepted'}")
        s.program_osd(osd_settings(**options))
        s.commit()
        assert bool(s.block.commit_error) == bool(refused)
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_STATUS, 0x7)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
        s.read(m.REG_OSD)
        random_jobs(s, code, priors, 1, [0.01], rng)

    s.note("rule 9 with other rules")
    s.program_osd(osd_settings(k=0))
    s.write(m.REG_DECODE, 12 | 0 << 8 | len(code.logicals) << 16)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.write(m.REG_IRQ_STATUS, 0x3)
    s.snapshot_osd()
    return s


def test_osd_layout(rng):
    s = start("osd_layout")
    code = codes.hgp_code()
    k = 16
    code.check_limits(mb_max=8, nb_max=24, z_max=16, slots=12)
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, details = osd_search(code, priors, rng, 0.02, 1000, k=k, cap=4)
    flipped = pick([f for f, d in details.items() if d.solved and d.winner > 0], 4)
    plain = pick([f for f, d in details.items() if d.solved and d.winner == 0], 2)
    failed = pick([f for f, d in details.items() if not d.solved], 2)
    converged = pick(np.flatnonzero(result.converged), 2)
    s.note(f"{code.name}: cap 4, K {k}, L 4, OSD threshold 2, sweep winners past x0, "
           "solved, failed and converged frames, one solved with a masked bit")
    s.program(code, priors, cap=4, threshold=8, mask=0x0003, osd=osd_settings(k=k, threshold=2))
    s.enable()
    osd_jobs(s, code, detectors, flipped + plain + failed + converged, batch.correction, dirty=plain[-1:])
    s.snapshot_osd()

    costs = sorted({int(batch.cost[f]) for f in flipped + plain})
    limit = costs[len(costs) // 2]
    s.note(f"OSD threshold 1, cost limit {limit}: solved frames of larger cost are rejected")
    s.program_osd(osd_settings(k=k, threshold=1, cost_limit=limit))
    s.commit()
    osd_jobs(s, code, detectors, flipped + plain[:1], batch.correction)
    s.snapshot_osd()
    return s


def read_osd_config(s):
    s.read(m.REG_OSD)
    s.read(m.REG_OSD_LIMITS)


def test_osd_shadow(rng):
    s = start("osd_shadow")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, _ = osd_search(code, priors, rng, 0.05, 300, cap=6)
    solved = pick(np.flatnonzero(batch.solved), 4)
    converged = pick(np.flatnonzero(result.converged), 1)
    frames = solved[:2] + converged

    s.note("active bank with OSD and its accept enabled")
    s.program(code, priors, cap=6, threshold=0, osd=osd_settings(threshold=1, cost_limit=4000))
    s.enable()
    read_osd_config(s)
    osd_jobs(s, code, detectors, frames, batch.correction)

    s.note("shadow writes alone change no decision")
    s.write(m.REG_OSD, 0)
    s.write(m.REG_OSD_LIMITS, 127)
    read_osd_config(s)
    osd_jobs(s, code, detectors, frames, batch.correction)

    s.note("refused commits leave the active bank and keep the shadow")
    cases = [
        ("K 0", osd_settings(k=0)),
        (f"K {m.FULL.k_max + 1}", osd_settings(k=m.FULL.k_max + 1)),
        ("L 5", osd_settings(order=5)),
        ("L 6, accept clear", osd_settings(order=6, accept=0)),
        ("K 0 and L 7 with the limits at their ends", osd_settings(k=0, order=7, threshold=127, cost_limit=0)),
    ]
    for label, osd in cases:
        s.note(label)
        s.program_osd(osd)
        s.commit()
        assert s.block.commit_error == 1 << m.CERR_OSD
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_STATUS, 0x7)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
        read_osd_config(s)
        osd_jobs(s, code, detectors, solved[2:3], batch.correction)

    s.note("accepted corner settings, each taking effect for the next jobs")
    for label, osd in (
        (f"K {m.FULL.k_max}, L 4", osd_settings(k=m.FULL.k_max, threshold=0, cost_limit=0)),
        ("K 1, L 0, accept clear", osd_settings(k=1, order=0, accept=0)),
        ("enable clear, accept set, K 0, L 7", dict(OSD_DEFAULTS, accept=1, k=0, order=7, threshold=127)),
        ("K 16, L 2, OSD threshold 127", osd_settings(k=16, order=2, threshold=127)),
    ):
        s.note(label)
        s.program_osd(osd)
        s.commit()
        assert s.block.commit_error == 0
        s.read(m.REG_COMMIT_ERROR)
        s.read(m.REG_IRQ_STATUS, 0x3)
        s.write(m.REG_IRQ_STATUS, 0x3)
        read_osd_config(s)
        osd_jobs(s, code, detectors, solved[:2], batch.correction)

    s.note("writes refused while a commit waits for a job of the old bank")
    s.program_osd(osd_settings(k=24, order=3, accept=0, threshold=3, cost_limit=500))
    raw = m.raw_beats(detectors[solved[3]], code.bpr)
    tag = s.next_tag()
    for k in range(3):
        s.beat(m.pack_lanes(raw[k]), tag, 0, False)
    s.write(m.REG_CMD, m.CMD_COMMIT)
    assert s.write(m.REG_OSD, 1 | 5 << 8) == 1
    assert s.write(m.REG_OSD_LIMITS, 0x00010001) == 1
    # the bank switches a few cycles after the commit write
    for _ in range(6):
        s.read(m.REG_ID)
    s.read(m.REG_STATUS, 0x7)
    read_osd_config(s)
    for k in range(3, code.mb):
        last = k == code.mb - 1
        outcome = int(batch.correction[solved[3]]) & 0xFFFF
        s.beat(m.pack_lanes(raw[k]), tag, 0, last, outcome if last else 0)
    s.settle()
    osd_jobs(s, code, detectors, frames, batch.correction)
    s.read(m.REG_STATUS, 0x7)
    s.read(m.REG_COMMIT_ERROR)
    read_osd_config(s)
    s.snapshot_osd()
    return s


def test_osd_stats(rng):
    s = start("osd_stats")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, _ = osd_search(code, priors, rng, 0.05, 300, cap=6)
    solved = pick(np.flatnonzero(batch.solved), 6)
    failed = pick(np.flatnonzero(batch.ran & ~batch.solved), 1)
    converged = pick(np.flatnonzero(result.converged), 2)
    s.program(code, priors, cap=6, threshold=0, mask=0x0003, osd=osd_settings(threshold=1, cost_limit=4000))
    s.enable()

    s.note("first snapshot")
    osd_jobs(s, code, detectors, solved[:3] + failed + converged[:1], batch.correction, dirty=solved[2:3])
    s.snapshot_osd()

    s.note("the snapshot holds while new decisions count")
    osd_jobs(s, code, detectors, solved[3:5] + converged[1:], batch.correction)
    s.drain()
    s.read_osd_statistics()

    s.note("a clear leaves the snapshot")
    s.write(m.REG_CMD, m.CMD_CLEAR)
    s.read_osd_statistics()
    s.snapshot_osd()

    s.note("snapshot and clear in one write: the snapshot comes first")
    osd_jobs(s, code, detectors, solved[4:] + failed, batch.correction)
    s.drain()
    s.write(m.REG_CMD, m.CMD_SNAPSHOT | m.CMD_CLEAR)
    s.read_osd_statistics()
    s.snapshot_osd()
    return s


def test_osd_strobes(rng):
    s = start("osd_strobes")
    s.note("every strobe pattern on both OSD registers, from the reset values and from all ones")
    for addr in (m.REG_OSD, m.REG_OSD_LIMITS):
        for start_value in (None, 0xFFFFFFFF, 0):
            if start_value is not None:
                s.write(addr, start_value)
            for strobes in range(16):
                s.write_strobed(addr, int(rng.integers(1 << 32)), strobes)
                s.read(addr)
        s.write_strobed(addr, 0xFFFFFFFF, 0)
        s.read(addr)

    s.note("a strobed K change takes effect through a commit")
    code = codes.gross_code()
    priors = prior_table(code, 0.03, 0.015)
    detectors, result, batch, _ = osd_search(code, priors, rng, 0.05, 300, cap=6)
    solved = pick(np.flatnonzero(batch.solved), 3)
    s.program(code, priors, cap=6, threshold=0, osd=osd_settings(k=8, threshold=1))
    s.enable()
    osd_jobs(s, code, detectors, solved, batch.correction)
    s.write_strobed(m.REG_OSD, 0xFFFF20FF, 0x2)
    s.write_strobed(m.REG_OSD_LIMITS, 0x00000000, 0xC)
    read_osd_config(s)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    read_osd_config(s)
    osd_jobs(s, code, detectors, solved, batch.correction)
    s.snapshot_osd()
    return s


def test_osd_k_reset(rng):
    s = start("osd_k_reset", m.SMALL)
    code = codes.small_codes()[2]
    code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
    k = m.SMALL.osd_k_reset
    assert k == m.SMALL.k_max
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    detectors, _ = error_syndromes(code, 0.15, 600, rng)
    result = decode_batch(code, priors, detectors, cap=2)
    columns = code.nb * code.z
    batches = {size: m.decoder.post_process(code.rows, code.nb, code.z, result, detectors, code.logicals, size, 4)
               for size in range(k - 1, columns + 1)}
    below, at = batches[k - 1], batches[k]

    def outcome(batch, f):
        return batch.solved[f], batch.cost[f], batch.correction[f]

    # The event-driven simulator replays this file on the full build, where K resets to 32. The frames therefore
    # decode alike for every K from K_MAX up to the active columns, and reads leave the K field out. In the reduced
    # build rule 9 bounds K from above and the frames solved only from K 6 on bound it from below.
    ran = [f for f in np.flatnonzero(at.ran)
           if all(outcome(batches[size], f) == outcome(at, f) for size in range(k + 1, columns + 1))]
    frames = (pick([f for f in ran if at.solved[f] and not below.solved[f]], 4)
              + pick([f for f in ran if at.solved[f] and below.solved[f] and outcome(below, f) != outcome(at, f)], 1)
              + pick(np.flatnonzero(result.converged & (result.iterations > 0)), 1))
    without_k = 0xFFFFFFFF & ~(0x3F << 8)

    s.note(f"CFG_OSD at its reset value except for the enable, written alone: K {k} (K_MAX) passes rule 9")
    s.program(code, priors, cap=2, threshold=0, commit=False)
    assert s.block.read_config(m.REG_OSD) == m.SMALL.osd_reset
    s.write_strobed(m.REG_OSD, 0x01, 0x1)
    s.commit()
    assert s.block.commit_error == 0
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_STATUS, 0x7)
    s.read(m.REG_IRQ_STATUS, 0x3)
    s.read(m.REG_OSD, without_k)
    s.write(m.REG_IRQ_STATUS, 0x3)
    s.enable()
    s.note(f"solved from K {k} on, a different winner at K {k - 1}, and a converged frame")
    osd_jobs(s, code, detectors, frames, at.correction)
    s.snapshot_osd()

    s.note("the accept enable set by a second byte write")
    s.write_strobed(m.REG_OSD, 0x03, 0x1)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_OSD, without_k)
    osd_jobs(s, code, detectors, frames, at.correction)
    s.snapshot_osd()
    return s


# erasure-aware priors


def erasure_settings(code, flag_beats, prior=0, limit=m.ERASED_MAX):
    return {"flag_beats": flag_beats, "prior": prior, "limit": limit, "sources": erasure_sources(code, flag_beats)}


def erasure_draws(code, flag_beats, frames, p, q, rng):
    """Detectors, logical flips and flag words of random frames of code (a whole attempt in sliding mode).
    Every flag bit is set with probability q, and an erased column is in error with probability one half.
    The sources of a stack of rounds name the same words, round by round, as those of its window."""
    rounds = code.mb // code.bpr
    flags = (rng.random((frames, rounds * flag_beats, code.z)) < q).astype(np.uint8)
    erased = m.decoder.erased_columns(flags, erasure_sources(code, flag_beats), code.nb, code.z)
    errors = codes.sample_errors(code, p, p / 2, frames, rng).reshape(frames, code.nb, code.z)
    errors |= (erased & (rng.random(erased.shape) < 0.5)).astype(np.uint8)
    errors = errors.reshape(frames, -1)
    detectors = code.syndrome(errors).reshape(frames, code.mb, code.z).astype(np.uint8)
    flips = (code.logical_flips(errors) @ (1 << np.arange(len(code.logicals)))).astype(np.int64)
    return detectors, flips, flags


def erased_zero_job(s, code, flag_beats, word, lane):
    """A zero syndrome with one flag bit set: decided after iteration 1."""
    flags = np.zeros((code.rounds * flag_beats, code.z), dtype=np.uint8)
    flags[word, lane] = 1
    s.job(code, np.zeros((code.mb, code.z), dtype=np.uint8), flags=flags)


def flag_values(flags, z, rng):
    """Flag beats as TDATA values with random bits at and above Z, which are ignored."""
    high = int(rng.integers(1 << 62)) << 2
    return [(m.pack_lanes(row) | (high << z)) & ((1 << 64) - 1) for row in flags]


def space_time_bpr8():
    code = codes.random_space_time("st8", 1, 8, 32, 16, seed=53)
    code.check_limits()
    return code


def test_erasure_codes(rng):
    s = start("erasure_codes")
    first = True
    plans = [(codes.gross_code(), 1, 0, 0.05), (codes.gross_code(), 18, 2, 0.03), (codes.bb90_window(2), 9, 0, 0.03)]
    for code, flag_beats, prior, q in plans:
        priors = prior_table(code, 0.01, 0.01)
        s.note(f"{code.name}: FB {flag_beats}, erasure prior {prior}")
        s.program(code, priors, threshold=6, mask=0x00FF, erasure=erasure_settings(code, flag_beats, prior))
        if first:
            s.enable()
            first = False
        detectors, flips, flags = erasure_draws(code, flag_beats, 8, 0.01, q, rng)
        for f in range(len(detectors)):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        s.note("erased zero-syndrome job, and flag bits at and above Z")
        erased_zero_job(s, code, flag_beats, code.rounds * flag_beats - 1, code.z - 1)
        s.job(code, detectors[0], int(flips[0]), flags=flag_values(flags[0], code.z, rng))

    s.note("erased columns in a logical support, prior 0 against the table's")
    code = codes.gross_code()
    support = np.flatnonzero(code.logicals[0].reshape(-1))
    s.program(code, prior_table(code, 0.01, 0.01), threshold=6, mask=0x00FF, erasure=erasure_settings(code, 18))
    for column in support[:4]:
        col, lane = divmod(int(column), code.z)
        flags = np.zeros((18, code.z), dtype=np.uint8)
        flags[erasure_sources(code, 18)[col][1], lane] = 1
        errors = np.zeros(code.n, dtype=np.uint8)
        errors[column] = 1
        detectors = code.syndrome(errors).reshape(code.mb, code.z).astype(np.uint8)
        flip = int(code.logical_flips(errors)[0] @ (1 << np.arange(len(code.logicals))))
        s.job(code, detectors, flip, flags=flags)
    s.snapshot_erasure()
    return s


def test_erasure_geometry(rng):
    s = start("erasure_geometry")
    first = True
    plans = [(space_time_bpr1(), 3), (space_time_bpr1(), 1), (space_time_bpr8(), 24), (space_time_bpr8(), 1),
             (codes.hgp_code(), 1)]
    for code, flag_beats in plans:
        priors = prior_table(code, 0.01, 0.005)
        s.note(f"{code.name}: BPR {code.bpr}, FB {flag_beats}, {code.rounds * flag_beats} flag words")
        s.program(code, priors, norm=14, threshold=4, mask=0x000F, erasure=erasure_settings(code, flag_beats, 1))
        if first:
            s.enable()
            first = False
        detectors, flips, flags = erasure_draws(code, flag_beats, 4, 0.006, 0.004, rng)
        for f in range(len(detectors)):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        erased_zero_job(s, code, flag_beats, 0, 0)
    s.snapshot_erasure()
    return s


def test_erasure_limit(rng):
    """Design review row E1: the counters and the histogram after a snapshot, with some decisions rejected by
    the limit, OSD on so that solved frames meet the limit too."""
    s = start("erasure_limit")
    code = codes.gross_code()
    flag_beats = 18
    priors = prior_table(code, 0.02, 0.02)
    detectors, flips, flags = erasure_draws(code, flag_beats, 200, 0.02, 0.02, rng)
    erased = m.decoder.erased_columns(flags, erasure_sources(code, flag_beats), code.nb, code.z)
    counts = m.decoder.erased_count(erased)
    result = m.decoder.decode(code.rows, code.nb, code.z, priors, detectors, code.logicals, 12, 4, erased=erased)
    batch = m.decoder.post_process(code.rows, code.nb, code.z, result, detectors, code.logicals, 32, 4)
    limit = int(np.median(counts))
    solved = [f for f in np.flatnonzero(batch.solved) if counts[f] > 0][:6]
    converged = [f for f in np.flatnonzero(result.converged) if counts[f] > 0][:10]
    zero_count = [f for f in np.flatnonzero(result.converged) if counts[f] == 0][:2]
    assert any(counts[f] > limit for f in solved) and any(counts[f] <= limit for f in solved)
    assert any(counts[f] > limit for f in converged) and any(counts[f] <= limit for f in converged)

    s.note(f"cap 4, OSD K 32 L 4, limit {limit}")
    s.program(code, priors, cap=4, threshold=2, mask=0x0FFF, osd=osd_settings(threshold=1),
              erasure=erasure_settings(code, flag_beats, 0, limit))
    s.enable()
    s.write(m.REG_CMD, m.CMD_CLEAR)
    for f in converged + solved + zero_count:
        outcome = int(batch.correction[f]) if batch.solved[f] else int(flips[f])
        s.job(code, detectors[f], outcome & 0xFFFF, flags=flags[f])
    s.note("a masked outcome bit set: in no histogram, but counted when erased")
    s.job(code, detectors[converged[0]], int(flips[converged[0]]) ^ 1, flags=flags[converged[0]])
    s.drain()
    s.snapshot_erasure()

    f = converged[0]
    for offset in (0, 1):
        s.note(f"limit {'at' if offset == 0 else 'one below'} the count of {int(counts[f])}")
        s.program_erasure(flag_beats, 0, int(counts[f]) - offset)
        s.commit()
        s.job(code, detectors[f], int(flips[f]), flags=flags[f])
    s.drain()
    s.snapshot_erasure()
    return s


def test_erasure_bins(rng):
    """Design review row F5: the erased-count histogram at bin shifts 1 and 3, with counts from 0 past 15 << 3."""
    s = start("erasure_bins")
    code = codes.gross_code()
    flag_beats = 18
    priors = prior_table(code, 0.02, 0.02)
    detectors, flips, flags = erasure_draws(code, flag_beats, 24, 0.01, 0.04, rng)
    flags[-1] |= 1
    flags[0] = 0
    first = True
    for shift in (1, 3):
        s.note(f"bin shift {shift}")
        s.program(code, priors, cap=8, threshold=2, mask=0x0FFF, erasure=erasure_settings(code, flag_beats, 0))
        s.program_erasure(flag_beats, 0, m.ERASED_MAX, bin_shift=shift)
        s.commit()
        if first:
            s.enable()
            first = False
        s.write(m.REG_CMD, m.CMD_CLEAR)
        for f in range(len(detectors)):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        s.drain()
        s.snapshot_erasure()
    return s


def test_erasure_sliding(rng):
    s = start("erasure_sliding")
    first = True
    plans = [(space_time_bpr1(), 3, 7, None), (space_time_bpr1(), 3, 2, osd_settings(threshold=1)),
             (codes.toric_window(4, 4, 6), 6, 1, None), (codes.toric_window(4, 4, 6), 2, 3, osd_settings(threshold=1))]
    for code, flag_beats, commit_rounds, osd in plans:
        priors = prior_table(code, 0.01, 0.005)
        s.note(f"{code.name}: FB {flag_beats}, C {commit_rounds}, OSD {'on' if osd else 'off'}")
        s.program(code, priors, norm=14, cap=8, threshold=4, mask=0x00FF, sliding=sliding_words(code, commit_rounds),
                  osd=osd, erasure=erasure_settings(code, flag_beats, 0))
        if first:
            s.enable()
            first = False
        for k in (0, 1, 2):
            whole = codes.attempt_code(code, commit_rounds, k + 1)
            detectors, flips, flags = erasure_draws(whole, flag_beats, 2, 0.008, 0.03, rng)
            for f in range(len(detectors)):
                s.job(code, detectors[f], int(flips[f]), flags=flags[f], commit_rounds=commit_rounds)
        s.note("only a retained round erased, all-zero detectors")
        whole = codes.attempt_code(code, commit_rounds, 2)
        flags = np.zeros((whole.rounds * flag_beats, code.z), dtype=np.uint8)
        flags[(code.rounds - 1) * flag_beats, 1] = 1
        s.job(code, np.zeros((whole.mb, code.z), dtype=np.uint8), flags=flags, commit_rounds=commit_rounds)
        s.drain()
        s.snapshot_windows()
        s.read_osd_statistics()
        s.read_erasure_statistics()
    return s


def test_erasure_off(rng):
    """Design review row E3: FB = 0 written alone switches the feature off, whatever the sources hold."""
    s = start("erasure_off")
    code = codes.gross_code()
    flag_beats = 18
    priors = prior_table(code, 0.01, 0.01)
    detectors, flips, flags = erasure_draws(code, flag_beats, 4, 0.01, 0.03, rng)
    s.program(code, priors, threshold=6, mask=0x00FF, erasure=erasure_settings(code, flag_beats, 0, 3))
    s.enable()
    for f in range(len(detectors)):
        s.job(code, detectors[f], int(flips[f]), flags=flags[f])

    s.note("FB 0 alone, with a source that would fail rule 10")
    s.write(m.REG_ERASURE_SOURCE_BASE + 4 * 2, 1 | 30 << 8)
    s.write_strobed(m.REG_ERASURE, 0, 0x1)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_ERASURE)
    s.read(m.REG_ERASURE_SOURCE_BASE + 4 * 2)
    for f in range(len(detectors)):
        s.job(code, detectors[f], int(flips[f]))
    s.job(code, np.zeros((code.mb, code.z), dtype=np.uint8))

    s.note("FB back to 18: rule 10 refuses the source")
    s.write_strobed(m.REG_ERASURE, flag_beats, 0x1)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_IRQ_STATUS, 0x3)
    s.write(m.REG_IRQ_STATUS, 0x3)
    s.job(code, detectors[0], int(flips[0]))
    s.snapshot_erasure()
    return s


def test_erasure_switch(rng):
    """Code switches that change FB, one of them while a job of the old bank is open."""
    s = start("erasure_switch")
    bb, window = codes.gross_code(), codes.bb90_window(2)
    bb_priors, window_priors = prior_table(bb, 0.01, 0.01), prior_table(window, 0.01, 0.01)
    bb_draws = erasure_draws(bb, 1, 6, 0.01, 0.05, rng)
    window_draws = erasure_draws(window, 9, 6, 0.01, 0.03, rng)
    s.program(bb, bb_priors, threshold=6, mask=0x00FF, erasure=erasure_settings(bb, 1))
    s.enable()
    for f in range(2):
        s.job(bb, bb_draws[0][f], int(bb_draws[1][f]), flags=bb_draws[2][f])
    s.note("bb90_r2 at FB 9")
    s.program(window, window_priors, threshold=6, mask=0x00FF, erasure=erasure_settings(window, 9))
    for f in range(2):
        s.job(window, window_draws[0][f], int(window_draws[1][f]), flags=window_draws[2][f])
    s.note("bb144 without flags")
    s.program(bb, bb_priors, threshold=6, mask=0x00FF, erasure=erasure_settings(bb, 0))
    for f in range(2):
        s.job(bb, bb_draws[0][f], int(bb_draws[1][f]))

    s.note("commit of FB 9 in the middle of a job without flags: it keeps its bank")
    s.program(window, window_priors, threshold=6, mask=0x00FF, erasure=erasure_settings(window, 9), commit=False)
    raw = m.raw_beats(bb_draws[0][2], bb.bpr)
    tag = s.next_tag()
    for k in range(3):
        s.beat(m.pack_lanes(raw[k]), tag, 0, False)
    s.write(m.REG_CMD, m.CMD_COMMIT)
    for _ in range(6):
        s.read(m.REG_ID)
    s.read(m.REG_STATUS, 0x7)
    for k in range(3, bb.mb):
        last = k == bb.mb - 1
        s.beat(m.pack_lanes(raw[k]), tag, 0, last, int(bb_draws[1][2]) if last else 0)
    s.settle()
    for f in range(2, 4):
        s.job(window, window_draws[0][f], int(window_draws[1][f]), flags=window_draws[2][f])
    s.read(m.REG_ERASURE)
    s.snapshot_erasure()
    return s


def test_erasure_framing(rng):
    s = start("erasure_framing")
    code = codes.bb90_window(2)
    flag_beats = 2
    priors = prior_table(code, 0.01, 0.01)
    s.program(code, priors, threshold=6, mask=0x00FF, erasure=erasure_settings(code, flag_beats))
    s.enable()
    detectors, flips, flags = erasure_draws(code, flag_beats, 8, 0.01, 0.05, rng)
    beats = [interleave(m.raw_beats(detectors[f], code.bpr), flags[f], code.bpr, flag_beats) for f in range(8)]
    count = len(beats[0])

    def partial(f, tag, upto, last_at=None, outcome=0x1234, index_of=None):
        for k in range(upto):
            data, index = beats[f][k]
            index = index if index_of is None else index_of(k, index)
            last = k == last_at
            s.beat(m.pack_lanes(data), tag, index, last, outcome if last else 0)

    s.job(code, detectors[0], int(flips[0]), flags=flags[0])
    s.note("early TLAST on a flag beat of round 0: rule d keeps the outcome")
    partial(1, s.next_tag(), code.bpr + 1, last_at=code.bpr)
    s.job(code, detectors[1], int(flips[1]), flags=flags[1])
    s.note("early TLAST on the first flag beat of the last round")
    partial(2, s.next_tag(), count - flag_beats + 1, last_at=count - flag_beats)
    s.note("TLAST on the last detector beat, before the flag beats")
    partial(3, s.next_tag(), count - flag_beats, last_at=count - flag_beats - 1)
    s.job(code, detectors[2], int(flips[2]), flags=flags[2])

    s.note("missing TLAST on the last flag beat: rule e, outcome 0, then discard up to a TLAST")
    tag = s.next_tag()
    partial(4, tag, count)
    s.beat(0, tag, 1, False)
    s.beat(0, tag, 1, True)
    s.job(code, detectors[3], int(flips[3]), flags=flags[3])

    s.note("round index 1 on the second flag beat of round 0: rule b")
    tag = s.next_tag()
    partial(5, tag, code.bpr + 2, index_of=lambda k, index: 1 if k == code.bpr + 1 else index)
    for data, index in beats[5][code.bpr + 2 :]:
        s.beat(m.pack_lanes(data), tag, index, False)
    s.beat(0, tag, 1, True)
    s.job(code, detectors[4], int(flips[4]), flags=flags[4])

    s.note("round index 0 on a flag beat of round 1: rule b")
    tag = s.next_tag()
    partial(6, tag, count - 1, index_of=lambda k, index: 0 if k == count - 2 else index)
    s.beat(0, tag, 1, True)
    s.note("a new job's first beat in place of a flag beat: rule a, and the beat starts the next job")
    tag = s.next_tag()
    partial(7, tag, code.bpr + 1)
    s.job(code, detectors[5], int(flips[5]), flags=flags[5])

    s.note("flush on a flag beat of round 0: the rest of the round is dropped")
    tag = s.next_tag()
    partial(0, tag, code.bpr + 1)
    s.write(m.REG_CMD, m.CMD_FLUSH)
    s.pause(FLUSH_PAUSE)
    for data, index in beats[0][code.bpr + 1 : code.bpr + flag_beats]:
        s.beat(m.pack_lanes(data), tag, index, False)
    s.job(code, detectors[6], int(flips[6]), flags=flags[6])

    s.note("rule 10")
    s.write(m.REG_ERASURE, 13 | m.ERASED_MAX << 16)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.write(m.REG_ERASURE, 12 | m.ERASED_MAX << 16)
    s.write(m.REG_ERASURE_SOURCE_BASE + 4 * 17, 1 | 24 << 8)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.note("a source above NB is not checked")
    s.write(m.REG_ERASURE_SOURCE_BASE + 4 * 17, 1 | 23 << 8)
    s.write(m.REG_ERASURE_SOURCE_BASE + 4 * 20, 1 | 31 << 8)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_IRQ_STATUS, 0x3)
    s.write(m.REG_IRQ_STATUS, 0x3)

    s.note("registers")
    s.write(m.REG_ERASURE, 0xFFFFFFFF)
    s.read(m.REG_ERASURE)
    for col in (0, 5, 23, 24, 31):
        s.write(m.REG_ERASURE_SOURCE_BASE + 4 * col, 0xFFFFFFFF)
        s.read(m.REG_ERASURE_SOURCE_BASE + 4 * col)
    for addr in (m.REG_STAT_ERASED, m.REG_STAT_LIMIT_REJECTS, m.REG_ERASED_HIST_BASE, m.REG_ERASED_HIST_BASE + 0x3C,
                 0x0A4, 0x0BC):
        assert s.write(addr, 0xFFFFFFFF) == 1
        s.read(addr)
    s.read(m.REG_ID)
    s.snapshot_erasure()
    return s


def test_erasure_small(rng):
    s = start("erasure_small", m.SMALL)
    s.note("reduced build only")
    code = space_time_small()
    priors = rng.integers(4, 12, size=(code.nb, code.z))
    flag_beats = 2
    s.note("register widths of the reduced build")
    s.write(m.REG_ERASURE, 0xFFFFFFFF)
    s.read(m.REG_ERASURE)
    for col in (0, 5, 6, 31):
        s.write(m.REG_ERASURE_SOURCE_BASE + 4 * col, 0xFFFFFFFF)
        s.read(m.REG_ERASURE_SOURCE_BASE + 4 * col)

    s.note(f"{code.name}: FB {flag_beats}, every flag word in use")
    s.program(code, priors, cap=8, threshold=2, mask=0x0007, erasure=erasure_settings(code, flag_beats, 0))
    s.read(m.REG_COMMIT_ERROR)
    s.enable()
    detectors, flips, flags = erasure_draws(code, flag_beats, 8, 0.05, 0.1, rng)
    for f in range(len(detectors)):
        s.job(code, detectors[f], int(flips[f]), flags=flags[f])
    erased_zero_job(s, code, flag_beats, 3, 2)

    s.note("sliding, C 1, OSD on")
    s.program(code, priors, cap=8, threshold=2, mask=0x0007, sliding=sliding_words(code, 1),
              osd=osd_settings(threshold=1), erasure=erasure_settings(code, flag_beats, 1, 6))
    for k in (0, 1, 2, 3):
        whole = codes.attempt_code(code, 1, k + 1)
        detectors, flips, flags = erasure_draws(whole, flag_beats, 2, 0.05, 0.1, rng)
        for f in range(len(detectors)):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
    s.drain()
    s.snapshot_windows()
    s.read_osd_statistics()
    s.read_erasure_statistics()
    return s


# erasure-aware priors, design review cases


def accept_bit(word):
    return (word >> 8) & 1


def erased_bit(word):
    return (word >> 58) & 1


def sliding_beats(code, detectors, flags, flag_beats):
    return interleave(m.raw_beats(detectors, code.bpr), flags, code.bpr, flag_beats)


def send_beats(s, beats, tag, last_at=None, outcome=0):
    for k, (data, index) in enumerate(beats):
        last = k == last_at
        value = data if np.isscalar(data) else m.pack_lanes(data)
        s.beat(int(value), tag, index, last, outcome if last else 0)


def test_erasure_more_close(rng):
    """Design review row F2: an attempt closed right after the beat that ends window 0, while its flag copy runs.
    The next job has a few erased columns of its own and limit 8 accepts it, while the old attempt's flags in
    its words 0 to 20 would make the limit reject it."""
    s = start("erasure_more_close")
    code = space_time_bpr1()
    flag_beats = 3
    limit = 8
    settings = {"priors": prior_table(code, 0.01, 0.005), "norm": 14, "cap": 8, "threshold": 4, "mask": 0x00FF,
                "sliding": sliding_words(code, 1), "erasure": erasure_settings(code, flag_beats, 0, limit)}
    s.program(code, **settings)
    s.enable()
    window_beats = code.rounds * (code.bpr + flag_beats)
    retained = (code.rounds - 1) * flag_beats
    whole = codes.attempt_code(code, 1, 2)
    full = np.ones((whole.rounds * flag_beats, code.z), dtype=np.uint8)
    detectors, _, _ = erasure_draws(whole, flag_beats, 1, 0.008, 0.03, rng)
    old = sliding_beats(code, detectors[0], full, flag_beats)
    zero = np.zeros((code.mb, code.z), dtype=np.uint8)

    def decision(flags):
        scratch = Session("scratch")
        scratch.program(code, **settings)
        scratch.enable()
        scratch.job(code, zero, flags=flags)
        return scratch.block.decisions[-1] & ~0xFF

    def new_job():
        flags = np.zeros((code.rounds * flag_beats, code.z), dtype=np.uint8)
        for word in rng.choice(code.rounds * flag_beats, size=3, replace=False):
            flags[word, rng.integers(code.z)] = 1
        mixed = flags.copy()
        mixed[:retained] = 1
        own = decision(flags)
        assert erased_bit(own) and accept_bit(own) and own != decision(mixed)
        s.job(code, zero, flags=flags)
        assert s.block.decisions[-1] & ~0xFF == own

    for closing in ("rule a", "flush", "rule b"):
        s.note(f"window 0 with every flag set, then {closing}")
        tag = s.next_tag()
        send_beats(s, old[:window_beats], tag)
        if closing == "flush":
            s.write(m.REG_CMD, m.CMD_FLUSH)
        elif closing == "rule b":
            data, index = old[window_beats]
            s.beat(m.pack_lanes(data), tag, (index + 1) % 8, True)
        new_job()
        s.job(code, zero, flags=np.zeros((code.rounds * flag_beats, code.z), dtype=np.uint8))
    s.drain()
    s.snapshot_windows()
    s.read_erasure_statistics()
    return s


def attempt_count(flags, sources, mask, windows, rounds, commit_rounds, flag_beats, z):
    """Erased-column count of a sliding attempt from the specification: committed block-columns of every
    middle window and every block-column of the final window, over each window's own flag words."""
    total = 0
    for window in range(windows):
        first = window * commit_rounds * flag_beats
        words = np.asarray(flags)[first : first + rounds * flag_beats, :z]
        for col, (enable, word) in enumerate(sources):
            if enable and (window == windows - 1 or (mask >> col) & 1):
                total += int(words[word].sum())
    return min(total, m.ERASED_MAX)


def pinned_attempt(s, code, detectors, flags, erasure, mask, windows, commit_rounds, outcome=0):
    """The attempt twice, with the limit at its count and one below, so that the count is checked exactly."""
    count = attempt_count(flags, erasure["sources"], mask, windows, code.rounds, commit_rounds,
                          erasure["flag_beats"], code.z)
    s.note(f"count {count}")
    for limit in (count, count - 1) if count else (0,):
        s.program_erasure(**{**erasure, "limit": limit})
        s.commit()
        s.job(code, detectors, outcome, flags=flags, commit_rounds=commit_rounds)
        assert accept_bit(s.block.decisions[-1]) == (limit == count)
        s.drain()
    s.program_erasure(**erasure)
    s.commit()


def narrow_code(nb):
    """Eight block-rows of one slot over NB block-columns, Z 64."""
    rng = np.random.default_rng(61 + nb)
    rows = [[(r % nb, int(rng.integers(64)))] for r in range(8)]
    code = codes.QcCode(name=f"narrow{nb}", z=64, nb=nb, rows=rows, rounds=8)
    code.kinds = np.full(nb, codes.DATA, dtype=np.uint8)
    code.logicals = (rng.random((4, nb, 64)) < 0.1).astype(np.uint8)
    code.column_rounds = np.zeros(nb, dtype=int)
    return code


def test_erasure_more_copy(rng):
    """Design review row F3: W 8, C 1, FB 3 at NB 2 and 3, windows back to back. Sources read only words of
    retained rounds that are not committed, so a window sees a flag only through the copy, and the windows
    without one are decided at iteration zero. Each attempt runs with the limit at its count and one below."""
    s = start("erasure_more_copy")
    flag_beats = 3
    first = True
    plans = [(2, [(1, 3), (1, 3 * 4 + 2)], ((12, (9,)), (16, (12, 20)), (6, ()))),
             (3, [(1, 3), (1, 3 * 3 + 1), (1, 3 * 6 + 2)], ((12, (9,)), (12, (14, 16)), (10, (11,)), (16, (12, 20))))]
    for nb, sources, attempts in plans:
        code = narrow_code(nb)
        mask = (1 << code.nb) - 1
        erasure = {"flag_beats": flag_beats, "prior": 0, "limit": m.ERASED_MAX, "sources": sources}
        s.note(f"NB {nb}")
        s.program(code, np.full((code.nb, code.z), 10), norm=14, cap=8, threshold=4, mask=0x000F,
                  sliding=(1, 1, mask), erasure=erasure)
        if first:
            s.enable()
            first = False
        for windows, rounds_flagged in attempts:
            rounds = code.rounds + windows - 1
            flags = np.zeros((rounds * flag_beats, code.z), dtype=np.uint8)
            for r in rounds_flagged:
                flags[r * flag_beats : (r + 1) * flag_beats] = rng.random((flag_beats, code.z)) < 0.3
            s.note(f"{windows} windows, flags in rounds {list(rounds_flagged)}")
            pinned_attempt(s, code, np.zeros((rounds, code.z), dtype=np.uint8), flags, erasure, mask, windows, 1)
    s.snapshot_windows()
    s.read_erasure_statistics()
    return s


def test_erasure_more_w2(rng):
    """Design review row F4: W 2, C 1, BPR 1, FB 1, the only retained word written by the beat that ends the
    window."""
    s = start("erasure_more_w2")
    code = codes.random_space_time("st_w2", 2, 1, 32, 2, seed=62)
    flag_beats = 1
    priors = prior_table(code, 0.01, 0.005)
    s.program(code, priors, norm=14, cap=8, threshold=4, mask=0x00FF, sliding=sliding_words(code, 1),
              erasure=erasure_settings(code, flag_beats, 6))
    s.enable()
    for windows in (2, 3, 5, 8):
        whole = codes.attempt_code(code, 1, windows)
        detectors, flips, flags = erasure_draws(whole, flag_beats, 2, 0.008, 0.05, rng)
        for f in range(len(detectors)):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        s.note("carried words, zero detectors")
        flags = np.zeros((whole.rounds, code.z), dtype=np.uint8)
        flags[1 : windows, :] = rng.random((windows - 1, code.z)) < 0.1
        flags[windows - 1, rng.integers(code.z)] = 1
        erasure = erasure_settings(code, flag_beats, 6)
        pinned_attempt(s, code, np.zeros((whole.mb, code.z), dtype=np.uint8), flags, erasure,
                       codes.commit_mask(code, 1), windows, 1)
    s.drain()
    s.snapshot_windows()
    s.read_erasure_statistics()
    return s


def test_erasure_more_high_bits(rng):
    """Design review row F8: every flag word with all bits at and above Z set, limit 0."""
    s = start("erasure_more_high_bits")
    first = True
    for code, flag_beats, sliding in ((codes.gross_code(), 18, None), (codes.gross_code(), 1, None),
                                      (space_time_bpr1(), 3, 2)):
        high = ((1 << 64) - 1) ^ ((1 << code.z) - 1)
        priors = prior_table(code, 0.01, 0.005)
        s.note(f"{code.name}: FB {flag_beats}, limit 0, sliding {'C ' + str(sliding) if sliding else 'off'}")
        s.program(code, priors, norm=14, threshold=4, mask=0x00FF,
                  sliding=sliding_words(code, sliding) if sliding else (0, 0, 0),
                  erasure=erasure_settings(code, flag_beats, 0, 0))
        if first:
            s.enable()
            first = False
        whole = codes.attempt_code(code, sliding, 3) if sliding else code
        detectors, flips, flags = erasure_draws(whole, flag_beats, 4, 0.006, 0.02, rng)
        zero = np.zeros_like(flags[0])
        for f in range(len(detectors)):
            for words in (flags[f], zero):
                s.job(code, detectors[f], int(flips[f]), flags=[m.pack_lanes(w) | high for w in words],
                      commit_rounds=sliding or 1)
        s.job(code, np.zeros((whole.mb, code.z), dtype=np.uint8), flags=[high] * len(zero), commit_rounds=sliding or 1)
        assert not erased_bit(s.block.decisions[-1])
    s.drain()
    s.snapshot_erasure()
    return s


def test_erasure_more_saturate(rng):
    """An attempt of 50 windows at Z 64 with every flag set: its count passes 65,535 and saturates."""
    s = start("erasure_more_saturate")
    code = codes.random_space_time("st64", 8, 1, 64, 2, seed=63)
    flag_beats = 3
    commit_rounds = 7
    windows = 50
    whole = codes.attempt_code(code, commit_rounds, windows)
    priors = prior_table(code, 0.01, 0.005)
    flags = np.ones((whole.rounds * flag_beats, code.z), dtype=np.uint8)
    zero = np.zeros((whole.mb, code.z), dtype=np.uint8)
    s.program(code, priors, norm=14, cap=8, threshold=4, mask=0x00FF, sliding=sliding_words(code, commit_rounds),
              erasure=erasure_settings(code, flag_beats, 12))
    s.enable()
    s.write(m.REG_CMD, m.CMD_CLEAR)
    accepts = []
    for limit in (m.ERASED_MAX - 1, m.ERASED_MAX, m.ERASED_MAX - 1):
        s.note(f"limit {limit}")
        s.program_erasure(flag_beats, 12, limit)
        s.commit()
        s.job(code, zero, flags=flags, commit_rounds=commit_rounds)
        accepts.append(accept_bit(s.block.decisions[-1]))
        assert erased_bit(s.block.decisions[-1])
        s.drain()
        s.settle()
    assert accepts == [0, 1, 0], accepts
    s.snapshot_erasure()
    return s


def test_erasure_more_commit(rng):
    """A commit while a flagged job is in the decoder: the job keeps the FB, prior and limit of its bank."""
    s = start("erasure_more_commit")
    code = codes.gross_code()
    priors = prior_table(code, 0.01, 0.01)
    detectors, flips, flags = erasure_draws(code, 18, 6, 0.01, 0.05, rng)
    s.program(code, priors, threshold=6, mask=0x00FF, erasure=erasure_settings(code, 18, 2))
    s.enable()
    for f in range(3):
        s.note("the next bank written, the job sent, then the commit")
        s.program_erasure(**erasure_settings(code, 1 + f % 2 * 17, 9, 0))
        s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        s.write(m.REG_CMD, m.CMD_COMMIT)
        s.settle()
        words = 1 if f % 2 == 0 else 18
        s.job(code, detectors[f + 3], int(flips[f + 3]), flags=flags[f + 3][:words] if words == 1 else flags[f + 3])
        s.program_erasure(**erasure_settings(code, 18, 2))
        s.commit()

    s.note("sliding W 8, C 2, FB 3: commit after the beat that ends window 1")
    code = space_time_bpr1()
    priors = prior_table(code, 0.01, 0.005)
    erasure = erasure_settings(code, 3, 4)
    s.program(code, priors, norm=14, cap=16, threshold=1, mask=0x00FF, sliding=sliding_words(code, 2), erasure=erasure)
    whole = codes.attempt_code(code, 2, 3)
    detectors, flips, flags = erasure_draws(whole, 3, 3, 0.003, 0.01, rng)
    for f in range(len(detectors)):
        s.program_erasure(**erasure_settings(code, 1, 9, 0))
        beats = sliding_beats(code, detectors[f], flags[f], 3)
        tag = s.next_tag()
        cut = (code.rounds + 2) * 4
        send_beats(s, beats[:cut], tag)
        s.write(m.REG_CMD, m.CMD_COMMIT)
        for k in range(cut, len(beats)):
            data, index = beats[k]
            last = k == len(beats) - 1
            s.beat(m.pack_lanes(data), tag, index, last, int(flips[f]) if last else 0)
        s.settle()
        s.job(code, np.zeros((whole.mb, code.z), dtype=np.uint8), flags=np.zeros((whole.rounds, code.z)),
              commit_rounds=2)
        s.drain()
        s.program_erasure(**erasure)
        s.commit()
    assert any(accept_bit(word) and erased_bit(word) for word in s.block.decisions[-2 * len(detectors) :: 2])
    s.drain()
    s.snapshot_windows()
    s.read_erasure_statistics()
    return s


def test_erasure_more_flag_rule_a(rng):
    """A round-0 beat with a new tag in place of a flag beat, in later rounds and in sliding mode."""
    s = start("erasure_more_flag_rule_a")
    code = codes.bb90_window(2)
    flag_beats = 2
    priors = prior_table(code, 0.01, 0.01)
    s.program(code, priors, threshold=6, mask=0x00FF, erasure=erasure_settings(code, flag_beats))
    s.enable()
    detectors, flips, flags = erasure_draws(code, flag_beats, 6, 0.01, 0.05, rng)
    span = code.bpr + flag_beats
    count = code.rounds * span
    for f, cut in enumerate((code.bpr, span + code.bpr + 1, count - 1)):
        s.note(f"new job in place of beat {cut}")
        send_beats(s, sliding_beats(code, detectors[f], flags[f], flag_beats)[:cut], s.next_tag())
        s.job(code, detectors[f + 3], int(flips[f + 3]), flags=flags[f + 3])

    s.note("sliding, W 8, C 2, new job in place of a flag beat of window 1 and of window 0")
    code = space_time_bpr1()
    flag_beats = 3
    s.program(code, prior_table(code, 0.01, 0.005), norm=14, cap=8, threshold=4, mask=0x00FF,
              sliding=sliding_words(code, 2), erasure=erasure_settings(code, flag_beats, 0))
    whole = codes.attempt_code(code, 2, 3)
    detectors, flips, flags = erasure_draws(whole, flag_beats, 4, 0.008, 0.05, rng)
    span = code.bpr + flag_beats
    for f, cut in enumerate(((code.rounds + 1) * span + code.bpr + 2, code.rounds * span - 1)):
        send_beats(s, sliding_beats(code, detectors[f], flags[f], flag_beats)[:cut], s.next_tag())
        s.job(code, detectors[f + 2], int(flips[f + 2]), flags=flags[f + 2], commit_rounds=2)
    s.drain()
    s.snapshot_windows()
    s.read_erasure_statistics()
    return s


# detector-error-model columns


def start_dem(name, build=m.FULL):
    """Sessions of the reduced build carry the note that keeps them there, because a permutation setting means
    another permutation in a network of another size."""
    s = start(name, build)
    if build is m.SMALL:
        s.note("reduced build only")
    return s


@functools.lru_cache(maxsize=None)
def dem_variants():
    return codes.dem_variants()


def variant_description(variant, commit_mask=0, source=(0, 0)):
    perms = [[(int(enable), int(setting), int(mask)) for enable, setting, mask in row] for row in variant.perms]
    return dem.Dem(variant.z_max, variant.nx, perms, commit_mask, source)


def dem_prior_table(variant, p_data, p_meas, prior_max=14):
    """DEM priors in the units of prior_table, from each DEM column's own rate."""
    llr = np.log((1 - np.array([p_data, p_meas])) / np.array([p_data, p_meas]))
    rates = variant.rates(p_data)
    return np.clip(np.round(np.log((1 - rates) / rates) * prior_max / llr.max()), -127, 127).astype(int)


def dem_supports(variant, logicals=None):
    count = len(variant.code.logicals) if logicals is None else logicals
    return variant.supports[:count, : variant.nx]


def program_variant(s, variant, priors, dem_priors, commit_mask=0, source=(0, 0), commit=True, **options):
    description = variant_description(variant, commit_mask, source)
    logicals = options.get("logicals")
    s.program(variant.code, priors, commit=False, **options)
    s.program_dem(description, dem_priors, dem_supports(variant, logicals))
    if commit:
        s.commit()
    return description


def dem_frames(variant, p, frames, rng, p_meas=None):
    """Detectors and logical flips of random frames, the DEM columns in error at their own rates."""
    code = variant.code
    errors = codes.sample_errors(code, p, p / 2 if p_meas is None else p_meas, frames, rng)
    dem_errors = (rng.random((frames, variant.nx)) < variant.rates(p)).astype(np.uint8)
    detectors = (code.syndrome(errors) ^ variant.syndrome(dem_errors)).reshape(frames, code.mb, code.z)
    flips = (code.logical_flips(errors) ^ variant.logical_flips(dem_errors)) @ (1 << np.arange(len(code.logicals)))
    return detectors.astype(np.uint8), flips.astype(np.int64), dem_errors


def dem_round(variant):
    """Round of every DEM column, that of its two data columns."""
    code = variant.code
    rounds = np.zeros(code.nb, dtype=int) if code.column_rounds is None else code.column_rounds
    return rounds[variant.pairs[:, 0] // code.z]


def dem_commit_mask(variant, commit_rounds):
    """DEM columns of the first commit_rounds rounds, checked against commit rule 13."""
    mask = sum(1 << j for j, t in enumerate(dem_round(variant)) if t < commit_rounds)
    description = variant_description(variant, mask)
    rows = commit_rounds * variant.code.bpr
    for j, checks in enumerate(description.column_checks(rows, variant.code.z)):
        assert not checks or (mask >> j) & 1, "DEM commit mask misses a committed column"
    return mask


def dem_attempt_errors(variant, commit_rounds, windows, p, frames, rng):
    """Detectors and logical flips of whole attempts. A DEM error of window w flips the two data columns of
    its pair, C w rounds later in the attempt, so the attempt's stack holds it as circulant errors."""
    code = variant.code
    whole = codes.attempt_code(code, commit_rounds, windows)
    errors = codes.sample_errors(whole, p, p / 2, frames, rng)
    data = int((code.column_kinds() == codes.DATA).sum()) // code.rounds // code.z
    for w in range(windows):
        hits = rng.random((frames, variant.nx)) < variant.rates(p)
        for j in range(variant.nx):
            for column in variant.pairs[j]:
                col, lane = divmod(int(column), code.z)
                target = ((col // data + w * commit_rounds) * data + col % data) * code.z + lane
                errors[hits[:, j], target] ^= 1
    detectors = whole.syndrome(errors).reshape(frames, whole.mb, whole.z).astype(np.uint8)
    flips = whole.logical_flips(errors) @ (1 << np.arange(len(whole.logicals)))
    return detectors, flips.astype(np.int64)


def dem_flags(frames, words, lanes, q, rng):
    """Flag words over every lane of the build, so bits at and above Z reach the DEM source."""
    return (rng.random((frames, words, lanes)) < q).astype(np.uint8)


def window_variant(code, count, seed):
    """DEM variant of a window code, drawn and routed as the variants of codes.dem_variants."""
    rng = np.random.default_rng(seed)
    pairs = codes.draw_dem(code, count, rng)
    factors = rng.uniform(*codes.DEM_RATE_FACTORS, size=count)
    h = code.parity()
    edges = []
    for a, b in pairs:
        checks = np.flatnonzero(h[:, a] ^ h[:, b])
        edges.append([(int(c // code.z), int(c % code.z)) for c in checks])
    supports = np.zeros((len(code.logicals), codes.Z_LIMIT), dtype=np.uint8)
    flat = code.support_matrix()
    supports[:, :count] = flat[:, pairs[:, 0]] ^ flat[:, pairs[:, 1]]
    return codes.DemVariant(code=code, pairs=pairs, factors=factors, edges=edges,
                            perms=codes.route_dem(code, edges), supports=supports)


def random_dem_columns(code, weights, rng, slots):
    """Random DEM columns, one per entry of weights, as lists of checks: at most two DEM edges a check and
    two a block-row for each column, distinct checks per column, and only block-rows with two free slot
    positions. A column gets fewer edges than asked when no check is left for it."""
    room = [r for r in range(code.mb) if len(code.rows[r]) <= slots - dem.SLOTS_PER_ROW]
    load = np.zeros((code.mb, code.z), dtype=int)
    columns = []
    for weight in weights:
        picked = []
        for _ in range(int(weight)):
            free = [(r, i) for r in room for i in range(code.z)
                    if load[r, i] < 2 and (r, i) not in picked and sum(rr == r for rr, _ in picked) < 2]
            if not free:
                break
            r, i = free[int(rng.integers(len(free)))]
            load[r, i] += 1
            picked.append((r, i))
        columns.append(sorted(picked))
    return columns


def small_dem_code(name, mb, nb, z, seed, rounds=1, logicals=3):
    """A reduced-build code with two circulant slots a row, leaving both permutation slot positions free."""
    code = codes.random_code(name, mb, nb, z, 2, seed=seed, logicals=logicals, rounds=rounds, col_weight=3)
    code.check_limits(mb_max=3, nb_max=6, z_max=4, slots=4)
    return code


def osd_ran(bank, detectors):
    """Frames of a window-mode batch that the post-processor takes, decoded with the bank's DEM columns."""
    rows, description = bank.code_rows(), bank.dem()
    options = {"dem": description, "dem_supports": bank.dem_supports()} if description else {}
    priors = {"dem_priors": bank.dem_priors()} if description else {}
    result = m.decoder.decode(rows, bank.nb, bank.z, bank.priors(), detectors, bank.supports(), bank.norm,
                              bank.iter_cap, **options, **priors)
    batch = m.decoder.post_process(rows, bank.nb, bank.z, result, detectors, bank.supports(), bank.osd_k,
                                   bank.osd_order, **options)
    return np.flatnonzero(batch.ran)


def random_setting(network, rng):
    words = [int(rng.integers(1 << 32)) for _ in range(network.word_count)]
    return sum(word << (32 * t) for t, word in enumerate(words)) & ((1 << network.bits) - 1)


def perm_base(r, k):
    return m.REG_PERM_BASE + m.PERM_ROW_BYTES * r + m.PERM_SLOT_BYTES * k


def dem_table_addresses(build):
    """Mapped and unmapped words of the table space, design review row G5."""
    words, halves = build.llr_words, build.support_halves
    mapped = [0x1000, 0x1000 + 64 * (build.nb_max - 1) + 4 * (words - 1), m.REG_LLR_DEM,
              m.REG_LLR_DEM + 4 * (words - 1), 0x2000, 0x2000 + 128 * (build.nb_max - 1) + 8 * 15 + 4 * (halves - 1),
              m.REG_SUPPORT_DEM, m.REG_SUPPORT_DEM + 8 * 15 + 4 * (halves - 1)]
    unmapped = [0x1000 + 64 * build.nb_max, 0x1000 + 64 * 31, 0x17FC, m.REG_LLR_DEM + 4 * words, 0x1840, 0x1FFC,
                0x2000 + 128 * build.nb_max, 0x2FFC, m.REG_SUPPORT_DEM + 128, 0x3080, 0x3FFC]
    if words < 16:
        unmapped += [0x1000 + 4 * words, 0x1000 + 64 * (build.nb_max - 1) + 60, m.REG_LLR_DEM + 60]
    if halves < 2:
        unmapped += [0x2000 + 4, 0x2000 + 128 * (build.nb_max - 1) + 8 * 15 + 4, m.REG_SUPPORT_DEM + 4,
                     m.REG_SUPPORT_DEM + 8 * 15 + 4]
    return mapped, unmapped


def commit_probe(s, delay, busy, active):
    """A STATUS read held delay cycles after the write that starts a commit. The model's commit is over at once,
    so the expected busy and active bank bits come from the commit times the model gives."""
    s.pause(delay)
    s.lines.append(f"R {m.REG_STATUS:04x} {busy << 1 | active << 2:08x} 00000006")


def probe_commit_times(s, label):
    """Four commits of the shadow as it is, each probed once: just before and after the bank switch, and just
    before and after the end of the copy. The tables must be idle."""
    check, copy_cycles = s.block.commit_cycles()
    total = check + copy_cycles
    s.note(f"{label}: check {check} cycles, busy {total} cycles")
    margin = COMMIT_PROBE_MARGIN
    for delay, inside_check, inside_busy in ((check - margin, True, True), (check + margin, False, True),
                                             (total - margin, False, True), (total + margin, False, False)):
        old = s.block.active
        s.write(m.REG_CMD, m.CMD_COMMIT)
        assert s.block.commit_error == 0
        commit_probe(s, delay, int(inside_busy), old if inside_check else 1 - old)
        s.pause(2 * total)
        s.read(m.REG_STATUS, 0x7)


def dem_register_session(name, build, rng):
    s = start_dem(name, build)
    b = build
    halves, setting_words = b.support_halves, b.network.word_count
    dem_words = [m.REG_DEM, m.REG_DEM_SOURCE, m.REG_DEM_COMMIT_MASK, m.REG_DEM_COMMIT_MASK + 4]

    s.note("reset values")
    for addr in [m.REG_ID, m.REG_COMMIT_ERROR] + dem_words:
        s.read(addr)
    for r in range(b.mb_max):
        for k in range(2):
            for word in range(16):
                s.read(perm_base(r, k) + 4 * word)

    s.note("widths")
    for value in (0xFFFFFFFF, 0, 0x5A5A5A5A, 0xA5A5A5A5):
        for addr in dem_words:
            s.write(addr, value)
            s.read(addr)
    for r in range(b.mb_max):
        for k in range(2):
            for word in range(16):
                value = 0xFFFFFFFF if r in (0, b.mb_max - 1) else int(rng.integers(1 << 32))
                s.write(perm_base(r, k) + 4 * word, value)
    for r in range(b.mb_max):
        for k in range(2):
            for word in range(16):
                s.read(perm_base(r, k) + 4 * word)
    assert s.block.read_config(perm_base(0, 0) + 4 * m.PERM_SETTING_WORD) == min(0xFFFFFFFF, (1 << b.network.bits) - 1)

    s.note("unmapped permutation rows and neighbours")
    for r in range(b.mb_max, 8):
        for k in range(2):
            for word in (0, 1, 3, 15):
                s.read(perm_base(r, k) + 4 * word)
                assert s.write(perm_base(r, k) + 4 * word, 0xFFFFFFFF) == 1
    for addr in (0x128, 0x13C, 0x480, 0x7FC, 0xC00, 0xFFC):
        s.read(addr)
        assert s.write(addr, 0xFFFFFFFF) == 1
    for addr in (m.REG_DEM + 1, m.REG_DEM_COMMIT_MASK + 2, 0x803, 0x1801, 0x3002):
        s.read(addr, 0)
        assert s.write(addr, 0xFFFFFFFF) == 1

    s.note("table space")
    mapped, unmapped = dem_table_addresses(b)
    for addr in mapped:
        assert s.write(addr, int(rng.integers(1 << 32))) == 0
    for addr in mapped:
        s.read(addr)
    for addr in unmapped:
        s.read(addr)
        assert s.write(addr, 0xFFFFFFFF) == 1
    for word in range(b.llr_words):
        s.write(m.REG_LLR_DEM + 4 * word, int(rng.integers(1 << 32)))
    for logical in range(m.LOGICALS):
        for half in range(halves):
            s.write(m.REG_SUPPORT_DEM + 8 * logical + 4 * half, int(rng.integers(1 << 32)))
    for word in range(b.llr_words):
        s.read(m.REG_LLR_DEM + 4 * word)
    for logical in range(m.LOGICALS):
        for half in range(halves):
            s.read(m.REG_SUPPORT_DEM + 8 * logical + 4 * half)

    s.note("byte strobes")
    strobed = dem_words + [perm_base(0, 1), perm_base(1, 0) + 4, perm_base(1, 1) + 4 * m.PERM_SETTING_WORD,
                           perm_base(b.mb_max - 1, 0) + 4 * (m.PERM_SETTING_WORD + setting_words - 1),
                           m.REG_LLR_DEM, m.REG_SUPPORT_DEM + 8]
    for addr in strobed:
        for strobes in (0x1, 0x6, 0x8, 0x0):
            s.write_strobed(addr, int(rng.integers(1 << 32)), strobes)
            s.read(addr)

    s.note("a bank with DEM columns for the commit tests")
    code = small_dem_code("regs", 2, 2, 4, seed=61, rounds=2) if b is m.SMALL else codes.random_code(
        "regs", 2, 4, 16, 4, seed=61, logicals=2, rounds=2)
    columns = [[(0, 1), (1, 2)], [(0, 3)], [(1, 0), (1, 1)]]
    description = dem.Dem.from_columns(b.z_max, columns, rows=code.mb, nx=3, commit_mask=0b111)
    for r in range(b.mb_max):
        for k in range(2):
            for word in range(16):
                if s.block.read_config(perm_base(r, k) + 4 * word):
                    s.write(perm_base(r, k) + 4 * word, 0)
    for addr in dem_words:
        s.write(addr, 0)
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    s.program(code, priors, commit=False)
    s.program_dem(description, [5, 6, 7], [[1, 0, 1], [0, 1, 1]])
    s.write(m.REG_IRQ_STATUS, m.IRQ_BITS)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_STATUS, 0x7)

    s.note("refused during a commit")
    kept = [(m.REG_DEM, 1), (perm_base(0, 0), 0), (m.REG_LLR_DEM, 0x7F7F7F7F), (m.REG_DEM_COMMIT_MASK, 0),
            (perm_base(1, 1) + 4 * m.PERM_MASK_WORD, 0xF), (m.REG_SUPPORT_DEM, 0xF), (m.REG_DEM_SOURCE, 0x101),
            (perm_base(0, 1) + 4 * m.PERM_SETTING_WORD, 0x3), (m.REG_DEM_COMMIT_MASK + 4, 1)]
    for first in range(0, len(kept), 3):
        s.write(m.REG_CMD, m.CMD_COMMIT)
        for addr, value in kept[first : first + 3]:
            s.lines.append(f"X {addr:04x} {value:08x}")
        s.lines.append(f"X {m.REG_CMD:04x} {m.CMD_COMMIT:08x}")
        s.pause(200)
        for addr, _ in kept[first : first + 3]:
            s.read(addr)
    s.read(m.REG_IRQ_STATUS, 0x3)

    s.note("commit times")
    probe_commit_times(s, "NX 3, DEM words written")
    s.write(m.REG_DEM, 0)
    probe_commit_times(s, "NX 0, DEM words written")
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_STATUS, 0x7)

    s.note("rules 11 to 13")
    k, lane, column = description.connections(code.mb, code.z)[0][0]
    rule11, rule12, rule13 = (1 << m.CERR_DEM_SLOTS), (1 << m.CERR_DEM_EDGES), (1 << m.CERR_DEM_COMMIT)
    s.write(m.REG_DEM, b.z_max + 1)
    commit_case(s, "rule 11: NX above Z_MAX", rule11)
    s.write(m.REG_DEM, 3)
    s.program_perm(0, 1 - k, (1, *benes.route(b.network, [(lane, column)])))
    commit_case(s, f"rule 12: check (0,{lane}) on DEM column {column} through both slots", rule12)
    s.program_perm(0, 1 - k, description.perms[0][1 - k])
    s.program_sliding(1, 1, (1 << code.nb) - 1)
    s.write(m.REG_DEM_COMMIT_MASK, 0b110 & ~(1 << column))
    commit_case(s, "rule 13: sliding, a committed DEM column left out of the mask", rule13)
    s.write(m.REG_DEM, b.z_max + 1)
    s.program_perm(0, 1 - k, (1, *benes.route(b.network, [(lane, column)])))
    commit_case(s, "rules 11, 12 and 13", rule11 | rule12 | rule13)
    s.write(m.REG_DEM, 0)
    commit_case(s, "NX 0 with the same slots", 0)
    s.write(m.REG_DEM, 3)
    s.program_perm(0, 1 - k, description.perms[0][1 - k])
    s.write(m.REG_DEM_COMMIT_MASK, 0b111)
    commit_case(s, "restored", 0)
    return s


def test_dem_registers(rng):
    return dem_register_session("dem_registers", m.FULL, rng)


def test_dem_registers_small(rng):
    return dem_register_session("dem_registers_small", m.SMALL, rng)


def commit_case(s, label, expected):
    s.note(label)
    s.commit()
    if expected is None:
        assert s.block.commit_error
    else:
        assert s.block.commit_error == expected, (label, hex(s.block.commit_error), hex(expected))
    s.read(m.REG_COMMIT_ERROR)
    s.read(m.REG_STATUS, 0x7)
    s.read(m.REG_IRQ_STATUS, 0x3)
    s.write(m.REG_IRQ_STATUS, 0x3)


def sparse_job(s, code, rng, p=0.01):
    errors = (rng.random(code.n) < p).astype(np.uint8)
    s.job(code, code.syndrome(errors).reshape(code.mb, code.z).astype(np.uint8))


def test_dem_commit_errors(rng):
    s = start_dem("dem_commit_errors")
    b = s.build
    network = b.network
    code = codes.random_code("dem_rules", 4, 6, 8, 4, seed=62, logicals=4, rounds=2)
    priors = rng.integers(4, 14, size=(code.nb, code.z))
    rule11, rule12, rule13 = (1 << m.CERR_DEM_SLOTS), (1 << m.CERR_DEM_EDGES), (1 << m.CERR_DEM_COMMIT)

    # column 0 of weight 6 with two edges in block-row 1, column 5 of weight 0, rows 4 to 7 stale and illegal
    columns = [[(0, 0), (1, 1), (1, 5), (2, 2), (3, 3), (3, 7)], [(0, 4)], [(1, 2), (2, 6)], [(2, 0)], [(3, 1)], []]
    base = dem.Dem.from_columns(b.z_max, columns, rows=code.mb, commit_mask=0b011111)
    wide = (1, random_setting(network, rng), b.lane_mask)
    stale = base.perms + [[wide, wide] for _ in range(code.mb, b.mb_max)]
    base = dem.Dem(b.z_max, 6, stale, base.commit_mask)
    dem_priors = rng.integers(-4, 20, size=6)
    supports = (rng.random((4, 6)) < 0.5).astype(np.uint8)
    s.program(code, priors, threshold=4, sliding=(1, 1, (1 << code.nb) - 1), commit=False)
    s.program_dem(base, dem_priors, supports)
    commit_case(s, "good bank: weight 6 and weight 0 columns, illegal slots at and above MB", 0)
    s.enable()
    for _ in range(6):
        sparse_job(s, code, rng)

    def variant(label, expected, nx=6, commit_mask=base.commit_mask, changes=(), sliding=1, source=(0, 0)):
        perms = [list(row) for row in base.perms]
        for r, k, slot in changes:
            perms[r][k] = slot
        s.program_dem(dem.Dem(b.z_max, nx, perms, commit_mask, source), clear=False)
        s.write_changed(m.REG_SLIDING, sliding | 1 << 4)
        commit_case(s, label, expected)

    def slot(pairs):
        setting, mask = benes.route(network, pairs)
        return (1, setting, mask)

    z = code.z
    cases = [
        ("rule 11: NX above Z_MAX", rule11, dict(nx=b.z_max + 1)),
        ("rule 11: mask bit at Z", rule11,
         dict(changes=[(0, 1, (1, base.perms[0][1][1], base.perms[0][1][2] | 1 << z))])),
        ("rule 11: a connected column at NX, which needs no commit mask bit", rule11,
         dict(nx=5, commit_mask=0x0F, changes=[(0, 1, slot([(1, 5)]))])),
        ("rule 12: one check to one column through both slots", rule12,
         dict(changes=[(2, 0, slot([(0, 3)])), (2, 1, slot([(0, 3)]))])),
        ("rule 12: a column of weight 7", rule12,
         dict(changes=[(2, 0, slot([(2, 0), (6, 2), (0, 3)])), (2, 1, slot([(4, 0)]))])),
        ("rules 11 and 12: a connected column at NX of weight 7", rule11 | rule12,
         dict(nx=4, commit_mask=0x0F, changes=[(r, 1, slot([(r + 1, 4)])) for r in range(4)]
              + [(r, 0, slot([(7, 4)])) for r in range(3)])),
        ("rule 12 allows weight 0, rule 13 ignores mask bits at and above NX", 0, dict(commit_mask=0xFFFF_FF1F)),
        ("rule 13: committed row, column not in the mask", rule13, dict(commit_mask=0b011110)),
        ("rule 13 not checked with the sliding enable clear", 0, dict(commit_mask=0, sliding=0)),
        ("rules 11, 12 and 13 together", rule11 | rule12 | rule13,
         dict(nx=5, commit_mask=0b011100, changes=[(2, 0, slot([(0, 3)])), (2, 1, slot([(0, 3), (5, 5)]))])),
    ]
    for label, expected, options in cases:
        variant(label, expected, **options)
        variant("restored", 0)
        sparse_job(s, code, rng)

    s.note("rules 11 to 13 with other rules")
    s.write(m.REG_DECODE, 12 | 0 << 8 | 4 << 16)
    variant("rules 6, 11 and 13", rule11 | rule13 | 1 << m.CERR_ITER_CAP, nx=70, commit_mask=0)
    s.write(m.REG_DECODE, 12 | 32 << 8 | 4 << 16)
    s.write(m.REG_ERASURE, 1)
    variant("rule 10 with the DEM source, and rule 12", 1 << m.CERR_ERASURE | rule12, source=(1, 2),
            changes=[(2, 0, slot([(0, 3)])), (2, 1, slot([(0, 3)]))])
    variant("DEM source at the last flag word", 0, source=(1, 1))
    variant("rule 10 fails with the DEM source only", 1 << m.CERR_ERASURE, source=(1, 7))
    variant("NX 0: rule 10 ignores the DEM source", 0, nx=0, source=(1, 7))
    s.write(m.REG_ERASURE, 0xFFFF_0000)

    s.note("NX 0: rules 11 to 13 ignore the DEM fields")
    for r in range(code.mb):
        s.program_perm(r, 1, (1, random_setting(network, rng), b.lane_mask))
    s.write(m.REG_DEM, 0)
    s.write(m.REG_DEM_COMMIT_MASK, 0)
    commit_case(s, "NX 0 with every rule of the DEM columns broken", 0)
    for _ in range(4):
        sparse_job(s, code, rng)
    s.write(m.REG_DEM, 1)
    commit_case(s, "NX 1 with the same slots", None)
    s.read(m.REG_STATUS, 0x7)
    s.snapshot()
    return s


def test_dem_off(rng):
    """Design review row G2: NX 0 written alone, the enables set and a stale circulant left in an enabled position."""
    s = start_dem("dem_off")
    b = s.build
    code = codes.random_code("dem_off", 4, 24, 16, 8, seed=63, logicals=4)
    narrow = codes.QcCode("dem_off", 16, 16, [[(c, sh) for c, sh in row if c < 16] for row in code.rows])
    narrow.logicals, narrow.kinds = code.logicals[:, :16], code.kinds[:16]
    wide = codes.QcCode("dem_off", 16, 24, narrow.rows)
    wide.logicals, wide.kinds = code.logicals, code.kinds
    priors = rng.integers(3, 12, size=(24, 16))
    columns = random_dem_columns(narrow, rng.integers(1, 7, size=8), rng, b.slots)
    description = dem.Dem.from_columns(b.z_max, columns, rows=4)
    for r in range(4):
        description.perms[r][0] = (1,) + tuple(description.perms[r][0][1:])
    dem_priors = rng.integers(1, 10, size=8)
    supports = (rng.random((4, 8)) < 0.4).astype(np.uint8)
    stale = b.slots - 2

    def jobs(target, count, p=0.004):
        for _ in range(count):
            errors = (rng.random(narrow.n) < p).astype(np.uint8)
            detectors = narrow.syndrome(errors).reshape(narrow.mb, narrow.z).astype(np.uint8)
            s.job(target, detectors, int(narrow.logical_flips(errors)[0] @ (1 << np.arange(4))))

    s.note("NB 16, NX 8, block-column 20 left valid in slot position 10 of every block-row")
    s.program(narrow, priors[:16], threshold=4, commit=False)
    for r in range(4):
        s.write(m.REG_SLOT_BASE + 4 * (16 * r + stale), r | 20 << 8 | 1 << 16)
    s.program_dem(description, dem_priors, supports)
    commit_case(s, "NX 8", 0)
    s.enable()
    jobs(narrow, 6)

    s.note("NX 0 written alone: the positions stay empty and rule 2 ignores them")
    s.write(m.REG_DEM, 0)
    commit_case(s, "NX 0", 0)
    jobs(narrow, 8)
    assert s.block.banks[s.block.active].code_rows() == narrow.rows

    s.note("NB 24: block-column 20 exists and is still not connected")
    s.write(m.REG_GEOMETRY, 4 | 24 << 4 | 16 << 9 | 1 << 16 | 4 << 20)
    for col in range(16, 24):
        for word in range(4):
            s.write(m.REG_LLR_BASE + 64 * col + 4 * word,
                    sum((int(priors[col, 4 * word + i]) & 0xFF) << (8 * i) for i in range(4)))
        for logical in range(4):
            s.write(m.REG_SUPPORT_BASE + 128 * col + 8 * logical, m.pack_lanes(code.logicals[logical, col]))
    commit_case(s, "NB 24 with NX 0", 0)
    assert s.block.banks[s.block.active].code_rows() == narrow.rows
    jobs(wide, 8)
    s.note("the enables cleared: position 10 is a circulant slot again")
    for r in range(4):
        s.program_perm(r, 0, (0,) + tuple(description.perms[r][0][1:]))
    commit_case(s, "enables clear", 0)
    assert all((20, r) in row for r, row in enumerate(s.block.banks[s.block.active].code_rows()))
    jobs(wide, 6)
    s.snapshot()
    return s


def test_dem_table_copy(rng):
    """Design review row G1: the DEM words written at NX 0 reach both banks, then NX 8 is written alone."""
    s = start_dem("dem_table_copy")
    b = s.build
    code = codes.random_code("dem_copy", 4, 8, 16, 6, seed=64, logicals=4)
    priors = rng.integers(4, 12, size=(code.nb, code.z))
    columns = random_dem_columns(code, rng.integers(2, 5, size=8), rng, b.slots)
    description = dem.Dem.from_columns(b.z_max, columns, rows=code.mb)
    dem_priors = [3, -2, 6, 1, 9, 2, -1, 4]
    supports = (rng.random((4, 8)) < 0.5).astype(np.uint8)
    s.program(code, priors, threshold=2)
    probe_commit_times(s, "no DEM word written since reset: the copy keeps its length")
    s.program_dem(dem.Dem(b.z_max, 0, description.perms), dem_priors, supports)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    probe_commit_times(s, "NX 0 after the DEM words were written")
    s.enable()
    for _ in range(3):
        s.job(code, (rng.random((code.mb, code.z)) < 0.05).astype(np.uint8))
    s.drain()
    s.note("the shadow holds the DEM words after the copy")
    for word in range(2):
        s.read(m.REG_LLR_DEM + 4 * word)
    for logical in range(4):
        s.read(m.REG_SUPPORT_DEM + 8 * logical)

    s.note("NX 8 written alone")
    s.write(m.REG_DEM, 8)
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    h_dem = description.parity(code.mb, code.z).astype(np.uint8)
    for j in range(8):
        errors = np.zeros(8, dtype=np.uint8)
        errors[j] = 1
        s.job(code, (h_dem @ errors % 2).reshape(code.mb, code.z).astype(np.uint8))
    s.note("zero syndrome: the negative DEM priors decide")
    s.job(code, np.zeros((code.mb, code.z), dtype=np.uint8))
    for _ in range(6):
        errors = (rng.random(code.n) < 0.01).astype(np.uint8)
        dem_errors = (rng.random(8) < 0.2).astype(np.uint8)
        detectors = (code.syndrome(errors)[0] ^ (h_dem @ dem_errors % 2)).reshape(code.mb, code.z)
        s.job(code, detectors.astype(np.uint8))
    s.note("both banks hold the DEM words: commit back and forth")
    s.write(m.REG_THRESHOLD, 5)
    s.commit()
    s.job(code, np.zeros((code.mb, code.z), dtype=np.uint8))
    s.job(code, (h_dem[:, 2] ^ h_dem[:, 5]).reshape(code.mb, code.z).astype(np.uint8))
    s.snapshot()
    return s


def tiny_code(name, z, nb, rows, rounds=1, logicals=1, support=None):
    code = codes.QcCode(name, z, nb, rows, rounds=rounds)
    code.kinds = np.full(nb, codes.DATA, dtype=np.uint8)
    code.logicals = np.zeros((logicals, nb, z), dtype=np.uint8) if support is None else np.asarray(support, np.uint8)
    return code


def identity_slot(mask):
    return (1, 0, mask)


OFF = (0, 0, 0)


def program_tiny(s, code, priors, description, dem_priors, supports, **options):
    s.program(code, np.broadcast_to(priors, (code.nb, code.z)), commit=False, **options)
    s.program_dem(description, dem_priors, supports)
    s.commit()
    assert s.block.commit_error == 0, hex(s.block.commit_error)
    s.read(m.REG_COMMIT_ERROR)


def random_detectors(code, count, p, rng, rows=None):
    rows = code.mb if rows is None else rows
    return (rng.random((count, rows, code.z)) < p).astype(np.uint8)


def test_dem_masked_lane(rng):
    """Design review row D1: the lane mask gates the checks, the convergence parity, the sweep and the carry."""
    s = start_dem("dem_masked_lane", m.SMALL)
    rows = [[(0, 0), (1, 0)], [(0, 1), (1, 3)]]
    code = tiny_code("d1", 4, 2, rows, rounds=2)
    description = dem.Dem(4, 2, [[identity_slot(0b0010), OFF], [identity_slot(0b0001), OFF]])
    s.note("window mode: DEM column 1 in error, then random detectors")
    program_tiny(s, code, 20, description, [2, 2], [[0, 1]], threshold=0)
    s.enable()
    one = np.zeros((2, 4), dtype=np.uint8)
    one[0, 1] = 1
    s.job(code, one, 1)
    s.job(code, one)
    other = np.zeros((2, 4), dtype=np.uint8)
    other[1, 0] = 1
    s.job(code, other)
    s.job(code, one ^ other, 1)
    for detectors in random_detectors(code, 12, 0.2, rng):
        s.job(code, detectors)
    s.note("iteration cap 1: the check-only sweep")
    program_tiny(s, code, 20, description, [2, 2], [[0, 1]], threshold=0, cap=1)
    s.job(code, one, 1)
    for detectors in random_detectors(code, 6, 0.2, rng):
        s.job(code, detectors)

    s.note("sliding mode, C 1: DEM column 1 committed, its error in different windows")
    sliding = dem.Dem(4, 2, description.perms, commit_mask=0b10)
    program_tiny(s, code, 20, sliding, [2, 2], [[0, 1]], threshold=0, sliding=(1, 1, 0b11))
    for windows in (1, 2, 3, 4):
        for at in range(windows + 1):
            detectors = np.zeros((windows + 1, 4), dtype=np.uint8)
            detectors[at, 1] = 1
            s.job(code, detectors, 1 if at < windows else 0)
    for windows in (2, 3, 5):
        for detectors in random_detectors(code, 3, 0.15, rng, rows=windows + 1):
            s.job(code, detectors)
    s.note("both DEM columns committed, OSD on")
    both = dem.Dem(4, 2, description.perms, commit_mask=0b11)
    program_tiny(s, code, 20, both, [2, 9], [[1, 1]], threshold=0, sliding=(1, 1, 0b11), cap=2,
                 osd=osd_settings(k=6))
    for windows in (1, 2, 4):
        for detectors in random_detectors(code, 4, 0.2, rng, rows=windows + 1):
            s.job(code, detectors)
    s.drain()
    s.snapshot_windows()
    s.read_osd_statistics()
    return s


def d2_parts(dem_prior=10):
    """Design review row D2: Z 3, NX 4, DEM column 3 on check (0,2) and in the support of logical 0."""
    network = benes.Network(4)
    setting, mask = benes.route(network, [(2, 3)])
    code = tiny_code("d2", 3, 2, [[(0, 0), (1, 0)]])
    return code, network, (1, setting, mask), [100, 100, 100, dem_prior]


def test_dem_lanes_above_z(rng):
    """Design review row D2: a DEM column at a lane at or above Z in a support, erased and an OSD candidate."""
    s = start_dem("dem_lanes_above_z", m.SMALL)
    code, network, slot, dem_priors = d2_parts()
    description = dem.Dem(4, 4, [[slot, OFF]])
    s.note("in the support of logical 0")
    program_tiny(s, code, 100, description, dem_priors, [[0, 0, 0, 1]], threshold=0)
    s.enable()
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8), 1)
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8))
    for detectors in random_detectors(code, 6, 0.4, rng):
        s.job(code, detectors)
    s.note("the DEM column at lane 2 and the one at lane 3 both in the support")
    program_tiny(s, code, 100, description, [100, 100, 3, 10], [[0, 0, 1, 1]], threshold=0)
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8))

    s.note("erased through the DEM source, and the same flag ignored by a block-column")
    erased = dem.Dem(4, 4, [[slot, OFF]], source=(1, 0))
    program_tiny(s, code, 100, erased, dem_priors, [[0, 0, 0, 1]], threshold=0,
                 erasure=dict(flag_beats=1, prior=0, limit=0, sources=[(0, 0), (0, 0)]))
    flags = np.zeros((1, 4), dtype=np.uint8)
    flags[0, 3] = 1
    zero = np.zeros((1, 3), dtype=np.uint8)
    s.job(code, zero, flags=flags)
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8), 1, flags=flags)
    s.job(code, zero, flags=np.zeros((1, 4), dtype=np.uint8))
    for lane in range(4):
        word = np.zeros((1, 4), dtype=np.uint8)
        word[0, lane] = 1
        s.job(code, zero, flags=word)
    ignored = dem.Dem(4, 4, [[slot, OFF]], source=(0, 0))
    program_tiny(s, code, 100, ignored, dem_priors, [[0, 0, 0, 1]], threshold=0,
                 erasure=dict(flag_beats=1, prior=0, limit=0, sources=[(1, 0), (1, 0)]))
    s.job(code, zero, flags=flags)
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8), 1, flags=flags)
    s.read_erasure_statistics()

    s.note("an OSD candidate: cap 2, DEM prior 40")
    s.write(m.REG_ERASURE, 0xFFFF_0000)
    s.write(m.REG_ERASURE_SOURCE_BASE, 0)
    s.write(m.REG_ERASURE_SOURCE_BASE + 4, 0)
    osd_priors = d2_parts(40)[3]
    program_tiny(s, code, 100, description, osd_priors, [[0, 0, 0, 1]], threshold=0, cap=2, osd=osd_settings(k=6))
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8), 1)
    s.job(code, np.array([[0, 0, 1]], dtype=np.uint8))
    for detectors in random_detectors(code, 6, 0.4, rng):
        s.job(code, detectors)
    s.snapshot_erasure()
    return s


def test_dem_stale_rows(rng):
    """Design review row D4: slots of block-row 2 stay enabled when MB is set to 2, and an OSD run has DEM column 0,
    which then has no edge, as a dependent candidate."""
    s = start_dem("dem_stale_rows")
    b = s.build
    rows = [[(0, 0), (1, 1)], [(0, 2), (1, 0)]]
    live = (1, *benes.route(b.network, [(2, 1)]))
    stale = (1, 0, 0b0010)
    three = tiny_code("d4_mb3", 4, 2, rows + [[(0, 1), (1, 3)]], rounds=3, support=np.ones((1, 2, 4)))
    two = tiny_code("d4_mb2", 4, 2, rows, rounds=2, support=np.ones((1, 2, 4)))

    s.note("MB 3, block-row 2 connects DEM column 1 at check (2,1)")
    program_tiny(s, three, 6, dem.Dem(64, 2, [[live, OFF], [OFF, OFF], [stale, OFF]]), [1, 5], [[1, 1]],
                 threshold=0, cap=3)
    s.enable()
    for detectors in random_detectors(three, 6, 0.3, rng):
        s.job(three, detectors)

    s.note("MB 2 with block-row 2 left enabled, and an illegal slot added there")
    s.write(m.REG_GEOMETRY, 2 | 2 << 4 | 4 << 9 | 2 << 16 | 1 << 20)
    s.program_perm(2, 1, (1, 0, b.lane_mask))
    s.commit()
    s.read(m.REG_COMMIT_ERROR)
    assert s.block.commit_error == 0
    for detectors in random_detectors(two, 8, 0.3, rng):
        s.job(two, detectors)

    s.note("OSD on: DEM column 0 has no edge and the lowest reliability")
    s.program_osd(osd_settings(k=10))
    s.commit()
    detectors = random_detectors(two, 400, 0.3, rng)
    for f in pick(osd_ran(s.block.banks[s.block.active], detectors), 12):
        s.job(two, detectors[f])
    s.note("K 32 against NB x Z + NX = 10 candidates")
    s.program_osd(osd_settings(k=32))
    s.commit()
    detectors = random_detectors(two, 200, 0.3, rng)
    for f in pick(osd_ran(s.block.banks[s.block.active], detectors), 6):
        s.job(two, detectors[f])
    for detectors in random_detectors(two, 4, 0.3, rng):
        s.job(two, detectors)
    s.snapshot_osd()
    return s


def test_dem_slots(rng):
    """Both permutation slots of a block-row on one DEM column, weight 6 and weight 0 columns."""
    s = start_dem("dem_slots", m.SMALL)
    network = benes.Network(4)
    setting, mask = benes.route(network, [(1, 0)])
    one_row = tiny_code("both", 4, 2, [[(0, 0), (1, 0)]])
    s.note("DEM column 0 on check 0 through slot 0 and on check 1 through slot 1, prior 120")
    description = dem.Dem(4, 1, [[identity_slot(0b0001), (1, setting, mask)]])
    program_tiny(s, one_row, 100, description, [120], [[1]], threshold=0, cap=1)
    s.enable()
    s.job(one_row, np.array([[0, 1, 0, 0]], dtype=np.uint8))
    s.job(one_row, np.array([[1, 1, 0, 0]], dtype=np.uint8))
    s.job(one_row, np.array([[1, 0, 0, 0]], dtype=np.uint8))
    program_tiny(s, one_row, 100, description, [-120], [[1]], threshold=0, cap=4)
    for detectors in random_detectors(one_row, 8, 0.3, rng):
        s.job(one_row, detectors)

    s.note("a weight 6 column and a weight 0 column over three block-rows")
    rows = [[(0, 0), (1, 1)], [(0, 1), (1, 2)], [(0, 3), (1, 0)]]
    three = tiny_code("six", 4, 2, rows, rounds=3, support=np.zeros((1, 2, 4)))
    six = [(0, 0), (0, 1), (1, 2), (1, 3), (2, 0), (2, 2)]
    description = dem.Dem.from_columns(4, [six, []], rows=3)
    syndrome = description.parity(3, 4)[:, 0].reshape(3, 4).astype(np.uint8)
    zero = np.zeros((3, 4), dtype=np.uint8)
    for dem_priors in ([2, 7], [2, -5], [2, 0]):
        program_tiny(s, three, 30, description, dem_priors, [[0, 1]], threshold=0, cap=10)
        s.job(three, syndrome)
        s.job(three, zero)
        for detectors in random_detectors(three, 4, 0.2, rng):
            s.job(three, detectors)
    s.note("OSD ties: a DEM column and a circulant column of equal reliability on one check")
    lone = tiny_code("tie", 4, 1, [[(0, 0)]], support=np.array([[[1, 0, 0, 0]]]))
    description = dem.Dem(4, 1, [[identity_slot(0b0001), OFF]])
    check = np.array([[1, 0, 0, 0]], dtype=np.uint8)
    for order in (0, 4):
        program_tiny(s, lone, 9, description, [9], [[0]], threshold=0, cap=2, osd=osd_settings(k=6, order=order))
        assert len(osd_ran(s.block.banks[s.block.active], check[None])) == 1
        s.job(lone, check)
        s.job(lone, check, 1)
    s.note("weight 6 with both slots of every block-row, OSD on")
    pairs = [[(0, 0), (0, 3), (1, 1), (1, 2), (2, 1), (2, 3)], [(0, 1), (1, 0), (2, 2)], [(0, 2), (1, 3)], []]
    description = dem.Dem.from_columns(4, pairs, rows=3)
    program_tiny(s, three, 12, description, [4, 3, 6, 1], [[1, 0, 1, 1]], threshold=0, cap=3,
                 osd=osd_settings(k=6, order=2))
    for detectors in random_detectors(three, 16, 0.25, rng):
        s.job(three, detectors)
    s.snapshot_osd()
    return s


def dem_window_variant():
    code = codes.toric_window(4, 4, 6)
    code.check_limits()
    return window_variant(code, 16, seed=71)


def test_dem_sliding(rng):
    """Middle windows commit the DEM columns of their first C rounds: confidence, parities, OSD correction,
    erased count and carry."""
    s = start_dem("dem_sliding")
    variant = dem_window_variant()
    code = variant.code
    priors = prior_table(code, 0.01, 0.005)
    dem_priors = dem_prior_table(variant, 0.01, 0.005)
    first = True
    for commit_rounds, osd, chains in ((1, None, (0, 1, 3)), (2, osd_settings(k=24, threshold=2), (0, 1, 2))):
        mask = dem_commit_mask(variant, commit_rounds)
        s.note(f"{code.name} with {variant.nx} DEM columns: C {commit_rounds}, DEM commit mask {mask:#x}, "
               f"OSD {'on' if osd else 'off'}")
        program_variant(s, variant, priors, dem_priors, commit_mask=mask, norm=14, threshold=4, mask=0x0003,
                        sliding=sliding_words(code, commit_rounds), osd=osd, cap=16 if osd else 32)
        if first:
            s.enable()
            first = False
        for k in chains:
            for p in (0.006, 0.02):
                detectors, flips = dem_attempt_errors(variant, commit_rounds, k + 1, p, 1, rng)
                s.job(code, detectors[0], int(flips[0]), commit_rounds=commit_rounds)
    s.drain()
    s.snapshot_windows()
    s.read_osd_statistics()

    s.note("a DEM column left out of the commit mask is decided by the final window only")
    mask = dem_commit_mask(variant, 1)
    later = [j for j, t in enumerate(dem_round(variant)) if t >= 1]
    program_variant(s, variant, priors, dem_priors, commit_mask=mask | 1 << later[-1] if later else mask, norm=14,
                    threshold=4, mask=0x0003, sliding=sliding_words(code, 1))
    for k in (1, 2):
        detectors, flips = dem_attempt_errors(variant, 1, k + 1, 0.015, 1, rng)
        s.job(code, detectors[0], int(flips[0]))

    s.note("erasures: DEM source on a flag word of its own, FB 2")
    flag_beats = 2
    source = (1, code.rounds * flag_beats - 1)
    program_variant(s, variant, priors, dem_priors, commit_mask=mask, source=source, norm=14, threshold=4,
                    mask=0x0003, sliding=sliding_words(code, 1), osd=osd_settings(k=16),
                    erasure=erasure_settings(code, flag_beats, 1))
    for k in (0, 1, 2):
        detectors, flips = dem_attempt_errors(variant, 1, k + 1, 0.01, 2, rng)
        flags = dem_flags(2, (code.rounds + k) * flag_beats, 64, 0.04, rng)
        for f in range(2):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
    s.drain()
    s.snapshot_windows()
    s.read_osd_statistics()
    s.read_erasure_statistics()
    return s


def test_dem_erasure(rng):
    """The DEM erasure source: DEM columns at lanes below and above Z, counted in the job and the limit."""
    s = start_dem("dem_erasure")
    variant = dem_variants()["bb144"]
    code = variant.code
    priors = prior_table(code, 0.01, 0.01)
    dem_priors = dem_prior_table(variant, 0.01, 0.01)
    first = True
    for flag_beats, prior, q, limit in ((1, 0, 0.03, m.ERASED_MAX), (2, 2, 0.02, m.ERASED_MAX), (2, 0, 0.02, 3)):
        word = flag_beats - 1
        s.note(f"FB {flag_beats}, DEM source word {word}, erasure prior {prior}, limit {limit}")
        program_variant(s, variant, priors, dem_priors, source=(1, word), threshold=6, mask=0x00FF,
                        erasure=erasure_settings(code, flag_beats, prior, limit))
        if first:
            s.enable()
            first = False
        detectors, flips, _ = dem_frames(variant, 0.01, 8, rng)
        flags = dem_flags(8, flag_beats, 64, q, rng)
        for f in range(8):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        for lane in (0, code.z - 1, code.z, variant.nx - 1, variant.nx, 63):
            flags = np.zeros((flag_beats, 64), dtype=np.uint8)
            flags[word, lane] = 1
            s.job(code, np.zeros((code.mb, code.z), dtype=np.uint8), flags=flags)
    s.note("the DEM source disabled: the same flags erase nothing in the DEM block-column")
    program_variant(s, variant, priors, dem_priors, source=(0, 0), threshold=6, mask=0x00FF,
                    erasure=erasure_settings(code, 1, 0))
    for lane in (code.z, 20):
        flags = np.zeros((1, 64), dtype=np.uint8)
        flags[0, lane] = 1
        s.job(code, np.zeros((code.mb, code.z), dtype=np.uint8), flags=flags)
    s.snapshot_erasure()
    return s


def test_dem_zero(rng):
    """Iteration zero: every active prior non-negative, DEM priors included, and no erased column."""
    s = start_dem("dem_zero")
    variant = dem_variants()["bb144"]
    code = variant.code
    priors = prior_table(code, 0.01, 0.01)
    dem_priors = dem_prior_table(variant, 0.01, 0.01)
    zero = np.zeros((code.mb, code.z), dtype=np.uint8)
    program_variant(s, variant, priors, dem_priors, threshold=10, mask=0x00FF)
    s.enable()
    s.job(code, zero)
    s.job(code, zero, 0x0001)
    s.note("a prior of -1 in a DEM column below NX, then -128")
    for value in (-1, -128, 0):
        low = dem_priors.copy()
        low[5] = value
        s.program_dem_priors(low)
        s.commit()
        s.job(code, zero)
        s.job(code, zero, 0x0100)
    s.note("negative priors at and above NX are not read")
    s.program_dem_priors(list(dem_priors) + [-7] * (64 - variant.nx))
    s.commit()
    s.job(code, zero)
    s.note("a negative prior in the last DEM column")
    low = dem_priors.copy()
    low[-1] = -3
    s.program_dem_priors(low)
    s.commit()
    s.job(code, zero)
    s.program_dem_priors(dem_priors)

    s.note("an erased DEM column, and flags at and above NX")
    program_variant(s, variant, priors, dem_priors, source=(1, 0), threshold=10, mask=0x00FF,
                    erasure=erasure_settings(code, 1, 3))
    for lane in (0, variant.nx - 1, variant.nx, 63):
        flags = np.zeros((1, 64), dtype=np.uint8)
        flags[0, lane] = 1
        s.job(code, zero, flags=flags)
    s.job(code, zero, flags=np.zeros((1, 64), dtype=np.uint8))

    s.note("Z 64, NX 64, FB 3: the DEM source on flag words 2 and 0, limit 2")
    code = full_dem_code()
    zero = np.zeros((code.mb, code.z), dtype=np.uint8)
    columns = dem.Dem.from_columns(64, random_dem_columns(code, [3] * 64, rng, m.FULL.slots), rows=code.mb)
    priors = rng.integers(8, 17, size=(code.nb, code.z))
    s.program(code, priors, threshold=3, logicals=2, commit=False,
              erasure=dict(flag_beats=3, prior=1, limit=2, sources=[(0, 0)] * code.nb))
    s.program_dem(dem.Dem(64, 64, columns.perms), rng.integers(6, 18, size=64),
                  (rng.random((2, 64)) < 0.1).astype(np.uint8))
    for word in (2, 0):
        s.write(m.REG_DEM_SOURCE, 1 | word << 8)
        s.commit()
        for lanes in ((0,), (63,), (1, 2), (5, 6, 7), ()):
            flags = np.zeros((3, 64), dtype=np.uint8)
            flags[word, list(lanes)] = 1
            s.job(code, zero, flags=flags)
    s.snapshot_erasure()
    return s


def test_dem_code_switch(rng):
    """Commits between a bank with NX 0 and one with NX > 0, one of them while a job of the old bank is open."""
    s = start_dem("dem_code_switch")
    variant = dem_variants()["hgp16"]
    dem_code = variant.code
    plain = codes.gross_code()
    plain_priors = prior_table(plain, 0.01, 0.01)
    priors = prior_table(dem_code, 0.01, 0.01)
    dem_priors = dem_prior_table(variant, 0.01, 0.01)
    s.program(plain, plain_priors, threshold=8)
    s.enable()
    random_jobs(s, plain, plain_priors, 2, [0.02], rng)

    def dem_jobs(count):
        detectors, flips, _ = dem_frames(variant, 0.01, count, rng)
        for f in range(count):
            s.job(dem_code, detectors[f], int(flips[f]))

    s.note("commit to NX 64 while the last jobs of the NX 0 bank decode")
    program_variant(s, variant, priors, dem_priors, threshold=8)
    dem_jobs(3)

    def open_job(code, detectors, rest, then):
        raw = m.raw_beats(detectors, code.bpr)
        tag = s.next_tag()
        for k in range(3):
            s.beat(m.pack_lanes(raw[k]), tag, 0, False)
        then()
        for k in range(3, code.mb):
            last = k == code.mb - 1
            s.beat(m.pack_lanes(raw[k]), tag, 0, last, 0x5A5A if last else 0)
        s.settle()
        rest()

    s.note("a job of the NX 64 bank open while NX 0 is committed: it keeps its bank")

    def to_plain():
        s.program(plain, plain_priors, threshold=8, commit=False)
        s.program_dem(dem.Dem(64, 0, variant_description(variant).perms))
        s.write(m.REG_CMD, m.CMD_COMMIT)
        s.write(m.REG_DEM, 5)
        s.write(m.REG_CMD, m.CMD_COMMIT)
        for _ in range(12):
            s.read(m.REG_ID)
        s.read(m.REG_STATUS, 0x7)

    detectors, _, _ = dem_frames(variant, 0.01, 1, rng)
    open_job(dem_code, detectors[0], lambda: random_jobs(s, plain, plain_priors, 3, [0.01], rng), to_plain)

    s.note("a job of the NX 0 bank open while NX 64 is committed")

    def to_dem():
        program_variant(s, variant, priors, dem_priors, threshold=6, commit=False)
        s.write(m.REG_CMD, m.CMD_COMMIT)
        for _ in range(24):
            s.read(m.REG_ID)
        s.read(m.REG_STATUS, 0x7)

    detectors, _ = error_syndromes(plain, 0.01, 1, rng)
    open_job(plain, detectors[0], lambda: dem_jobs(3), to_dem)
    s.read(m.REG_STATUS, 0x7)
    s.read(m.REG_DEM)
    s.snapshot()
    return s


def test_dem_codes(rng):
    """The DEM variants of bb144 and hgp16 in window mode, with OSD and with erasures."""
    s = start_dem("dem_codes")
    first = True
    for name, rates in (("bb144", (0.005, 0.01, 0.02)), ("hgp16", (0.005, 0.01, 0.015))):
        variant = dem_variants()[name]
        code = variant.code
        priors = prior_table(code, 0.01, 0.01)
        dem_priors = dem_prior_table(variant, 0.01, 0.01)
        s.note(f"{variant.name}: NX {variant.nx}, window mode")
        program_variant(s, variant, priors, dem_priors, threshold=8, mask=0x00FF, norm=14)
        if first:
            s.enable()
            first = False
        for p in rates:
            detectors, flips, _ = dem_frames(variant, p, 6, rng)
            for f in range(6):
                s.job(code, detectors[f], int(flips[f]))
        s.snapshot()

        s.note(f"{variant.name}: OSD, K 32, L 4, cap 8")
        program_variant(s, variant, priors, dem_priors, threshold=8, mask=0x00FF, norm=14, cap=8,
                        osd=osd_settings(k=32, threshold=4))
        detectors, flips, _ = dem_frames(variant, rates[-1] * 1.5, 120, rng)
        for f in pick(osd_ran(s.block.banks[s.block.active], detectors), 8):
            s.job(code, detectors[f], int(flips[f]))
        for f in range(4):
            s.job(code, detectors[f], int(flips[f]))
        s.snapshot_osd()

        s.note(f"{variant.name}: erasures, FB 1, DEM source word 0")
        program_variant(s, variant, priors, dem_priors, source=(1, 0), threshold=8, mask=0x00FF, norm=14,
                        osd=osd_settings(k=16), erasure=erasure_settings(code, 1, 1))
        detectors, flips, _ = dem_frames(variant, rates[1], 8, rng)
        flags = dem_flags(8, 1, 64, 0.03, rng)
        for f in range(8):
            s.job(code, detectors[f], int(flips[f]), flags=flags[f])
        s.snapshot_erasure()
        s.program_osd(None)
        s.program_erasure(0)
    return s


def small_dem_plan(rng):
    """Reduced-build codes with random DEM columns: (code, description, DEM priors, DEM supports, sliding C)."""
    plans = []
    for index, (mb, nb, z, rounds, nx) in enumerate(((2, 3, 4, 1, 4), (3, 4, 3, 1, 4), (3, 6, 4, 3, 3),
                                                     (3, 5, 2, 3, 2))):
        code = small_dem_code(f"small_dem{index}", mb, nb, z, seed=80 + index, rounds=rounds)
        columns = random_dem_columns(code, rng.integers(1, 5, size=nx), rng, m.SMALL.slots)
        mask = 0
        for j, checks in enumerate(columns):
            if any(r < code.bpr for r, _ in checks):
                mask |= 1 << j
        description = dem.Dem.from_columns(4, columns, rows=mb, nx=nx, commit_mask=mask)
        assert not description.rule_errors(mb, z, code.bpr if rounds > 1 else None)
        plans.append((code, description, rng.integers(-2, 12, size=nx), (rng.random((3, nx)) < 0.5).astype(np.uint8),
                      1 if rounds > 1 else 0))
    return plans


def test_dem_small(rng):
    """Random DEM columns in the reduced build: window and sliding mode, OSD and erasures."""
    s = start_dem("dem_small", m.SMALL)
    first = True
    for code, description, dem_priors, supports, commit_rounds in small_dem_plan(rng):
        priors = rng.integers(-1, 14, size=(code.nb, code.z))
        sliding = (1, 1, codes.required_mask(code, 1)) if commit_rounds else (0, 0, 0)
        for osd, flag_beats in ((None, 0), (osd_settings(k=6, order=int(rng.integers(5))), 0), (None, 1),
                                (osd_settings(k=4), 2)):
            source = (1, int(rng.integers(code.rounds * flag_beats))) if flag_beats else (0, 0)
            description.source = source
            s.note(f"{code.name}: NX {description.nx}, C {commit_rounds}, OSD {'on' if osd else 'off'}, "
                   f"FB {flag_beats}")
            erasure = dict(flag_beats=flag_beats, prior=int(rng.integers(4)), limit=m.ERASED_MAX,
                           sources=[(1, int(rng.integers(code.rounds * flag_beats))) for _ in range(code.nb)]
                           ) if flag_beats else dict(flag_beats=0)
            s.program(code, priors, norm=int(rng.integers(8, 17)), cap=int(rng.integers(1, 9)),
                      threshold=int(rng.integers(0, 12)), mask=0x0007, sliding=sliding, osd=osd, erasure=erasure,
                      commit=False)
            s.program_dem(description, dem_priors, supports)
            s.commit()
            assert s.block.commit_error == 0, hex(s.block.commit_error)
            if first:
                s.enable()
                first = False
            for _ in range(6):
                windows = int(rng.integers(1, 4)) if commit_rounds else 1
                rows = code.mb + (windows - 1) * code.bpr
                detectors = (rng.random((rows, code.z)) < 0.2).astype(np.uint8)
                flags = None
                if flag_beats:
                    flags = (rng.random(((rows // code.bpr) * flag_beats, 4)) < 0.15).astype(np.uint8)
                s.job(code, detectors, int(rng.integers(1 << 16)) if rng.random() < 0.3 else 0, flags=flags)
        s.drain()
        s.snapshot_windows()
        s.read_osd_statistics()
        s.read_erasure_statistics()
    return s


def full_dem_code():
    code = codes.random_code("full_dem", 8, 24, 64, 10, seed=91, rounds=1)
    code.check_limits()
    return code


def test_dem_full_size(rng):
    """64 DEM columns on a full-size code, many of weight 6, both permutation slots of every block-row in use."""
    s = start_dem("dem_full_size")
    code = full_dem_code()
    columns = random_dem_columns(code, [6] * 48 + list(rng.integers(0, 4, size=16)), rng, m.FULL.slots)
    description = dem.Dem.from_columns(64, columns, rows=code.mb)
    assert not description.rule_errors(code.mb, code.z)
    h_dem = description.parity(code.mb, code.z).astype(np.int64)
    dem_priors = rng.integers(6, 18, size=64)
    supports = (rng.random((16, 64)) < 0.1).astype(np.uint8)
    priors = rng.integers(8, 17, size=(code.nb, code.z))
    s.program(code, priors, threshold=3, commit=False)
    s.program_dem(description, dem_priors, supports)
    s.commit()
    assert s.block.commit_error == 0
    s.enable()
    for p in (0.002, 0.004, 0.008):
        for _ in range(2):
            errors = (rng.random(code.n) < p).astype(np.int64)
            dem_errors = (rng.random(64) < 2 * p).astype(np.int64)
            detectors = (code.syndrome(errors)[0] ^ (h_dem @ dem_errors % 2)).reshape(code.mb, code.z)
            s.job(code, detectors.astype(np.uint8), int(rng.integers(1 << 16)))
    s.snapshot()
    s.note("OSD on, K 32")
    s.program_osd(osd_settings(k=32, threshold=2))
    s.write(m.REG_DECODE, 12 | 2 << 8 | 16 << 16)
    s.commit()
    for _ in range(4):
        errors = (rng.random(code.n) < 0.012).astype(np.int64)
        dem_errors = (rng.random(64) < 0.05).astype(np.int64)
        detectors = (code.syndrome(errors)[0] ^ (h_dem @ dem_errors % 2)).reshape(code.mb, code.z)
        s.job(code, detectors.astype(np.uint8), int(rng.integers(1 << 16)))
    s.snapshot_osd()
    return s


TESTS = {
    "zero_syndrome": test_zero_syndrome,
    "trapping_set": test_trapping_set,
    "threshold_equal": lambda rng: threshold_case("threshold_equal", 0, rng),
    "threshold_below": lambda rng: threshold_case("threshold_below", 1, rng),
    "outcome_map": test_outcome_map,
    "zero_logicals": test_zero_logicals,
    "code_switch": test_code_switch,
    "framing": test_framing,
    "commit_errors": test_commit_errors,
    "regs": test_regs,
    "random_bb": lambda rng: random_test(
        "random_bb", [(codes.gross_code(), [0.005, 0.01, 0.02], 2), (codes.bb90_window(2), [0.005, 0.01, 0.02], 2)], rng, 30
    ),
    "random_hgp": lambda rng: random_test("random_hgp", [(codes.hgp_code(), [0.005, 0.01, 0.02], 3)], rng, 50),
    "converge_1_to_6": test_converge,
    "self_hazard": test_self_hazard,
    "small_code": test_small,
    "full_size": test_full_size,
    "cap_sweep": test_cap_sweep,
    "timing_jobs": test_timing_jobs,
    "sliding_basic": test_sliding_basic,
    "sliding_w1": test_sliding_w1,
    "sliding_zero": test_sliding_zero,
    "sliding_errors": test_sliding_errors,
    "sliding_commit": test_sliding_commit,
    "commit_rows": test_commit_rows,
    "sliding_wrap": test_sliding_wrap,
    "sliding_timing": test_sliding_timing,
    "osd_solved": test_osd_solved,
    "osd_fail": test_osd_fail,
    "osd_dependent": test_osd_dependent,
    "osd_ties": test_osd_ties,
    "osd_k": test_osd_k,
    "osd_order": test_osd_order,
    "osd_accept": test_osd_accept,
    "osd_sliding": test_osd_sliding,
    "osd_hist": test_osd_hist,
    "osd_disabled": test_osd_disabled,
    "osd_regs": test_osd_regs,
    "osd_layout": test_osd_layout,
    "osd_shadow": test_osd_shadow,
    "osd_stats": test_osd_stats,
    "osd_strobes": test_osd_strobes,
    "osd_k_reset": test_osd_k_reset,
    "erasure_codes": test_erasure_codes,
    "erasure_geometry": test_erasure_geometry,
    "erasure_limit": test_erasure_limit,
    "erasure_sliding": test_erasure_sliding,
    "erasure_off": test_erasure_off,
    "erasure_switch": test_erasure_switch,
    "erasure_framing": test_erasure_framing,
    "erasure_small": test_erasure_small,
    "erasure_more_close": test_erasure_more_close,
    "erasure_more_copy": test_erasure_more_copy,
    "erasure_more_w2": test_erasure_more_w2,
    "erasure_more_high_bits": test_erasure_more_high_bits,
    "erasure_more_saturate": test_erasure_more_saturate,
    "erasure_more_commit": test_erasure_more_commit,
    "erasure_more_flag_rule_a": test_erasure_more_flag_rule_a,
    "erasure_bins": test_erasure_bins,
    "dem_registers": test_dem_registers,
    "dem_registers_small": test_dem_registers_small,
    "dem_commit_errors": test_dem_commit_errors,
    "dem_off": test_dem_off,
    "dem_table_copy": test_dem_table_copy,
    "dem_masked_lane": test_dem_masked_lane,
    "dem_lanes_above_z": test_dem_lanes_above_z,
    "dem_stale_rows": test_dem_stale_rows,
    "dem_slots": test_dem_slots,
    "dem_sliding": test_dem_sliding,
    "dem_erasure": test_dem_erasure,
    "dem_zero": test_dem_zero,
    "dem_code_switch": test_dem_code_switch,
    "dem_codes": test_dem_codes,
    "dem_small": test_dem_small,
    "dem_full_size": test_dem_full_size,
}


def main():
    parser = argparse.ArgumentParser(description="write the testbench vector files")
    parser.add_argument("out", type=pathlib.Path, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="*", help="test names")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    manifest = []
    for index, (name, build) in enumerate(TESTS.items()):
        if args.only and name not in args.only:
            continue
        began = time.time()
        session = build(np.random.default_rng([args.seed, index]))
        (args.out / f"{name}.vec").write_text(session.text())
        kind = "small" if session.build is m.SMALL else "full"
        manifest.append(f"{name} {kind}")
        jobs = sum(line.startswith("D ") for line in session.lines)
        print(f"{name}: {len(session.lines)} lines, {jobs} decisions, {time.time() - began:.1f} s")
    (args.out / "manifest.txt").write_text("\n".join(manifest) + "\n")


if __name__ == "__main__":
    main()
