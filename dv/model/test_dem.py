import numpy as np
import pytest

import benes
import codes
import decoder
import dem
import model as m
import vectors


# helpers


def fields(word):
    return {
        "accept": (word >> 8) & 1,
        "converged": (word >> 9) & 1,
        "status": (word >> 10) & 3,
        "iterations": (word >> 12) & 0x3F,
        "confidence": (word >> 18) & 0x7F,
        "correction": (word >> 25) & 0xFFFF,
        "osd": (word >> 57) & 1,
        "erased": (word >> 58) & 1,
    }


class Setup:
    """A bank as software programs it: circulant rows, priors, supports and the DEM columns."""

    def __init__(self, build, rows, nb, z, rounds, bpr, priors, supports, description, dem_priors, dem_supports,
                 norm=16, cap=8, threshold=0, check_mask=0, sliding=None, commit_mask=0, osd=None, erasure=None):
        self.build = build
        self.rows, self.nb, self.z = rows, nb, z
        self.rounds, self.bpr = rounds, bpr
        self.priors = np.broadcast_to(np.asarray(priors), (nb, z))
        self.supports = np.asarray(supports)
        self.description = description
        self.dem_priors = np.asarray(dem_priors)
        self.dem_supports = np.asarray(dem_supports)
        self.norm, self.cap = norm, cap
        self.threshold, self.check_mask = threshold, check_mask
        self.sliding, self.commit_mask = sliding, commit_mask
        self.osd, self.erasure = osd, erasure

    @property
    def mb(self):
        return len(self.rows)

    def program(self, block, commit=True):
        write = block.apb_write
        assert write(m.REG_GEOMETRY, self.mb | self.nb << 4 | self.z << 9 | self.rounds << 16 | self.bpr << 20) == 0
        write(m.REG_DECODE, self.norm | self.cap << 8 | len(self.supports) << 16)
        write(m.REG_THRESHOLD, self.threshold | self.check_mask << 16)
        if self.sliding:
            write(m.REG_SLIDING, 1 | self.sliding << 4)
            write(m.REG_COMMIT_MASK, self.commit_mask)
        if self.osd:
            k, order = self.osd
            write(m.REG_OSD, 3 | k << 8 | order << 16)
        if self.erasure:
            flag_beats, prior, limit, sources = self.erasure
            write(m.REG_ERASURE, flag_beats | prior << 8 | limit << 16)
            for col, (enable, word) in enumerate(sources):
                write(m.REG_ERASURE_SOURCE_BASE + 4 * col, enable | word << 8)
        for r, row in enumerate(self.rows):
            for j, (col, shift) in enumerate(row):
                write(m.REG_SLOT_BASE + (r * 16 + j) * 4, shift | col << 8 | 1 << 16)
        for col in range(self.nb):
            for word in range(-(-self.z // 4)):
                lanes = range(4 * word, min(4 * word + 4, self.z))
                write(m.REG_LLR_BASE + 64 * col + 4 * word,
                      sum((int(self.priors[col, lane]) & 0xFF) << (8 * (lane - 4 * word)) for lane in lanes))
            for logical, support in enumerate(self.supports):
                write(m.REG_SUPPORT_BASE + 128 * col + 8 * logical, m.pack_lanes(support[col]))
        program_dem(block, self.description, self.dem_priors, self.dem_supports)
        if commit:
            assert write(m.REG_CMD, m.CMD_COMMIT) == 0
            write(m.REG_CTRL, 1)
        return block.commit_error

    def block(self):
        block = m.Block(self.build, dem=True)
        assert self.program(block) == 0
        return block

    def decode(self, syndromes, fixed=True, final=True, erased=None, dem_erased=None):
        supports = self.supports
        dem_supports = self.dem_supports
        return decoder.decode(self.rows, self.nb, self.z, self.priors, syndromes, supports, self.norm, self.cap,
                              fixed=fixed, erased=erased, dem=self.description, dem_priors=self.dem_priors,
                              dem_supports=dem_supports, dem_erased=dem_erased)


def program_dem(block, description, priors, supports):
    write = block.apb_write
    b = block.build
    network = b.network
    write(m.REG_DEM, description.nx)
    write(m.REG_DEM_SOURCE, description.source[0] | description.source[1] << 8)
    write(m.REG_DEM_COMMIT_MASK, description.commit_mask & 0xFFFFFFFF)
    write(m.REG_DEM_COMMIT_MASK + 4, description.commit_mask >> 32)
    for r, row in enumerate(description.perms):
        for k, (enable, setting, mask) in enumerate(row):
            base = m.REG_PERM_BASE + 128 * r + 64 * k
            write(base, enable)
            write(base + 4, mask & 0xFFFFFFFF)
            write(base + 8, mask >> 32)
            for t, word in enumerate(network.words(setting)):
                write(base + 12 + 4 * t, word)
    priors = np.asarray(priors)
    for word in range(-(-len(priors) // 4)):
        lanes = range(4 * word, min(4 * word + 4, len(priors)))
        write(m.REG_LLR_DEM + 4 * word, sum((int(priors[j]) & 0xFF) << (8 * (j - 4 * word)) for j in lanes))
    for logical, support in enumerate(np.asarray(supports)):
        for half in range(-(-len(support) // 32)):
            write(m.REG_SUPPORT_DEM + 8 * logical + 4 * half, m.pack_lanes(support[32 * half : 32 * half + 32]))


def send(block, detectors, bpr, tag, flags=None, flag_beats=0, outcome=0):
    raw = m.raw_beats(detectors, bpr)
    words = flags if flags is not None else np.zeros((0, 1), dtype=np.uint8)
    beats = vectors.interleave(raw, [m.pack_lanes(w) for w in words], bpr, flag_beats)
    decisions = []
    for k, (data, index) in enumerate(beats):
        last = k == len(beats) - 1
        data = data if isinstance(data, int) else m.pack_lanes(data)
        decisions += block.beat(data, tag | index << 8 | (outcome if last else 0) << 11, int(last))
    return decisions


def identity_slot(mask):
    return (1, 0, mask)


OFF = (0, 0, 0)


# NX = 0 and empty descriptions


@pytest.mark.parametrize("name", ["small_z3", "bb90_r2"])
@pytest.mark.parametrize("fixed", [True, False])
def test_empty_description_changes_nothing(name, fixed):
    code = {c.name: c for c in codes.small_codes()}.get(name) or codes.test_codes()[name]
    rng = np.random.default_rng(5)
    syndromes, _ = vectors.error_syndromes(code, 0.03, 40, rng)
    priors = vectors.prior_table(code, 0.02, 0.02)
    plain = decoder.decode(code.rows, code.nb, code.z, priors, syndromes, code.logicals, 12, 6, fixed=fixed)
    z_max = 64
    enabled = [[identity_slot(0xF), identity_slot(0x3)] for _ in range(code.mb)]
    empty = [
        dem.Dem(z_max, 0, enabled),
        dem.Dem(z_max, 3, [[OFF, OFF] for _ in range(code.mb)]),
    ]
    for description in empty:
        dem_priors = np.full(description.nx, 9 if fixed else 9.0)
        dem_supports = np.zeros((len(code.logicals), description.nx), dtype=np.uint8)
        other = decoder.decode(code.rows, code.nb, code.z, priors, syndromes, code.logicals, 12, 6, fixed=fixed,
                               dem=description, dem_priors=dem_priors, dem_supports=dem_supports)
        for field in ("converged", "iterations", "confidence", "correction", "posterior", "erased"):
            assert np.array_equal(getattr(plain, field), getattr(other, field)), field
        if description.nx:
            assert (other.dem_posterior == 9).all()
        batch = decoder.post_process(code.rows, code.nb, code.z, plain, syndromes, code.logicals, 8, 2)
        again = decoder.post_process(code.rows, code.nb, code.z, other, syndromes, code.logicals, 8, 2,
                                     dem=description, dem_supports=dem_supports)
        if description.nx == 0:
            for field in ("ran", "solved", "cost", "correction", "flips"):
                assert np.array_equal(getattr(batch, field), getattr(again, field)), field


def test_empty_description_in_sliding_mode():
    code = codes.toric_window(4, 4, 6)
    rng = np.random.default_rng(8)
    whole = codes.attempt_code(code, 1, 3)
    syndromes, _ = vectors.error_syndromes(whole, 0.02, 20, rng)
    priors = vectors.prior_table(code, 0.02, 0.02)
    mask = codes.commit_mask(code, 1)
    args = (code.rows, code.nb, code.z, priors, syndromes, code.logicals, 12, 6, code.bpr, 1, mask)
    plain = decoder.decode_attempt(*args, osd=(8, 2))
    other = decoder.decode_attempt(*args, osd=(8, 2), dem=dem.Dem(64, 0, [[identity_slot(1), OFF]]))
    for field in ("converged", "iterations", "confidence", "correction", "osd", "osd_cost"):
        assert np.array_equal(getattr(plain, field), getattr(other, field)), field


# decoding with DEM columns


def test_dem_column_sum_of_two_circulant_columns():
    code = codes.hgp_code()
    h = code.parity()
    first = 0
    second = next(n for n in range(1, code.n) if (h[:, first] & h[:, n]).any())
    column = h[:, first] ^ h[:, second]
    edges = [divmod(int(check), code.z) for check in np.flatnonzero(column)]
    assert 0 < len(edges) <= 6
    description = dem.Dem.from_columns(64, [edges], rows=code.mb)
    assert np.array_equal(description.parity(code.mb, code.z)[:, 0], column.astype(bool))
    support = code.support_matrix()
    dem_supports = ((support[:, first] ^ support[:, second]) & 1)[:, None]
    syndrome = column.reshape(1, code.mb, code.z)
    for fixed in (True, False):
        result = decoder.decode(code.rows, code.nb, code.z, 12, syndrome, code.logicals, 14, 16, fixed=fixed,
                                dem=description, dem_priors=[2], dem_supports=dem_supports)
        assert result.converged[0]
        assert result.dem_posterior[0, 0] < 0
        assert not (result.posterior[0] < 0).any()
        expected = sum(int(bit) << l for l, bit in enumerate(dem_supports[:, 0]))
        assert result.correction[0] == expected


def d1_setup(sliding=False):
    """Review row D1: Z 4, NX 2, row 0 slot 0 identity mask 0b0010, row 1 slot 0 identity mask 0b0001."""
    rows = [[(0, 0), (1, 0)], [(0, 1), (1, 3)]]
    description = dem.Dem(4, 2, [[identity_slot(0b0010), OFF], [identity_slot(0b0001), OFF]],
                          commit_mask=0b10 if sliding else 0)
    supports = np.zeros((1, 2, 4), dtype=np.uint8)
    return Setup(m.SMALL, rows, 2, 4, 2, 1, 20, supports, description, [2, 2], [[0, 1]],
                 sliding=1 if sliding else None, commit_mask=0b11)


def test_masked_lane_in_window_mode():
    setup = d1_setup()
    parity = setup.description.parity(2, 4)
    assert np.flatnonzero(parity[:, 1]).tolist() == [1] and np.flatnonzero(parity[:, 0]).tolist() == [4]
    syndrome = np.zeros((2, 4), dtype=np.uint8)
    syndrome[0, 1] = 1
    result = setup.decode(syndrome[None])
    assert result.converged[0] and result.correction[0] == 1
    assert result.dem_posterior[0, 1] < 0 and result.dem_posterior[0, 0] >= 0
    assert not (result.posterior < 0).any()

    block = setup.block()
    (word,) = send(block, syndrome, 1, 1)
    got = fields(word)
    assert got["converged"] and got["correction"] == 1
    assert got["iterations"] == result.iterations[0] and got["confidence"] == result.confidence[0]


def test_masked_lane_carries_no_false_defect():
    setup = d1_setup(sliding=True)
    detectors = np.zeros((3, 4), dtype=np.uint8)
    detectors[0, 1] = 1
    window = setup.decode(detectors[None, :2])
    assert window.converged[0] and window.dem_posterior[0, 1] < 0
    columns = np.array([True, True])
    carried = decoder.carry(setup.rows, 4, detectors[None, :2], window.posterior, 1, columns, dem=setup.description,
                            dem_posterior=window.dem_posterior)
    assert not carried.any()

    # a carry that used the slot's enable alone would put DEM column 1 on check (1,1)
    careless = dem.Dem(4, 2, [[identity_slot(0b0010), OFF], [identity_slot(0b0011), OFF]], commit_mask=0b10)
    wrong = decoder.carry(setup.rows, 4, detectors[None, :2], window.posterior, 1, columns, dem=careless,
                          dem_posterior=window.dem_posterior)
    assert wrong[0, 0].tolist() == [0, 1, 0, 0]

    # DEM column 0 is not committed, so its hard decision stays out of the carry
    flipped = np.array([[-5, 3]])
    kept = decoder.carry(setup.rows, 4, detectors[None, :2], window.posterior, 1, columns, dem=setup.description,
                         dem_posterior=flipped)
    assert not kept.any()
    setup.description.commit_mask = 0b11
    moved = decoder.carry(setup.rows, 4, detectors[None, :2], window.posterior, 1, columns, dem=setup.description,
                          dem_posterior=flipped)
    setup.description.commit_mask = 0b10
    assert moved[0, 0].tolist() == [1, 0, 0, 0]

    attempt = decoder.decode_attempt(setup.rows, 2, 4, 20, detectors[None], setup.supports, 16, 8, 1, 1, 0b11,
                                     dem=setup.description, dem_priors=setup.dem_priors,
                                     dem_supports=setup.dem_supports)
    assert attempt.converged[0] and attempt.correction[0] == 1
    assert attempt.windows[1].iterations[0] == 0

    block = setup.block()
    (word,) = send(block, detectors, 1, 1)
    got = fields(word)
    assert got["converged"] and got["correction"] == 1 and got["iterations"] == attempt.iterations[0]


def d2_setup(dem_prior=10, cap=8, osd=None, erasure=None):
    """Review row D2: reduced build, Z 3, NX 4, DEM column 3 on check (0,2) and in the support of logical 0."""
    network = benes.Network(4)
    setting, mask = benes.route(network, [(2, 3)])
    description = dem.Dem(4, 4, [[(1, setting, mask), OFF]], source=(1, 0))
    supports = np.zeros((1, 2, 3), dtype=np.uint8)
    return Setup(m.SMALL, [[(0, 0), (1, 0)]], 2, 3, 1, 1, 100, supports, description, [100, 100, 100, dem_prior],
                 [[0, 0, 0, 1]], cap=cap, osd=osd, erasure=erasure)


def test_dem_lane_above_z_in_a_support():
    setup = d2_setup()
    assert setup.description.connections(1, 3) == [[(0, 2, 3)]]
    syndrome = np.array([[[0, 0, 1]]], dtype=np.uint8)
    result = setup.decode(syndrome)
    assert result.converged[0] and result.dem_posterior[0, 3] == -21
    assert result.correction[0] == 1 and result.confidence[0] == 21
    (word,) = send(setup.block(), syndrome[0], 1, 1)
    got = fields(word)
    assert (got["converged"], got["correction"], got["confidence"]) == (1, 1, 21)


def test_dem_lane_above_z_erased():
    setup = d2_setup(erasure=(1, 0, 0, [(0, 0), (0, 0)]))
    syndrome = np.zeros((1, 3), dtype=np.uint8)
    flags = np.zeros((1, 4), dtype=np.uint8)
    flags[0, 3] = 1
    (word,) = send(setup.block(), syndrome, 1, 1, flags=flags, flag_beats=1)
    got = fields(word)
    assert got["erased"] and got["iterations"] == 1 and got["converged"]
    assert got["confidence"] == 31 and not got["accept"]

    # the same flag at lane 3 of a block-column is above Z and ignored
    setup = d2_setup(erasure=(1, 0, 0, [(1, 0), (1, 0)]))
    setup.description.source = (0, 0)
    (word,) = send(setup.block(), syndrome, 1, 1, flags=flags, flag_beats=1)
    got = fields(word)
    assert not got["erased"] and got["iterations"] == 0


def test_dem_lane_above_z_as_osd_candidate():
    setup = d2_setup(dem_prior=40, cap=2, osd=(6, 4))
    syndrome = np.array([[[0, 0, 1]]], dtype=np.uint8)
    result = setup.decode(syndrome)
    assert not result.converged[0] and result.dem_posterior[0, 3] == 9
    out = decoder.osd(setup.rows, 2, 3, result.posterior[0], syndrome[0], 6, 4, dem=setup.description,
                      dem_posterior=result.dem_posterior[0])
    assert out.candidates.tolist() == [9, 2, 5, 6, 7, 8]
    assert out.solved and out.flipped() == [9] and out.cost == 9
    batch = decoder.post_process(setup.rows, 2, 3, result, syndrome, setup.supports, 6, 4, dem=setup.description,
                                 dem_supports=setup.dem_supports)
    assert batch.solved[0] and batch.correction[0] == 1 and batch.dem_flips[0].tolist() == [0, 0, 0, 1]
    (word,) = send(setup.block(), syndrome[0], 1, 1)
    got = fields(word)
    assert (got["osd"], got["accept"], got["converged"], got["correction"]) == (1, 1, 0, 1)


def test_osd_ties_favour_circulant_columns():
    description = dem.Dem(4, 2, [[OFF, OFF]])
    posterior = np.full((2, 3), 50)
    out = decoder.osd([[(0, 0), (1, 0)]], 2, 3, posterior, np.zeros((1, 3)), 8, 0, dem=description,
                      dem_posterior=np.array([50, 49]))
    assert out.candidates.tolist() == [7, 0, 1, 2, 3, 4, 5, 6]


def test_stale_slots_below_mb_only():
    rows = [[(0, 0), (1, 1)], [(0, 2), (1, 0)]]
    live = [(1, *benes.route(benes.Network(64), [(2, 1)])), OFF]
    stale = (1, 0, 0b0010)
    clean = dem.Dem(64, 2, [live, [OFF, OFF], [OFF, OFF]])
    dirty = dem.Dem(64, 2, [live, [OFF, OFF], [stale, identity_slot(0xFF)]])
    assert dirty.parity(2, 4)[:, 1].tolist() == clean.parity(2, 4)[:, 1].tolist()
    assert not dirty.parity(2, 4)[:, 0].any()

    bank = m.Bank(m.FULL, mb=2, nb=2, z=4, rounds=2, bpr=1, nx=2)
    for r, row in enumerate(rows):
        for j, (col, shift) in enumerate(row):
            bank.slots[r, j] = (1, col, shift)
    bank.perms[0][0] = list(live[0])
    bank.perms[2][0] = list(stale)
    bank.perms[2][1] = [1, 0, 0xFFFF_FFFF_FFFF_FFFF]
    assert bank.validate() == 0

    rng = np.random.default_rng(2)
    syndromes = (rng.random((30, 2, 4)) < 0.3).astype(np.uint8)
    supports = np.ones((1, 2, 4), dtype=np.uint8)
    runs = []
    for description in (clean, bank.dem()):
        result = decoder.decode(rows, 2, 4, 6, syndromes, supports, 12, 3, dem=description, dem_priors=[5, 1],
                                dem_supports=[[1, 1]])
        batch = decoder.post_process(rows, 2, 4, result, syndromes, supports, 10, 4, dem=description,
                                     dem_supports=[[1, 1]])
        runs.append((result, batch))
    (a, x), (b, y) = runs
    for field in ("converged", "iterations", "confidence", "correction", "posterior", "dem_posterior"):
        assert np.array_equal(getattr(a, field), getattr(b, field)), field
    for field in ("solved", "cost", "correction", "flips", "dem_flips"):
        assert np.array_equal(getattr(x, field), getattr(y, field)), field

    # DEM column 0 has no edge below MB, so it is never a pivot
    out = decoder.osd(rows, 2, 4, np.full((2, 4), 20), np.zeros((2, 4)), 10, 4, dem=bank.dem(),
                      dem_posterior=np.array([1, 30]))
    assert out.candidates[0] == 8 and 0 not in out.pivots


def test_both_slots_share_one_saturation():
    network = benes.Network(4)
    setting, mask = benes.route(network, [(1, 0)])
    description = dem.Dem(4, 1, [[identity_slot(0b0001), (1, setting, mask)]])
    assert description.connections(1, 4) == [[(0, 0, 0), (1, 1, 0)]]
    assert description.rule_errors(1, 4) == set()
    syndrome = np.array([[[0, 1, 0, 0]]], dtype=np.uint8)
    result = decoder.decode([[(0, 0), (1, 0)]], 2, 4, 100, syndrome, np.zeros((0, 2, 4)), 16, 1,
                            dem=description, dem_priors=[120])
    # delta_0 = +31 from check 0 and delta_1 = -31 from check 1; slot by slot would give 96
    assert result.dem_posterior[0, 0] == 120
    assert np.clip(np.clip(120 + 31, -127, 127) - 31, -127, 127) == 96
    assert result.posterior[0, :, 1].tolist() == [69, 69]


def test_weight_zero_and_weight_six_columns():
    rows = [[(0, 0), (1, 1)], [(0, 1), (1, 2)], [(0, 3), (1, 0)]]
    six = [(0, 0), (0, 1), (1, 2), (1, 3), (2, 0), (2, 2)]
    description = dem.Dem.from_columns(4, [six, []], rows=3)
    assert [len(c) for c in description.column_checks(3, 4)[:2]] == [6, 0]
    assert description.rule_errors(3, 4) == set()
    assert all(slot[0] for row in description.perms for slot in row)
    syndrome = description.parity(3, 4)[:, 0].reshape(1, 3, 4).astype(np.uint8)
    supports = np.zeros((1, 2, 4), dtype=np.uint8)
    result = decoder.decode(rows, 2, 4, 30, syndrome, supports, 16, 10, dem=description, dem_priors=[2, 7],
                            dem_supports=[[0, 1]])
    assert result.converged[0] and result.dem_posterior[0].tolist()[1] == 7 and result.dem_posterior[0, 0] < 0
    assert not (result.posterior < 0).any() and result.correction[0] == 0

    clean = np.zeros((1, 3, 4), dtype=np.uint8)
    positive = decoder.decode(rows, 2, 4, 30, clean, supports, 16, 10, dem=description, dem_priors=[2, 7],
                              dem_supports=[[0, 1]])
    assert positive.iterations[0] == 0 and positive.confidence[0] == 127
    negative = decoder.decode(rows, 2, 4, 30, clean, supports, 16, 10, dem=description, dem_priors=[2, -5],
                              dem_supports=[[0, 1]])
    assert negative.converged[0] and negative.iterations[0] == 1
    assert negative.dem_posterior[0, 1] == -5 and negative.correction[0] == 1 and negative.confidence[0] == 5

    seven = dem.Dem.from_columns(64, [six + [(3, 1)]], rows=4)
    assert seven.rule_errors(4, 4) == {dem.RULE_EDGES}
    assert seven.rule_errors(3, 4) == set()


def test_dem_layer_bit_in_the_schedule():
    rows = [[(0, 0)], [(1, 0)], [(2, 0)]]
    plain = decoder.build_schedule(rows, 4, 1)
    marked = decoder.build_schedule(rows, 4, 1, [True, True, False])
    assert [i.layer for i in plain.issues] == [0, 1, 2]
    assert [i.layer for i in marked.issues] == [0, 2, 1]


def test_float_twin_decodes_dem_columns():
    setup = d1_setup()
    syndrome = np.zeros((1, 2, 4), dtype=np.uint8)
    syndrome[0, 0, 1] = 1
    fixed = setup.decode(syndrome)
    floating = setup.decode(syndrome, fixed=False)
    assert floating.converged[0] and floating.iterations[0] == fixed.iterations[0]
    assert floating.dem_posterior[0, 1] < 0 and floating.correction[0] == fixed.correction[0]


def test_dem_erasures_in_a_sliding_attempt():
    setup = d1_setup(sliding=True)
    setup.description.source = (1, 0)
    setup.erasure = (1, 0, 1, [(0, 0), (0, 0)])
    detectors = np.zeros((3, 4), dtype=np.uint8)
    flags = np.zeros((3, 4), dtype=np.uint8)
    flags[0, :2] = 1
    attempt = decoder.decode_attempt(setup.rows, 2, 4, 20, detectors[None], setup.supports, 16, 8, 1, 1, 0b11,
                                     flags=flags[None], flag_beats=1, sources=[(0, 0), (0, 0)],
                                     dem=setup.description, dem_priors=setup.dem_priors,
                                     dem_supports=setup.dem_supports)
    assert attempt.erased[0] == 1 and attempt.windows[0].iterations[0] == 1
    (word,) = send(setup.block(), detectors, 1, 1, flags=flags, flag_beats=1)
    got = fields(word)
    assert got["erased"] and got["converged"] and got["correction"] == attempt.correction[0]
    assert got["accept"]
    flags[0, 1] = 0
    flags[0, 2] = 1
    (word,) = send(setup.block(), detectors, 1, 1, flags=flags, flag_beats=1)
    assert fields(word)["erased"] == 0


# osd against an independent H


def test_osd_solution_uses_a_dem_column():
    code = codes.random_code("osd_dem", 3, 6, 8, 4, seed=31, logicals=4, col_weight=3)
    h_code = code.parity().astype(np.int64)
    rng = np.random.default_rng(17)
    pairs, load = [], np.zeros(code.mb * code.z, dtype=int)
    while len(pairs) < 6:
        a, b = rng.choice(code.n, 2, replace=False)
        column = h_code[:, a] ^ h_code[:, b]
        if column.any() and column.sum() <= 6 and (load[column == 1] < 2).all():
            pairs.append((a, b, column))
            load += column
    edges = [[divmod(int(c), code.z) for c in np.flatnonzero(column)] for _, _, column in pairs]
    description = dem.Dem.from_columns(64, edges, rows=code.mb)

    # H of the DEM columns straight from the network's permutations and masks
    network = benes.Network(64)
    h_dem = np.zeros((code.mb * code.z, len(pairs)), dtype=np.int64)
    for r, row in enumerate(description.perms):
        for enable, setting, mask in row:
            if enable:
                source = network.permutation(setting)
                for i in range(code.z):
                    if mask >> i & 1:
                        h_dem[r * code.z + i, source[i]] ^= 1
    h_full = np.concatenate([h_code, h_dem], axis=1)
    support = code.support_matrix()
    dem_supports = np.array([(support[:, a] ^ support[:, b]) & 1 for a, b, _ in pairs]).T

    frames = 200
    errors = (rng.random((frames, code.n + len(pairs))) < np.r_[np.full(code.n, 0.02), np.full(len(pairs), 0.1)])
    syndromes = (errors.astype(np.int64) @ h_full.T % 2).reshape(frames, code.mb, code.z).astype(np.uint8)
    result = decoder.decode(code.rows, code.nb, code.z, 8, syndromes, code.logicals, 12, 1, dem=description,
                            dem_priors=np.full(len(pairs), 3), dem_supports=dem_supports)
    batch = decoder.post_process(code.rows, code.nb, code.z, result, syndromes, code.logicals, 32, 4,
                                 dem=description, dem_supports=dem_supports)
    used = 0
    for f in np.flatnonzero(batch.solved):
        hard = np.r_[(result.posterior[f] < 0).reshape(-1), result.dem_posterior[f] < 0].astype(np.int64)
        residual = (syndromes[f].reshape(-1) + h_full @ hard) % 2
        flips = np.r_[batch.flips[f].reshape(-1), batch.dem_flips[f]].astype(np.int64)
        assert np.array_equal(h_full @ flips % 2, residual)
        used += bool(batch.dem_flips[f].any())
    assert used > 0


# commit rules


def dem_bank(build=m.SMALL):
    """A valid reduced-build bank: MB 2 (W 2, BPR 1), NB 2, Z 4, NX 2, DEM column 1 on (0,1), DEM column 0 on (1,0)."""
    bank = m.Bank(build, mb=2, nb=2, z=4, rounds=2, bpr=1, nx=2)
    for r, row in enumerate([[(0, 0), (1, 0)], [(0, 1), (1, 3)]]):
        for j, (col, shift) in enumerate(row):
            bank.slots[r, j] = (1, col, shift)
    bank.perms[0][0] = [1, 0, 0b0010]
    bank.perms[1][0] = [1, 0, 0b0001]
    assert bank.validate() == 0
    return bank


def test_rule_10_dem_source():
    bank = dem_bank()
    bank.flag_beats = 1
    bank.dem_source = (1, 2)
    assert bank.validate() == 1 << m.CERR_ERASURE
    bank.dem_source = (1, 1)
    assert bank.validate() == 0
    bank.dem_source = (1, 2)
    bank.nx = 0
    assert bank.validate() == 0
    bank.nx, bank.flag_beats = 2, 0
    assert bank.validate() == 0


def test_rule_11():
    bank = dem_bank()
    bank.nx = 5
    assert bank.validate() == 1 << m.CERR_DEM_SLOTS
    bank = dem_bank()
    bank.z = 3
    bank.slots[1, 1] = (1, 1, 2)
    bank.perms[1][0][2] = 0b1001
    assert bank.validate() == 1 << m.CERR_DEM_SLOTS
    bank.perms[1][0][2] = 0b0001
    assert bank.validate() == 0
    bank = dem_bank()
    bank.nx = 1
    assert bank.validate() == 1 << m.CERR_DEM_SLOTS
    bank.perms[0][0][2] = 0
    assert bank.validate() == 0
    bank.perms[2][0] = [1, 0, 0b1000]
    assert bank.validate() == 0


def test_rule_12():
    bank = dem_bank(m.FULL)
    bank.perms[0][1] = [1, 0, 0b0010]
    assert bank.validate() == 1 << m.CERR_DEM_EDGES
    bank.perms[0][1] = [1, 0, 0b0100]
    assert bank.validate() == 1 << m.CERR_DEM_SLOTS
    bank.nx = 3
    assert bank.validate() == 0

    bank = m.Bank(m.FULL, mb=4, nb=2, z=4, rounds=4, bpr=1, nx=1)
    for r in range(4):
        bank.slots[r, 0] = (1, 0, r)
        bank.slots[r, 1] = (1, 1, 0)
    description = dem.Dem.from_columns(64, [[(0, 0), (0, 1), (1, 0), (1, 1), (2, 0), (2, 1), (3, 0)]], rows=8)
    bank.perms = [list(map(list, row)) for row in description.perms]
    assert bank.validate() == 1 << m.CERR_DEM_EDGES
    bank.perms[3] = [[0, 0, 0], [0, 0, 0]]
    assert bank.validate() == 0

    # a connected column at or above NX fails rule 11 and counts in rule 12
    bank.nx = 1
    bank.perms[3] = [[1, benes.route(bank.build.network, [(0, 2)])[0], 1], [0, 0, 0]]
    bank.perms[2][1] = [1, benes.route(bank.build.network, [(1, 2)])[0], 0b10]
    bank.perms[1][1] = [1, benes.route(bank.build.network, [(1, 2), (2, 0)])[0], 0b10]
    assert bank.validate() == 1 << m.CERR_DEM_SLOTS


def test_rule_13():
    bank = dem_bank()
    bank.sliding, bank.commit_rounds, bank.commit_mask = 1, 1, 0b11
    assert bank.validate() == 1 << m.CERR_DEM_COMMIT
    bank.dem_commit_mask = 0b10
    assert bank.validate() == 0
    bank.dem_commit_mask = 0b01
    assert bank.validate() == 1 << m.CERR_DEM_COMMIT
    bank.nx = 0
    assert bank.validate() == 0


def test_enabled_positions_are_never_circulant_slots():
    bank = dem_bank()
    bank.nb = 4
    bank.slots[0, 2] = (1, 5, 0)
    assert bank.validate() == 0
    assert bank.code_rows()[0] == [(0, 0), (1, 0)]
    bank.nx = 0
    assert bank.validate() == 0 and bank.dem() is None
    assert bank.code_rows()[0] == [(0, 0), (1, 0)]
    bank.perms[0][0][0] = 0
    assert bank.validate() == 1 << m.CERR_SLOT_COL


def test_nx_zero_alone_switches_the_columns_off():
    setup = d1_setup()
    setup.nb = 4
    setup.priors = np.full((4, 4), 20)
    setup.supports = np.zeros((1, 4, 4), dtype=np.uint8)
    block = m.Block(m.SMALL, dem=True)
    setup.program(block, commit=False)
    block.apb_write(m.REG_SLOT_BASE + 4 * 2, 5 << 8 | 1 << 16)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    block.apb_write(m.REG_CTRL, 1)
    assert block.apb_write(m.REG_DEM, 0) == 0
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    active = block.banks[block.active]
    assert active.nx == 0 and active.perms[0][0][0] == 1 and active.code_rows()[0] == [(0, 0), (1, 0)]

    # with NB 6 the stale slot names a real block-column and still stays out
    assert block.apb_write(m.REG_GEOMETRY, 2 | 6 << 4 | 4 << 9 | 2 << 16 | 1 << 20) == 0
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    reference = m.Block(m.SMALL, dem=True)
    plain = Setup(m.SMALL, setup.rows, 6, 4, 2, 1, 20, np.zeros((1, 6, 4), dtype=np.uint8), dem.Dem(4, 0), [], [])
    plain.program(reference)
    rng = np.random.default_rng(4)
    for tag in range(6):
        detectors = (rng.random((2, 4)) < 0.3).astype(np.uint8)
        assert send(block, detectors, 1, tag) == send(reference, detectors, 1, tag)


# registers


@pytest.mark.parametrize("build, nx, source, lanes, setting_words",
                         [(m.FULL, 0x7F, 0x1F01, [0xFFFFFFFF, 0xFFFFFFFF], [0xFFFFFFFF] * 11),
                          (m.LAYOUT, 0x1F, 0x1F01, [0xFFFF, 0], [0xFFFFFFFF, 0xFFFFFF] + [0] * 9),
                          (m.SMALL, 0x7, 0x0701, [0xF, 0], [0x3F] + [0] * 10)])
def test_dem_registers(build, nx, source, lanes, setting_words):
    block = m.Block(build, dem=True)
    read, write = block.apb_read, block.apb_write
    assert read(m.REG_ID) == (0x494D4205, 0)
    for addr in (m.REG_DEM, m.REG_DEM_SOURCE, m.REG_DEM_COMMIT_MASK, m.REG_DEM_COMMIT_MASK + 4):
        assert read(addr) == (0, 0)
        assert write(addr, 0xFFFFFFFF) == 0
    assert read(m.REG_DEM) == (nx, 0)
    assert read(m.REG_DEM_SOURCE) == (source, 0)
    assert [read(m.REG_DEM_COMMIT_MASK + 4 * h)[0] for h in range(2)] == lanes

    last = build.mb_max - 1
    for r in (0, last):
        for k in range(2):
            base = m.REG_PERM_BASE + 128 * r + 64 * k
            for word in range(16):
                assert write(base + 4 * word, 0xFFFFFFFF) == 0
            values = [read(base + 4 * word) for word in range(16)]
            assert all(error == 0 for _, error in values)
            assert [v for v, _ in values] == [1] + lanes + setting_words + [0, 0]
    for r in range(build.mb_max, 8):
        assert read(m.REG_PERM_BASE + 128 * r) == (0, 1)
        assert write(m.REG_PERM_BASE + 128 * r + 64, 1) == 1
    for addr in (0x128, 0x13C, 0x480, 0x7FC, 0xC00, 0xFFC):
        assert read(addr) == (0, 1)

    # table space
    words = build.llr_words
    halves = build.support_halves
    mapped = [0x1000, 0x1000 + 64 * (build.nb_max - 1) + 4 * (words - 1), 0x1800, 0x1800 + 4 * (words - 1),
              0x2000, 0x2000 + 128 * (build.nb_max - 1) + 8 * 15 + 4 * (halves - 1), 0x3000,
              0x3000 + 8 * 15 + 4 * (halves - 1)]
    unmapped = [0x1000 + 64 * build.nb_max, 0x17FC, 0x1800 + 4 * words, 0x1840, 0x2000 + 128 * build.nb_max, 0x2FFC,
                0x3000 + 4 * halves if halves == 1 else 0x3080, 0x3080, 0x3FFC]
    if words < 16:
        unmapped += [0x1000 + 4 * words]
    for addr in mapped:
        assert write(addr, 0xFFFFFFFF) == 0 and read(addr)[1] == 0, hex(addr)
    for addr in unmapped:
        assert read(addr) == (0, 1) and write(addr, 1) == 1, hex(addr)
    assert read(0x1800) == (0xFFFFFFFF, 0)
    assert read(0x3000) == (lanes[0], 0)
    assert block.banks[1 - block.active].llr_dem[0] == 0xFF


def test_earlier_design_has_no_dem_registers():
    block = m.Block(m.FULL, dem=False)
    assert block.apb_read(m.REG_ID) == (0x494D4204, 0)
    for addr in (m.REG_DEM, m.REG_DEM_SOURCE, m.REG_DEM_COMMIT_MASK, 0x800, 0xBFC):
        assert block.apb_read(addr) == (0, 1) and block.apb_write(addr, 1) == 1


def test_commit_error_bits_and_commit_timing():
    block = m.Block(m.FULL, dem=True)
    assert block.commit_cycles() == (11, 50)
    block.apb_write(m.REG_GEOMETRY, 1 | 1 << 4 | 4 << 9 | 1 << 16 | 1 << 20)
    block.apb_write(m.REG_DEM, 65)
    assert block.commit_cycles() == (20, 50)
    block.apb_write(m.REG_PERM_BASE, 1)
    block.apb_write(m.REG_PERM_BASE + 4, 0x10)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0
    assert block.commit_error == 1 << m.CERR_DEM_SLOTS
    assert block.apb_read(m.REG_COMMIT_ERROR) == (1 << 11, 0)

    # the copy takes the DEM words once one is written, G1
    block.apb_write(m.REG_DEM, 0)
    block.apb_write(m.REG_LLR_DEM, 0x01020304)
    assert block.dem_written and block.commit_cycles() == (11, 52)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    block.apb_write(m.REG_DEM, 8)
    block.apb_write(m.REG_PERM_BASE, 0)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    active = block.banks[block.active]
    assert active.nx == 8 and active.dem_priors()[:4].tolist() == [4, 3, 2, 1]


def test_llr_minus_128_loads_as_minus_127():
    setup = d2_setup()
    setup.dem_priors = np.array([-128, 100, 100, 100])
    result = setup.decode(np.zeros((1, 1, 3), dtype=np.uint8))
    assert result.iterations[0] == 1 and result.dem_posterior[0, 0] == -127
    (word,) = send(setup.block(), np.zeros((1, 3), dtype=np.uint8), 1, 1)
    assert fields(word)["iterations"] == 1


def test_job_and_window_times():
    bank = m.Bank(m.FULL, mb=8, nb=24, z=64, iter_cap=32, osd_k=32, osd_enable=1)
    assert (bank.job_time(), bank.osd_time(), bank.window_time()) == (340, 80, 352)
    assert (bank.job_time_osd(), bank.window_time_osd()) == (420, 432)
    bank.nx = 5
    assert (bank.job_time(), bank.osd_time(), bank.window_time()) == (342, 81, 354)
    assert (bank.job_time_osd(), bank.window_time_osd()) == (423, 435)
    depth = decoder.PIPE_DEPTH
    for mb, nb, cap, k in [(1, 1, 1, 1), (3, 6, 5, 6), (8, 24, 20, 39)]:
        bank = m.Bank(m.FULL, mb=mb, nb=nb, iter_cap=cap, osd_k=k, nx=1)
        assert bank.job_time() == 18 + 2 * nb + (cap + 1) * max(mb, depth) + 3 * depth
        assert bank.osd_time() == 17 + nb + k + 2 * -(-k // 8)
        assert bank.window_time() == bank.job_time() + mb + depth
    sliding = m.Bank(m.FULL, mb=8, nb=24, iter_cap=19, nx=1)
    assert sliding.window_time() == 98 + 8 * 19 <= 4 * 64
    sliding.iter_cap = 20
    assert sliding.window_time() > 4 * 64


def test_carry_patch_of_a_dem_candidate():
    description = dem.Dem.from_columns(4, [[(0, 1), (1, 2)]], rows=2, commit_mask=1)
    setup = Setup(m.SMALL, [[(0, 0), (1, 0)], [(0, 1), (1, 3)]], 2, 4, 2, 1, 100, np.zeros((1, 2, 4), np.uint8),
                  description, [70], [[1]], cap=2, sliding=1, commit_mask=0b11, osd=(6, 4))
    detectors = np.zeros((3, 4), dtype=np.uint8)
    detectors[0, 1] = detectors[1, 2] = 1
    window = setup.decode(detectors[None, :2])
    assert not window.converged[0] and window.dem_posterior[0, 0] == 8
    batch = decoder.post_process(setup.rows, 2, 4, window, detectors[None, :2], setup.supports, 6, 4,
                                 dem=description, dem_supports=setup.dem_supports)
    assert batch.solved[0] and batch.dem_flips[0].tolist() == [True] and batch.correction[0] == 1
    columns = np.array([True, True])
    args = (setup.rows, 4, detectors[None, :2], window.posterior, 1, columns, batch.flips)
    patched = decoder.carry(*args, dem=description, dem_posterior=window.dem_posterior, dem_flips=batch.dem_flips)
    unpatched = decoder.carry(*args, dem=description, dem_posterior=window.dem_posterior)
    assert not patched.any() and unpatched[0, 0].tolist() == [0, 0, 1, 0]

    attempt = decoder.decode_attempt(setup.rows, 2, 4, 100, detectors[None], setup.supports, 16, 2, 1, 1, 0b11,
                                     osd=(6, 4), dem=description, dem_priors=[70], dem_supports=[[1]])
    assert attempt.osd[0] and attempt.windows[1].iterations[0] == 0 and attempt.correction[0] == 1
    (word,) = send(setup.block(), detectors, 1, 1)
    got = fields(word)
    assert (got["osd"], got["accept"], got["converged"], got["correction"], got["iterations"]) == (1, 1, 0, 1, 2)


def test_converged_frames_reproduce_the_syndrome_over_dem_edges(monkeypatch):
    code = codes.random_code("conv_dem", 3, 6, 8, 4, seed=33, logicals=4, col_weight=3)
    rng = np.random.default_rng(23)
    edges, load = [], np.zeros((code.mb, code.z), dtype=int)
    while len(edges) < 12:
        rows = rng.choice(code.mb, 2, replace=False)
        column = [(int(r), int(rng.integers(code.z))) for r in rows]
        if all(load[r, i] < 2 for r, i in column):
            edges.append(column)
            for r, i in column:
                load[r, i] += 1
    description = dem.Dem.from_columns(64, edges, rows=code.mb)
    layers = []
    build = decoder.build_schedule
    monkeypatch.setattr(decoder, "build_schedule", lambda *a: layers.append(a[3]) or build(*a))

    h = np.concatenate([code.parity(), description.parity(code.mb, code.z)], axis=1).astype(np.int64)
    frames = 300
    errors = rng.random((frames, h.shape[1])) < 0.06
    syndromes = (errors @ h.T % 2).reshape(frames, code.mb, code.z).astype(np.uint8)
    for cap in (1, 2, 5):
        result = decoder.decode(code.rows, code.nb, code.z, 6, syndromes, code.logicals, 12, cap, dem=description,
                                dem_priors=rng.integers(1, 8, size=12))
        hard = np.concatenate([(result.posterior < 0).reshape(frames, -1), result.dem_posterior < 0], axis=1)
        ok = ((hard.astype(np.int64) @ h.T % 2).reshape(syndromes.shape) == syndromes).all(axis=(1, 2))
        assert np.array_equal(ok[result.converged], np.ones(result.converged.sum(), dtype=bool))
        assert (result.dem_posterior < 0).any()
    assert layers == [description.layer_bits(code.mb)] * 3


def test_full_size_lane_63():
    network = benes.Network(64)
    pairs = [(63, 0), (0, 63), (31, 32)]
    setting, mask = benes.route(network, pairs)
    description = dem.Dem(64, 64, [[(1, setting, mask), OFF]])
    assert description.connections(1, 64) == [[(0, 0, 63), (0, 31, 32), (0, 63, 0)]]
    syndrome = np.zeros((1, 1, 64), dtype=np.uint8)
    syndrome[0, 0, 63] = 1
    dem_priors = np.full(64, 20)
    dem_priors[0] = 1
    result = decoder.decode([[(0, 0)]], 1, 64, 30, syndrome, np.zeros((0, 1, 64)), 16, 4, dem=description,
                            dem_priors=dem_priors)
    assert result.converged[0] and np.flatnonzero(result.dem_posterior[0] < 0).tolist() == [0]
