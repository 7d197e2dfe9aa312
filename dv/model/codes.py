"""Quasi-cyclic test codes for the decoder, built and checked over GF(2)."""

import argparse
from dataclasses import dataclass, field

import galois
import numpy as np

import benes
import dem

GF2 = galois.GF(2)

MB_LIMIT = 8
NB_LIMIT = 24
Z_LIMIT = 64
SLOT_LIMIT = 12
COL_WEIGHT_LIMIT = 6
LOGICAL_LIMIT = 16
PERM_SLOTS = 2

DATA = 0
MEASUREMENT = 1


@dataclass
class QcCode:
    name: str
    z: int
    nb: int
    rows: list
    rounds: int = 1
    kinds: np.ndarray = None
    logicals: np.ndarray = None
    dual: np.ndarray = None
    notes: dict = field(default_factory=dict)
    column_rounds: np.ndarray = None
    stack: object = None

    @property
    def mb(self):
        return len(self.rows)

    @property
    def bpr(self):
        return self.mb // self.rounds

    @property
    def n(self):
        return self.nb * self.z

    def parity(self):
        h = np.zeros((self.mb * self.z, self.n), dtype=np.uint8)
        lanes = np.arange(self.z)
        for r, slots in enumerate(self.rows):
            for col, shift in slots:
                h[r * self.z + lanes, col * self.z + (lanes + shift) % self.z] = 1
        return h

    def support_matrix(self):
        return self.logicals.reshape(len(self.logicals), self.n)

    def syndrome(self, errors):
        errors = np.atleast_2d(errors).astype(np.int64)
        return (errors @ self.parity().T.astype(np.int64)) & 1

    def logical_flips(self, errors):
        errors = np.atleast_2d(errors).astype(np.int64)
        return (errors @ self.support_matrix().T.astype(np.int64)) & 1

    def column_kinds(self):
        return np.repeat(self.kinds, self.z)

    def check_limits(self, mb_max=MB_LIMIT, nb_max=NB_LIMIT, z_max=Z_LIMIT, slots=SLOT_LIMIT):
        assert 1 <= self.mb <= mb_max and 1 <= self.nb <= nb_max and 2 <= self.z <= z_max
        assert self.mb % self.rounds == 0
        weight = np.zeros(self.nb, dtype=int)
        for row in self.rows:
            cols = [col for col, _ in row]
            assert len(row) <= slots
            assert len(set(cols)) == len(cols)
            assert all(0 <= col < self.nb for col in cols)
            assert all(0 <= shift < self.z for _, shift in row)
            weight[cols] += 1
        assert weight.max() <= COL_WEIGHT_LIMIT
        assert self.logicals is None or len(self.logicals) <= LOGICAL_LIMIT


def rank(matrix):
    return int(np.linalg.matrix_rank(GF2(np.asarray(matrix, dtype=np.uint8))))


class _Span:
    """Incremental GF(2) row space with one pivot per stored row."""

    def __init__(self, width):
        self.rows = np.zeros((0, width), dtype=np.uint8)
        self.pivots = []

    def reduce(self, vector):
        vector = vector.copy()
        for row, pivot in zip(self.rows, self.pivots):
            if vector[pivot]:
                vector ^= row
        return vector

    def add(self, vector):
        vector = self.reduce(vector)
        nonzero = np.flatnonzero(vector)
        if len(nonzero) == 0:
            return False
        pivot = nonzero[0]
        hit = self.rows[:, pivot] == 1
        self.rows[hit] ^= vector
        self.rows = np.vstack([self.rows, vector])
        self.pivots.append(pivot)
        return True


def pick_logicals(hx, hz):
    """Basis of ker(hz) that is independent of the row space of hx."""
    k = hx.shape[1] - rank(hx) - rank(hz)
    candidates = np.asarray(GF2(hz).null_space(), dtype=np.uint8)
    span = _Span(hx.shape[1])
    for row in hx:
        span.add(row)
    chosen = []
    for index in np.argsort(candidates.sum(axis=1), kind="stable"):
        if span.add(candidates[index]):
            chosen.append(candidates[index])
        if len(chosen) == k:
            break
    assert len(chosen) == k
    return np.array(chosen, dtype=np.uint8)


def check_commutation(hx, hz, supports):
    """Stabilizers commute, supports commute with hz and are independent of hx."""
    hx_g, hz_g, sup_g = GF2(hx), GF2(hz), GF2(supports)
    assert not np.any(hx_g @ hz_g.T)
    assert not np.any(hz_g @ sup_g.T)
    k = hx.shape[1] - rank(hx) - rank(hz)
    assert len(supports) == k
    assert rank(np.vstack([hx, supports])) == rank(hx) + k


