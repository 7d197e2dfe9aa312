"""Vector files for the top-level testbench, one per named test."""

import argparse
import pathlib
import time

import numpy as np

import codes
import model as m

BIG_DEADLINE = 0xFFF
SETTLE_CYCLES = 4000
FLUSH_PAUSE = 1000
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
    for addr in (0x0A4, 0x0BC, 0x13C, 0x480, 0x4FC, 0x800):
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
