"""Vector files for the top-level testbench, one per named test."""

import argparse
import pathlib
import time

import numpy as np

import codes
import model as m

BIG_DEADLINE = 0xFFF
SETTLE_CYCLES = 4000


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

    # configuration

    def program(self, code, priors, norm=12, cap=32, logicals=None, threshold=16, mask=0,
                deadline=BIG_DEADLINE, outcome_map=None, commit=True):
        logicals = len(code.logicals) if logicals is None else logicals
        geometry = code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20
        self.write(m.REG_GEOMETRY, geometry)
        self.write(m.REG_DECODE, norm | cap << 8 | logicals << 16)
        self.write(m.REG_THRESHOLD, threshold | mask << 16)
        self.write(m.REG_DEADLINE, deadline)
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
        if commit:
            self.commit()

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

    def job(self, code, detectors, outcome=0, tag=None):
        tag = self.next_tag() if tag is None else tag
        raw = m.raw_beats(detectors, code.bpr)
        for k in range(code.mb):
            last = k == code.mb - 1
            self.beat(m.pack_lanes(raw[k]), tag, (k // code.bpr) % 8, last, outcome if last else 0)
        return tag

    def next_tag(self):
        tag = self.tag
        self.tag = (self.tag + 1) & 0xFF
        return tag

    def text(self):
        return "\n".join(self.lines) + "\n"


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
    for addr in read_only + [0x01C, 0x038, 0x03C, 0x080, 0x0FC, 0x110, 0x13C, 0x180, 0x1FC]:
        assert s.write(addr, 0xFFFFFFFF) == 1
    s.read(m.REG_ID)
    s.read(m.REG_COMMIT_ERROR)
    unmapped = [0x01C, 0x038, 0x03C, 0x080, 0x0FC, 0x110, 0x13C, 0x180, 0x1FC, 0x400, 0xFFC,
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