def add_measurement_columns(rows, first_col):
    return [list(slots) + [(first_col + r, 0)] for r, slots in enumerate(rows)]


def bivariate_bicycle(name, l, m, a_terms, b_terms, generator=(1, 1), measurement=True):
    """BB code with A and B as sums of monomials x^i y^j, in QC form over the cyclic
    subgroup spanned by generator, so every term must fall in its own coset."""
    elements = [(i, j) for i in range(l) for j in range(m)]
    order = 1
    step = generator
    while step != (0, 0):
        step = ((step[0] + generator[0]) % l, (step[1] + generator[1]) % m)
        order += 1
    z = order
    coset = {}
    position = {}
    representatives = []
    for element in elements:
        if element in coset:
            continue
        c = len(representatives)
        representatives.append(element)
        for k in range(z):
            member = ((element[0] + k * generator[0]) % l, (element[1] + k * generator[1]) % m)
            coset[member] = c
            position[member] = k
    mb = len(representatives)
    size = l * m

    def add(u, t):
        return ((u[0] + t[0]) % l, (u[1] + t[1]) % m)

    rows = []
    for c, rep in enumerate(representatives):
        slots = []
        for part, terms in enumerate((a_terms, b_terms)):
            for term in terms:
                target = add(rep, term)
                slots.append((part * mb + coset[target], position[target]))
        rows.append(slots)

    # opposite stabilizers [B^T | A^T], columns in QC order
    column = {v: coset[v] * z + position[v] for v in elements}
    hz = np.zeros((size, 2 * size), dtype=np.uint8)
    for u_index, u in enumerate(elements):
        for part, terms in enumerate((b_terms, a_terms)):
            for term in terms:
                v = ((u[0] - term[0]) % l, (u[1] - term[1]) % m)
                hz[u_index, part * size + column[v]] = 1

    nb_data = 2 * mb
    code = QcCode(name=name, z=z, nb=nb_data, rows=rows)
    code.kinds = np.full(nb_data, DATA, dtype=np.uint8)
    hx = code.parity()
    supports = pick_logicals(hx, hz)
    check_commutation(hx, hz, supports)
    code.dual = hz
    code.logicals = supports.reshape(len(supports), nb_data, z)
    code.notes = {"n": 2 * size, "k": len(supports)}
    return with_measurements(code) if measurement else code


def hypergraph_product(name, z, h1_shifts, h2, measurement=True):
    """HGP of a QC classical code H1 (block matrix of single shifts, None for zero)
    and a small binary code H2, as [I (x) H1 | H2^T (x) I]."""
    h2 = np.asarray(h2, dtype=np.uint8)
    a, b = len(h1_shifts), len(h1_shifts[0])
    r, c = h2.shape
    lanes = np.arange(z)
    h1 = np.zeros((a * z, b * z), dtype=np.uint8)
    for i in range(a):
        for j in range(b):
            if h1_shifts[i][j] is not None:
                h1[i * z + lanes, j * z + (lanes + h1_shifts[i][j]) % z] = 1

    rows = []
    for j2 in range(c):
        for i in range(a):
            slots = [(j2 * b + j, h1_shifts[i][j]) for j in range(b) if h1_shifts[i][j] is not None]
            slots += [(c * b + i2 * a + i, 0) for i2 in range(r) if h2[i2, j2]]
            rows.append(slots)

    nb_data = c * b + r * a
    code = QcCode(name=name, z=z, nb=nb_data, rows=rows)
    code.kinds = np.full(nb_data, DATA, dtype=np.uint8)
    hx = code.parity()
    expected = np.hstack([np.kron(np.eye(c, dtype=np.uint8), h1), np.kron(h2.T, np.eye(a * z, dtype=np.uint8))])
    assert np.array_equal(hx, expected)
    hz = np.hstack([np.kron(h2, np.eye(b * z, dtype=np.uint8)), np.kron(np.eye(r, dtype=np.uint8), h1.T)])
    supports = pick_logicals(hx, hz)
    check_commutation(hx, hz, supports)
    code.dual = hz
    code.logicals = supports.reshape(len(supports), nb_data, z)
    code.notes = {"n": nb_data * z, "k": len(supports)}
    return with_measurements(code) if measurement else code


def with_measurements(code):
    """One identity column per check block, for a faulty syndrome measurement."""
    rows = add_measurement_columns(code.rows, code.nb)
    out = QcCode(name=code.name, z=code.z, nb=code.nb + code.mb, rows=rows, dual=code.dual, notes=dict(code.notes))
    out.kinds = np.concatenate([code.kinds, np.full(code.mb, MEASUREMENT, dtype=np.uint8)])
    out.logicals = np.concatenate([code.logicals, np.zeros((len(code.logicals), code.mb, code.z), np.uint8)], axis=1)
    out.notes["data_nb"] = code.nb
    return out


def window(code, rounds):
    """Repeated-measurement window: round t sees its own data errors and the
    measurement errors of rounds t and t-1, because detectors XOR consecutive rounds."""
    base_mb, base_nb = code.mb, code.nb
    meas_first = rounds * base_nb
    rows = []
    for t in range(rounds):
        for r, slots in enumerate(code.rows):
            row = [(t * base_nb + col, shift) for col, shift in slots]
            row.append((meas_first + t * base_mb + r, 0))
            if t > 0:
                row.append((meas_first + (t - 1) * base_mb + r, 0))
            rows.append(row)
    nb = rounds * base_nb + rounds * base_mb
    out = QcCode(name=f"{code.name}_r{rounds}", z=code.z, nb=nb, rows=rows, rounds=rounds, dual=code.dual)
    out.kinds = np.concatenate([np.tile(code.kinds, rounds), np.full(rounds * base_mb, MEASUREMENT, np.uint8)])
    logicals = np.zeros((len(code.logicals), nb, code.z), dtype=np.uint8)
    for t in range(rounds):
        logicals[:, t * base_nb : (t + 1) * base_nb] = code.logicals
    out.logicals = logicals
    out.notes = dict(code.notes, rounds=rounds)
    out.column_rounds = np.concatenate([np.repeat(np.arange(rounds), base_nb), np.repeat(np.arange(rounds), base_mb)])
    out.stack = lambda count: window(code, count)
    return out


def space_time(name, z, bpr, data, present, past, rounds, round_logicals):
    """Stack of rounds of one template: block-row r of round t names data block-column d of
    round t at shift s for every (r, d, s) in present, data block-column d of round t - 1 for
    every (r, d, s) in past, and the measurement columns of rounds t and t - 1 at shift 0."""
    meas_first = rounds * data
    rows = []
    for t in range(rounds):
        for r in range(bpr):
            row = [(t * data + d, s) for rr, d, s in present if rr == r]
            if t > 0:
                row += [((t - 1) * data + d, s) for rr, d, s in past if rr == r]
            row.append((meas_first + t * bpr + r, 0))
            if t > 0:
                row.append((meas_first + (t - 1) * bpr + r, 0))
            rows.append(row)
    nb = rounds * (data + bpr)
    code = QcCode(name=f"{name}_r{rounds}", z=z, nb=nb, rows=rows, rounds=rounds)
    code.kinds = np.concatenate([np.full(rounds * data, DATA, np.uint8), np.full(rounds * bpr, MEASUREMENT, np.uint8)])
    code.logicals = np.zeros((len(round_logicals), nb, z), dtype=np.uint8)
    for t in range(rounds):
        code.logicals[:, t * data : (t + 1) * data] = round_logicals
    code.column_rounds = np.concatenate([np.repeat(np.arange(rounds), data), np.repeat(np.arange(rounds), bpr)])
    code.notes = {"rounds": rounds, "data_per_round": data}
    code.stack = lambda count: space_time(name, z, bpr, data, present, past, count, round_logicals)
    return code


def random_space_time(name, rounds, bpr, z, data, seed, logicals=4, past_slots=1):
    """Random template with every data block-column named once in its own round and
    past_slots times, at random shifts, by the next round."""
    rng = np.random.default_rng(seed)
    present = [(int(rng.integers(bpr)) if d >= bpr else d, d, int(rng.integers(z))) for d in range(data)]
    past = []
    for d in rng.choice(data, size=min(past_slots, data), replace=False):
        past.append((int(rng.integers(bpr)), int(d), int(rng.integers(z))))
    round_logicals = (rng.random((logicals, data, z)) < 0.3).astype(np.uint8)
    return space_time(name, z, bpr, data, present, past, rounds, round_logicals)


def toric_code(l, m):
    """Toric code on an l x m torus as the BB code A = 1 + x, B = 1 + y. With gcd(l, m) = 2 the
    generator (1, 1) spans half the group, so the QC form has two block-rows and Z = lm / 2."""
    return bivariate_bicycle(f"toric{l}x{m}", l, m, [(0, 0), (1, 0)], [(0, 0), (0, 1)], measurement=False)


def toric_window(rounds=4, l=6, m=8):
    return window(toric_code(l, m), rounds)


def commit_mask(code, commit_rounds):
    """Data and measurement block-columns of the first commit_rounds rounds, checked against
    commit rule 8: every block-column named by a committed block-row is in the mask."""
    mask = sum(1 << col for col in range(code.nb) if code.column_rounds[col] < commit_rounds)
    for slots in code.rows[: commit_rounds * code.bpr]:
        assert all((mask >> col) & 1 for col, _ in slots), "commit mask misses a committed column"
    return mask


def required_mask(code, commit_rounds):
    """Every block-column named by a block-row below commit_rounds x BPR, the least mask rule 8 takes."""
    return sum(1 << col for col in {col for slots in code.rows[: commit_rounds * code.bpr] for col, _ in slots})


def attempt_code(code, commit_rounds, windows):
    """The whole attempt of W + (windows - 1) C rounds as one stack, for its syndromes and logical flips."""
    return code.stack(code.rounds + (windows - 1) * commit_rounds)


def random_code(name, mb, nb, z, slots, seed, logicals=LOGICAL_LIMIT, rounds=1, col_weight=COL_WEIGHT_LIMIT):
    """Random QC structure with random supports, for datapath, latency and throughput runs."""
    rng = np.random.default_rng(seed)
    while True:
        weight = np.zeros(nb, dtype=int)
        rows = []
        for _ in range(mb):
            free = np.flatnonzero(weight < col_weight)
            if len(free) < slots:
                break
            light = free[np.argsort(weight[free] + rng.random(len(free)), kind="stable")][:slots]
            cols = sorted(int(c) for c in light)
            weight[cols] += 1
            rows.append([(col, int(rng.integers(z))) for col in cols])
        if len(rows) == mb:
            break
    code = QcCode(name=name, z=z, nb=nb, rows=rows, rounds=rounds)
    code.kinds = np.full(nb, DATA, dtype=np.uint8)
    code.logicals = (rng.random((logicals, nb, z)) < 0.1).astype(np.uint8)
    code.notes = {"n": nb * z, "k": logicals}
    return code


def gross_code():
    """[[144,12,12]] with A = x^3 + y + y^2, B = y^3 + x + x^2 (l = 12, m = 6), Z = 12."""
    return bivariate_bicycle("bb144", 12, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)])


def bb90_window(rounds=2):
    """[[90,8,10]] with A = x^9 + y + y^2, B = 1 + x^2 + x^7 (l = 15, m = 3), Z = 15."""
    base = bivariate_bicycle("bb90", 15, 3, [(9, 0), (0, 1), (0, 2)], [(0, 0), (2, 0), (7, 0)], measurement=False)
    return window(base, rounds)


def hgp_code():
    """HGP of a 2x2 QC cycle code (Z = 16, one codeword) and the cyclic repetition code of length 4."""
    h2 = [[1, 1, 0, 0], [0, 1, 1, 0], [0, 0, 1, 1], [1, 0, 0, 1]]
    return hypergraph_product("hgp16", 16, [[0, 1], [3, 9]], h2)


def full_size_code(rounds=1, seed=11):
    return random_code(f"full_r{rounds}", 8, 24, 64, 12, seed=seed, rounds=rounds)


def small_codes():
    return [
        random_code("small_z2", 2, 4, 2, 3, seed=21, logicals=3),
        random_code("small_z3", 3, 6, 3, 4, seed=22, logicals=5, col_weight=3),
        random_code("small_z4", 3, 6, 4, 4, seed=23, logicals=16, rounds=3),
    ]


def test_codes():
    return {"bb144": gross_code(), "hgp16": hgp_code(), "bb90_r2": bb90_window(2)}


# DEM variants: each DEM column is a correlated error on two data columns of one round that share a check.
# The count per code is the most that the rejection draw below reaches in well under a second, at most two
# DEM edges per check (bb144 has room for at most 36 columns of weight 4).
DEM_SEED = 29
DEM_COUNTS = {"bb144": 34, "hgp16": 64}
DEM_EDGES_PER_CHECK = 2
DEM_DRAWS = 2000

# a DEM column's error rate is its own factor times the data rate p, the factor drawn uniformly from this range
# once with the columns, so its prior lies between the data prior and the measurement prior
DEM_RATE_FACTORS = (0.5, 1.0)


@dataclass
class DemVariant:
    code: QcCode
    pairs: np.ndarray
    factors: np.ndarray
    edges: list
    perms: list
    supports: np.ndarray
    z_max: int = Z_LIMIT

    @property
    def name(self):
        return self.code.name + "_dem"

    @property
    def nx(self):
        return len(self.pairs)

    def combination(self):
        """Column j is the sum of the two data columns of pair j."""
        m = np.zeros((self.code.n, self.nx), dtype=np.uint8)
        m[self.pairs[:, 0], np.arange(self.nx)] = 1
        m[self.pairs[:, 1], np.arange(self.nx)] = 1
        return m

    def parity(self):
        h = np.zeros((self.code.mb * self.code.z, self.nx), dtype=np.uint8)
        for column, edges in enumerate(self.edges):
            for row, lane in edges:
                h[row * self.code.z + lane, column] = 1
        return h

    def syndrome(self, errors):
        errors = np.atleast_2d(errors).astype(np.int64)
        return (errors @ self.parity().T.astype(np.int64)) & 1

    def logical_flips(self, errors):
        errors = np.atleast_2d(errors).astype(np.int64)
        return (errors @ self.supports[:, : self.nx].T.astype(np.int64)) & 1

    def rates(self, p):
        return self.factors * p

    def description(self):
        return dem.Dem(self.z_max, self.nx, [[(int(enable), setting, mask) for enable, setting, mask in row]
                                             for row in self.perms])


def dem_candidates(code):
    h = code.parity()
    data = np.flatnonzero(code.column_kinds() == DATA)
    rounds = np.zeros(code.nb, dtype=int) if code.column_rounds is None else code.column_rounds
    round_of = np.repeat(rounds, code.z)
    pairs = []
    for first, a in enumerate(data):
        for b in data[first + 1 :]:
            if round_of[a] == round_of[b] and np.any(h[:, a] & h[:, b]):
                pairs.append((int(a), int(b)))
    return h, pairs


def draw_dem(code, count, rng):
    """Random pairs by rejection: a pair is refused when one of its checks already has the most DEM edges or its
    block-row has no free permutation slots, and the draw starts over when no pair fits before count."""
    h, candidates = dem_candidates(code)
    checks = [np.flatnonzero(h[:, a] ^ h[:, b]) for a, b in candidates]
    free = np.array([len(row) <= SLOT_LIMIT - PERM_SLOTS for row in code.rows])
    for _ in range(DEM_DRAWS):
        load = np.zeros(h.shape[0], dtype=int)
        chosen = []
        for index in rng.permutation(len(candidates)):
            rows = checks[index] // code.z
            if load[checks[index]].max() >= DEM_EDGES_PER_CHECK or not free[rows].all():
                continue
            load[checks[index]] += 1
            chosen.append(candidates[index])
            if len(chosen) == count:
                return np.array(chosen, dtype=np.int64)
    raise RuntimeError(f"{code.name}: no draw of {count} DEM columns in {DEM_DRAWS}")


def slot_rows(edges):
    """(check lane, DEM column) edges of each block-row in DEM column order, as benes.row_cases lists them."""
    rows = {}
    for column, column_edges in enumerate(edges):
        for row, lane in column_edges:
            rows.setdefault(row, []).append((lane, column))
    return rows


def route_dem(code, edges, z_max=Z_LIMIT):
    """Two (enable, setting, mask) slots per block-row, a slot enabled when it has an edge."""
    network = benes.Network(z_max)
    perms = [[(False, 0, 0), (False, 0, 0)] for _ in range(code.mb)]
    for row, row_edges in slot_rows(edges).items():
        for k, pairs in enumerate(benes.split_row(row_edges, z_max)):
            if pairs:
                setting, mask = benes.route(network, pairs)
                assert benes.connects(network, setting, mask, pairs)
                perms[row][k] = (True, setting, mask)
    return perms


def dem_variant(code, count, rng, z_max=Z_LIMIT):
    pairs = draw_dem(code, count, rng)
    factors = rng.uniform(*DEM_RATE_FACTORS, size=count)
    h = code.parity()
    edges = []
    for a, b in pairs:
        checks = np.flatnonzero(h[:, a] ^ h[:, b])
        edges.append([(int(c // code.z), int(c % code.z)) for c in checks])
    supports = np.zeros((len(code.logicals), z_max), dtype=np.uint8)
    flat = code.support_matrix()
    supports[:, :count] = flat[:, pairs[:, 0]] ^ flat[:, pairs[:, 1]]
    variant = DemVariant(code=code, pairs=pairs, factors=factors, edges=edges, perms=route_dem(code, edges, z_max),
                         supports=supports, z_max=z_max)
    check_dem(variant)
    return variant


def check_dem(variant):
    """Edge limits, slot room and routing, and over GF(2) that every DEM column's syndrome and logical effect are
    those of its two data columns and that the extended code keeps the commutation of the supports."""
    code, nx = variant.code, variant.nx
    h_dem = variant.parity()
    weights = h_dem.sum(axis=0)
    assert 1 <= weights.min() and weights.max() <= COL_WEIGHT_LIMIT
    assert h_dem.sum(axis=1).max() <= DEM_EDGES_PER_CHECK
    assert nx <= variant.z_max and len(set(map(tuple, variant.pairs.tolist()))) == nx

    # a row with DEM edges keeps its circulants below the permutation slot positions
    network = benes.Network(variant.z_max)
    connected = np.zeros_like(h_dem)
    for row, slots in enumerate(variant.perms):
        if any(enable for enable, _, _ in slots):
            assert len(code.rows[row]) <= SLOT_LIMIT - PERM_SLOTS
        for enable, setting, mask in slots:
            if not enable:
                continue
            source = network.permutation(setting)
            for lane in range(code.z):
                if mask >> lane & 1:
                    assert source[lane] < nx
                    connected[row * code.z + lane, source[lane]] ^= 1
            assert mask >> code.z == 0
    assert np.array_equal(connected, h_dem)
    description = variant.description()
    assert np.array_equal(description.parity(code.mb, code.z), h_dem.astype(bool))
    assert description.perms == dem.Dem.from_columns(variant.z_max, variant.edges, rows=code.mb).perms

    combination = GF2(variant.combination())
    h_base, flat = GF2(code.parity()), GF2(code.support_matrix())
    assert np.array_equal(GF2(h_dem), h_base @ combination)
    assert np.array_equal(GF2(variant.supports[:, :nx]), flat @ combination)
    assert not np.any(variant.supports[:, nx:])

    # the dual stabilizers act on data columns only, so they take zeros on measurement and DEM columns
    h_ext = np.hstack([code.parity(), h_dem])
    supports_ext = np.hstack([code.support_matrix(), variant.supports[:, :nx]])
    assert np.all(code.column_kinds()[: code.dual.shape[1]] == DATA)
    dual_ext = np.zeros((len(code.dual), h_ext.shape[1]), dtype=np.uint8)
    dual_ext[:, : code.dual.shape[1]] = code.dual
    assert not np.any(GF2(h_ext) @ GF2(dual_ext).T)
    assert not np.any(GF2(dual_ext) @ GF2(supports_ext).T)
    k = len(code.logicals)
    assert rank(np.vstack([h_ext, supports_ext])) == rank(h_ext) + k


def dem_variants(base=None):
    """DEM variants of the compared codes, drawn from DEM_SEED in the order of DEM_COUNTS."""
    if base is None:
        base = {"bb144": gross_code(), "hgp16": hgp_code()}
    return {
        name: dem_variant(base[name], count, np.random.default_rng((DEM_SEED, number)))
        for number, (name, count) in enumerate(DEM_COUNTS.items())
    }


def sample_errors(code, p_data, p_meas, frames, rng):
    p = np.where(code.column_kinds() == MEASUREMENT, p_meas, p_data)
    return (rng.random((frames, code.n)) < p).astype(np.uint8)


def describe(code):
    weights = np.zeros(code.nb, dtype=int)
    for row in code.rows:
        for col, _ in row:
            weights[col] += 1
    return (
        f"{code.name}: MB {code.mb} NB {code.nb} Z {code.z} rounds {code.rounds} "
        f"slots/row {max(len(r) for r in code.rows)} col weight {weights.max()} "
        f"logicals {len(code.logicals)} notes {code.notes}"
    )


def main():
    parser = argparse.ArgumentParser(description="build the test codes and print their shapes")
    parser.parse_args()
    codes = list(test_codes().values()) + [full_size_code(), full_size_code(rounds=8)] + small_codes()
    for code in codes:
        code.check_limits()
        print(describe(code))


if __name__ == "__main__":
    main()
