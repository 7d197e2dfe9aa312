"""Layered normalized min-sum core: issue schedule, bit-exact fixed point and a
floating-point twin that runs the same schedule, vectorized over frames."""

import functools
from dataclasses import dataclass

import numpy as np

PIPE_DEPTH = 4
POST_MAX = 127
MAG_MAX = 31
QMAG_MAX = 127
CONF_FULL = 127
FLOAT_MISSING = 1.0e6
ERASED_MAX = (1 << 16) - 1
DEM_LAYER_BIT = 1 << 64


@dataclass
class Issue:
    cycle: int
    layer: int
    iteration: int


@dataclass
class Schedule:
    issues: list
    depth: int
    first_issue: dict
    last_issue: dict

    def last_writeback(self, iteration):
        return self.last_issue[iteration] + self.depth - 1


def row_masks(rows):
    return [sum(1 << col for col, _ in slots) for slots in rows]


def layer_order(masks, depth, cycle, history, last_issue_cycle, pending):
    """One scheduler decision: the eligible layer with least overlap, or None."""
    recent = 0
    for when, mask in history:
        if cycle - when <= depth - 1:
            recent |= mask
    best = None
    for layer in pending:
        previous = last_issue_cycle.get(layer)
        if previous is not None and cycle - previous < depth:
            continue
        overlap = bin(masks[layer] & recent).count("1")
        if best is None or overlap < best[0] or (overlap == best[0] and layer < best[1]):
            best = (overlap, layer)
    return None if best is None else best[1]


def build_schedule(rows, depth, iterations, dem_layers=None):
    """Issue cycles of iterations 1..iterations, counted from the first issue.
    dem_layers marks the layers whose mask holds the DEM word."""
    masks = row_masks(rows)
    if dem_layers is not None:
        masks = [mask | (DEM_LAYER_BIT if bit else 0) for mask, bit in zip(masks, dem_layers)]
    issues, history, last_issue_cycle = [], [], {}
    first_issue, last_issue = {}, {}
    cycle = 0
    for iteration in range(1, iterations + 1):
        pending = list(range(len(rows)))
        while pending:
            layer = layer_order(masks, depth, cycle, history, last_issue_cycle, pending)
            if layer is not None:
                pending.remove(layer)
                issues.append(Issue(cycle, layer, iteration))
                history.append((cycle, masks[layer]))
                last_issue_cycle[layer] = cycle
                first_issue.setdefault(iteration, cycle)
                last_issue[iteration] = cycle
            history = [(when, mask) for when, mask in history if cycle + 1 - when <= depth - 1]
            cycle += 1
    return Schedule(issues, depth, first_issue, last_issue)


class Arithmetic:
    """Number format of the core: fixed (saturating integers) or float."""

    def __init__(self, fixed, norm):
        self.fixed = fixed
        self.norm = norm

    def zeros(self, shape):
        return np.zeros(shape, dtype=np.int16 if self.fixed else np.float64)

    def clamp(self, value):
        return np.clip(value, -POST_MAX, POST_MAX) if self.fixed else value

    def missing(self):
        return QMAG_MAX if self.fixed else FLOAT_MISSING

    def normalize(self, magnitude):
        if self.fixed:
            return np.minimum(MAG_MAX, (magnitude.astype(np.int32) * self.norm) >> 4).astype(np.int16)
        return magnitude * (self.norm / 16.0)

    def full_scale(self):
        return CONF_FULL if self.fixed else np.inf

    def absent(self):
        return 2 * QMAG_MAX + 1 if self.fixed else np.inf


def layer_update(arith, p_read, syndrome, state, active=None):
    """Check-node update of one layer. p_read is (slots, Z, frames) as read and
    state is None before the layer's first update in the job; returns dR and the
    new check state (min1, min2, index, signs). active (slots, Z) gives the inputs
    of each check lane, every input when None."""
    slots = len(p_read)
    if state is None:
        r_old = arith.zeros(p_read.shape)
    else:
        min1, min2, index, signs = state
        r_old = arith.zeros(p_read.shape)
        for j in range(slots):
            magnitude = np.where(index == j, min2, min1)
            r_old[j] = np.where(signs[j], -magnitude, magnitude)
    q = arith.clamp(p_read - r_old)
    q_sign = q < 0
    q_mag = np.abs(q)
    if active is not None:
        # an inactive input sits above every real magnitude, so it never enters the search
        gate = active[..., None]
        q_mag = np.where(gate, q_mag, arith.absent())
        q_sign = q_sign & gate

    # running search, so a tie keeps the lowest slot
    min1 = np.full(q_mag.shape[1:], arith.missing(), dtype=q_mag.dtype)
    min2 = min1.copy()
    index = np.zeros(q_mag.shape[1:], dtype=np.int8)
    parity = syndrome.astype(bool)
    for j in range(slots):
        index = np.where(q_mag[j] < min1, np.int8(j), index)
        min2 = np.minimum(min2, np.maximum(min1, q_mag[j]))
        min1 = np.minimum(min1, q_mag[j])
        parity = parity ^ q_sign[j]

    n1 = arith.normalize(min1)
    n2 = arith.normalize(min2)
    signs = parity[None] ^ q_sign
    r_new = arith.zeros(p_read.shape)
    for j in range(slots):
        magnitude = np.where(index == j, n2, n1)
        r_new[j] = np.where(signs[j], -magnitude, magnitude)
    delta = r_new - r_old
    if active is not None:
        delta = np.where(gate, delta, 0)
    return delta, (n1, n2, index, signs)


@dataclass
class Result:
    converged: np.ndarray
    iterations: np.ndarray
    confidence: np.ndarray
    correction: np.ndarray
    posterior: np.ndarray
    erased: np.ndarray = None
    dem_posterior: np.ndarray = None


# erasure-aware priors


def erased_columns(flag_words, sources, nb, z):
    """Erased columns (frames, nb, z) from the flag words (frames, words, z) of a window
    and one source per block-column, (enable, word index) or None."""
    flag_words = np.asarray(flag_words, dtype=bool)
    frames = flag_words.shape[0]
    erased = np.zeros((frames, nb, z), dtype=bool)
    for col in range(nb):
        source = sources[col] if col < len(sources) else None
        if source is None or not source[0]:
            continue
        word = int(source[1])
        assert word < flag_words.shape[1], "erasure source names a flag word the window does not hold"
        erased[:, col] = flag_words[:, word, :z]
    return erased


def merge_priors(priors, erased, erasure_prior):
    """Priors with every erased column replaced by the erasure prior."""
    erased = np.asarray(erased, dtype=bool)
    priors = np.broadcast_to(np.asarray(priors), erased.shape)
    return np.where(erased, erasure_prior, priors)


def erased_count(erased, columns=None):
    """Erased columns per frame, over the block-columns set in columns (all when None)."""
    erased = np.asarray(erased, dtype=bool)
    if columns is not None:
        erased = erased & np.asarray(columns, dtype=bool)[None, :, None]
    return erased.reshape(len(erased), -1).sum(axis=1).astype(np.int64)


def dem_count(dem):
    return 0 if dem is None else dem.nx


def dem_inputs(frames, nx, values, dtype):
    """Per-frame DEM word values (frames, nx) from (nx,) or (frames, nx), wider arrays sliced."""
    if values is None:
        return np.zeros((frames, nx), dtype=dtype)
    values = np.asarray(values)
    return np.broadcast_to(values[..., :nx], (frames, nx))


class Layers:
    """Inputs of every layer: posterior rows read per slot and lane, the activity of each
    input, and the DEM slots' permutations for the write-back."""

    def __init__(self, code_rows, nb, z, dem=None):
        lanes = np.arange(z)
        self.base = nb * z
        self.nx = dem_count(dem)
        self.circulant = [np.array([col * z + (lanes + shift) % z for col, shift in slots],
                                   dtype=np.intp).reshape(-1, z) for slots in code_rows]
        self.dem = dem.slot_lanes(len(code_rows), z) if self.nx else [[] for _ in code_rows]
        self.index, self.active = [], []
        for r, circulant in enumerate(self.circulant):
            if not self.dem[r]:
                self.index.append(circulant)
                self.active.append(None)
                continue
            extra = [self.base + np.where(active, pi, 0) for _, pi, active in self.dem[r]]
            self.index.append(np.concatenate([circulant, np.array(extra, dtype=np.intp)]))
            gates = [np.ones(z, dtype=bool)] * len(circulant) + [active for _, _, active in self.dem[r]]
            self.active.append(np.array(gates, dtype=bool))

    def read(self, p, r):
        return p[self.index[r]]

    def write(self, arith, p, r, delta):
        """Adds the deltas of layer r into p and returns the frames whose hard decision flipped."""
        count = len(self.circulant[r])
        flipped = np.zeros(p.shape[1], dtype=bool)
        if count:
            rows = self.circulant[r]
            before = p[rows]
            after = arith.clamp(before + delta[:count])
            p[rows] = after
            flipped |= ((before < 0) != (after < 0)).any(axis=(0, 1))
        if self.dem[r]:
            # both slots land in one sum with a single saturation
            total = np.zeros((self.nx, p.shape[1]), dtype=p.dtype)
            for s, (_, pi, active) in enumerate(self.dem[r]):
                total[pi[active]] += delta[count + s][active]
            before = p[self.base :].copy()
            after = arith.clamp(before + total)
            p[self.base :] = after
            flipped |= ((before < 0) != (after < 0)).any(axis=0)
        return flipped


def decode(code_rows, nb, z, priors, syndromes, supports, norm, cap, depth=PIPE_DEPTH, fixed=True, erased=None,
           erasure_prior=0, *, dem=None, dem_priors=None, dem_supports=None, dem_erased=None):
    """Decode frames sharing one configuration.

    priors: (nb, z) or (frames, nb, z), syndromes: (frames, mb, z) bits,
    supports: (logicals, nb, z) bits. erased: (nb, z) or (frames, nb, z) bits of
    erased columns, whose prior becomes erasure_prior (a float LLR in the float
    twin); a frame with an erased column is never decided at iteration zero.
    dem describes the DEM columns (None or NX 0 for none), with their priors
    (nx,) or (frames, nx), supports (logicals, nx) and erased bits.
    Posteriors are held column-major as (nb * z + nx, frames) so that per-slot work
    runs on contiguous rows."""
    arith = Arithmetic(fixed, norm)
    syndromes = np.asarray(syndromes, dtype=np.uint8)
    frames, mb = syndromes.shape[0], syndromes.shape[1]
    nx = dem_count(dem)
    if not nx:
        dem = None
    if erased is None:
        erased = np.zeros((frames, nb, z), dtype=bool)
    erased = np.broadcast_to(np.asarray(erased, dtype=bool), (frames, nb, z))
    priors = np.broadcast_to(np.asarray(priors), (frames, nb, z))
    if erased.any():
        priors = merge_priors(priors, erased, erasure_prior)
    priors = priors.reshape(frames, nb * z)
    dem_x = dem_inputs(frames, nx, dem_erased, bool).astype(bool)
    if nx:
        dem_p = dem_inputs(frames, nx, dem_priors, priors.dtype)
        if dem_x.any():
            dem_p = np.where(dem_x, erasure_prior, dem_p)
        priors = np.concatenate([priors, dem_p], axis=1)
    if fixed:
        p = np.ascontiguousarray(np.clip(priors.astype(np.int16), -POST_MAX, POST_MAX).T)
    else:
        p = np.ascontiguousarray(priors.astype(np.float64).T)

    layers = Layers(code_rows, nb, z, dem)

    converged = np.zeros(frames, dtype=bool)
    iterations = np.zeros(frames, dtype=np.int32)
    final = p.copy()

    # iteration zero
    zero = ~syndromes.reshape(frames, -1).any(axis=1) & (p >= 0).all(axis=0)
    zero &= ~erased.reshape(frames, -1).any(axis=1) & ~dem_x.any(axis=1)
    converged[zero] = True

    # finished frames leave the working set, so later cycles cost only what is still running
    live = np.flatnonzero(~zero)
    p = np.ascontiguousarray(p[:, live])
    syn = np.ascontiguousarray(syndromes[live].transpose(1, 2, 0).astype(bool))
    schedule = build_schedule(code_rows, depth, cap, dem.layer_bits(mb) if nx else None)
    states = [None] * mb
    satisfied = {k: np.ones(len(live), dtype=bool) for k in range(1, cap + 1)}
    flipped, pending = {}, {}
    verdicts = {schedule.last_writeback(k): k for k in range(1, cap + 1)}
    by_cycle = {issue.cycle: issue for issue in schedule.issues}

    for cycle in range(schedule.last_writeback(cap) + 1):
        if len(live) == 0:
            break
        issue = by_cycle.get(cycle)
        if issue is not None:
            r = issue.layer
            p_read = layers.read(p, r)
            active = layers.active[r]
            satisfied[issue.iteration] &= ~check_fails(p_read, syn[r], active)
            delta, states[r] = layer_update(arith, p_read, syn[r], states[r], active)
            pending[cycle + depth - 1] = (r, delta)

        write = pending.pop(cycle, None)
        if write is not None:
            r, delta = write
            flipped[cycle] = layers.write(arith, p, r, delta)

        k = verdicts.get(cycle)
        if k is None:
            continue
        stable = np.ones(len(live), dtype=bool)
        for t in range(schedule.first_issue[k], cycle + 1):
            if t in flipped:
                stable &= ~flipped[t]
        done = satisfied[k] & stable
        if k == cap:
            # check-only sweep: write-backs are disabled, so the posteriors are final
            converged[live] = done | syndrome_ok(p, layers, syn)
            done = np.ones(len(live), dtype=bool)
        else:
            converged[live[done]] = True
        iterations[live[done]] = k
        final[:, live[done]] = p[:, done]

        keep = ~done
        live, p, syn = live[keep], np.ascontiguousarray(p[:, keep]), syn[:, :, keep]
        states = [None if st is None else tuple(a[..., keep] for a in st) for st in states]
        satisfied = {j: v[keep] for j, v in satisfied.items() if j > k}
        flipped = {t: v[keep] for t, v in flipped.items() if t >= cycle - 16}
        pending = {t: (r, d[..., keep]) for t, (r, d) in pending.items()}

    final = final.T
    dem_final = np.ascontiguousarray(final[:, nb * z :]) if nx else None
    final = final[:, : nb * z].reshape(frames, nb, z)
    confidence, correction = confidence_pass(arith, final, supports, dem_final, dem_supports)
    confidence[zero] = arith.full_scale()
    correction[zero] = 0
    count = erased_count(erased) + dem_x.sum(axis=1)
    return Result(converged, iterations, confidence, correction, final, count, dem_final)


def check_fails(p_read, syndrome, active=None):
    hard = p_read < 0
    if active is not None:
        hard = hard & active[..., None]
    return (np.logical_xor.reduce(hard, axis=0) ^ syndrome).any(axis=0)


def syndrome_ok(p, layers, syn):
    ok = np.ones(p.shape[1], dtype=bool)
    for r in range(len(layers.index)):
        ok &= ~check_fails(layers.read(p, r), syn[r], layers.active[r])
    return ok


def confidence_pass(arith, p, supports, dem_p=None, dem_supports=None):
    """Correction and confidence over the supports; the DEM word follows the
    block-columns when dem_p (frames, nx) is given."""
    frames = len(p)
    correction = np.zeros(frames, dtype=np.int64)
    magnitude = np.abs(p).reshape(frames, -1)
    hard = (p < 0).reshape(frames, -1)
    supports = np.asarray(supports).reshape(len(supports), magnitude.shape[1])
    if dem_p is not None:
        nx = dem_p.shape[1]
        magnitude = np.concatenate([magnitude, np.abs(dem_p)], axis=1)
        hard = np.concatenate([hard, dem_p < 0], axis=1)
        if dem_supports is None:
            extra = np.zeros((len(supports), nx), dtype=supports.dtype)
        else:
            extra = np.asarray(dem_supports)[: len(supports), :nx].astype(supports.dtype)
        supports = np.concatenate([supports, extra], axis=1)
    confidence = np.full(frames, arith.full_scale(), dtype=np.int64 if arith.fixed else np.float64)
    for l, support in enumerate(supports):
        support = support.astype(bool)
        if not support.any():
            continue
        bit = np.logical_xor.reduce(hard[:, support], axis=1)
        correction |= bit.astype(np.int64) << l
        confidence = np.minimum(confidence, magnitude[:, support].min(axis=1))
    return confidence, correction


def carry(code_rows, z, syndrome, posterior, first_row, columns, flips=None, *, dem=None, dem_posterior=None,
          dem_flips=None):
    """Detector rows from first_row up with the hard decisions of the committed
    block-columns XORed in, as the next window receives them. flips (frames, nb, z)
    corrects the hard decisions of frames solved by OSD. With DEM columns the
    committed DEM hard decisions enter through the permutation slots of each row."""
    lanes = np.arange(z)
    hard = np.asarray(posterior) < 0
    if flips is not None:
        hard = hard ^ flips
    rows = np.asarray(syndrome)[:, first_row:].astype(bool)
    for r in range(first_row, len(code_rows)):
        for col, shift in code_rows[r]:
            if columns[col]:
                rows[:, r - first_row] ^= hard[:, col, (lanes + shift) % z]
    if dem_count(dem):
        dem_hard = np.asarray(dem_posterior) < 0
        if dem_flips is not None:
            dem_hard = dem_hard ^ dem_flips
        dem_hard = dem_hard & dem.committed()[None]
        slots = dem.slot_lanes(len(code_rows), z)
        for r in range(first_row, len(code_rows)):
            for _, pi, active in slots[r]:
                rows[:, r - first_row] ^= dem_hard[:, np.where(active, pi, 0)] & active[None]
    return rows.astype(np.uint8)


# ordered-statistics post-processor


def parity_matrix(code_rows, nb, z, dem=None):
    """H over GF(2) as booleans: row b Z + l is check (b, l), column c Z + i is lane i of block-column c,
    and column nb Z + j is DEM column j."""
    h = np.zeros((len(code_rows) * z, nb * z), dtype=bool)
    lanes = np.arange(z)
    for b, slots in enumerate(code_rows):
        for col, shift in slots:
            h[b * z + lanes, col * z + (lanes + shift) % z] = True
    if dem_count(dem):
        h = np.concatenate([h, dem.parity(len(code_rows), z)], axis=1)
    return h


def sweep_picks(order):
    """Dependencies XORed into x0 by each flipped solution, in sweep order."""
    return [(a,) for a in range(order)] + [(a, b) for a in range(order) for b in range(a + 1, order)]


@dataclass
class Osd:
    solved: bool
    cost: float
    candidates: np.ndarray
    keys: np.ndarray
    pivots: list
    dependencies: dict
    x0: np.ndarray
    solution: np.ndarray
    winner: int
    costs: list

    def flipped(self):
        """Column indices n of the candidates of the winning solution."""
        return [int(n) for n in self.candidates[self.solution]]


def osd(code_rows, nb, z, posterior, syndrome, k, order, h=None, *, dem=None, dem_posterior=None):
    """OSD of one frame from its final posteriors (nb, z) and detector bits (mb, z).
    Integer posteriors give the bit-exact result, float posteriors the float twin.
    DEM columns (dem_posterior (nx,)) follow as column indices nb z + j."""
    posterior = np.asarray(posterior).reshape(-1)
    if dem_count(dem):
        posterior = np.concatenate([posterior, np.asarray(dem_posterior).reshape(-1)[: dem.nx]])
    h = parity_matrix(code_rows, nb, z, dem) if h is None else h
    keys = np.abs(posterior)
    hard = posterior < 0
    active = len(posterior)
    count = min(k, active)
    candidates = np.lexsort((np.arange(active), keys))[:count]
    h_s = h[:, candidates]
    residual = np.asarray(syndrome, dtype=bool).reshape(-1) ^ (h[:, hard].sum(axis=1) & 1).astype(bool)

    # elimination in list order; the basis stays reduced, so each vector is 1 at its own pivot check only
    checks = len(h)
    basis = np.zeros((count, checks), dtype=bool)
    mixes = np.zeros((count, count), dtype=bool)
    pivot_checks = np.zeros(count, dtype=np.intp)
    rank = 0

    def reduce(vector, mix):
        hit = np.flatnonzero(vector[pivot_checks[:rank]])
        if len(hit):
            vector = vector ^ np.logical_xor.reduce(basis[hit], axis=0)
            mix = mix ^ np.logical_xor.reduce(mixes[hit], axis=0)
        return vector, mix

    pivots, dependencies = [], {}
    for j in range(count):
        vector, mix = reduce(h_s[:, j], np.arange(count) == j)
        nonzero = np.flatnonzero(vector)
        if len(nonzero) == 0:
            dependencies[j] = mix
            continue
        check = nonzero[0]
        hit = np.flatnonzero(basis[:rank, check])
        basis[hit] ^= vector
        mixes[hit] ^= mix
        basis[rank], mixes[rank], pivot_checks[rank] = vector, mix, check
        rank += 1
        pivots.append(j)
    left, x0 = reduce(residual, np.zeros(count, dtype=bool))
    chosen = keys[candidates]
    if left.any():
        return Osd(False, 0, candidates, chosen, pivots, dependencies, x0, np.zeros(count, dtype=bool), -1, [])

    # combination sweep
    flips = list(dependencies.values())[: min(order, len(dependencies))]
    solutions = [x0] + [functools.reduce(np.logical_xor, [flips[a] for a in pick], x0)
                        for pick in sweep_picks(len(flips))]
    costs = [chosen[x].sum() for x in solutions]
    winner = 0
    for index, cost in enumerate(costs):
        if cost < costs[winner]:
            winner = index
    return Osd(True, costs[winner], candidates, chosen, pivots, dependencies, x0, solutions[winner], winner, costs)


@dataclass
class OsdBatch:
    ran: np.ndarray
    solved: np.ndarray
    cost: np.ndarray
    correction: np.ndarray
    flips: np.ndarray
    dem_flips: np.ndarray = None


def post_process(code_rows, nb, z, result, syndromes, supports, k, order, *, dem=None, dem_supports=None):
    """OSD on every unconverged frame of a decode() result. The correction returned is the
    confidence pass's with the logical parity of each winner XORed in. dem_supports
    (logicals, nx) holds the DEM lanes of each support, masked like supports."""
    frames = len(result.converged)
    nx = dem_count(dem)
    fixed = np.issubdtype(np.asarray(result.posterior).dtype, np.integer)
    ran = ~np.asarray(result.converged, dtype=bool)
    solved = np.zeros(frames, dtype=bool)
    cost = np.zeros(frames, dtype=np.int64 if fixed else np.float64)
    correction = np.array(result.correction, dtype=np.int64)
    flips = np.zeros((frames, nb * z + nx), dtype=bool)
    supports = np.asarray(supports).reshape(len(supports), nb * z).astype(bool)
    if nx:
        extra = np.zeros((len(supports), nx), dtype=bool)
        if dem_supports is not None:
            extra = np.asarray(dem_supports)[: len(supports), :nx].astype(bool)
        supports = np.concatenate([supports, extra], axis=1)
    h = parity_matrix(code_rows, nb, z, dem)

    for f in np.flatnonzero(ran):
        dem_posterior = result.dem_posterior[f] if nx else None
        out = osd(code_rows, nb, z, result.posterior[f], syndromes[f], k, order, h, dem=dem,
                  dem_posterior=dem_posterior)
        if not out.solved:
            continue
        solved[f] = True
        cost[f] = out.cost
        flips[f, out.flipped()] = True
        for l, support in enumerate(supports):
            if np.count_nonzero(support[out.flipped()]) & 1:
                correction[f] ^= 1 << l
    dem_flips = np.ascontiguousarray(flips[:, nb * z :]) if nx else None
    return OsdBatch(ran, solved, cost, correction, flips[:, : nb * z].reshape(frames, nb, z), dem_flips)


@dataclass
class AttemptResult:
    converged: np.ndarray
    iterations: np.ndarray
    confidence: np.ndarray
    correction: np.ndarray
    windows: list
    osd: np.ndarray = None
    osd_cost: np.ndarray = None
    window_osd: list = None
    erased: np.ndarray = None


def decode_attempt(code_rows, nb, z, priors, detectors, supports, norm, cap, bpr, commit_rounds, commit_mask,
                   depth=PIPE_DEPTH, fixed=True, osd=None, flags=None, flag_beats=0, sources=None, erasure_prior=0, *,
                   dem=None, dem_priors=None, dem_supports=None):
    """Sliding-window decoding of attempts sharing one configuration.

    detectors: (frames, rows, z) bits of whole attempts, rows = MB + k C BPR.
    Middle windows count only the block-columns of commit_mask in their
    confidence pass and hand the rest of their syndrome on as the carry.
    osd = (K, L) runs the post-processor on every unconverged window.
    flags: (frames, rounds FB, z) flag words of the whole attempt, FB words a
    round; window j reads the words of its own rounds through sources, one
    (enable, word index) or None per block-column. erased counts the erased
    columns of the attempt, saturated. dem adds DEM columns, committed by a middle
    window through dem.commit_mask and erased through dem.source."""
    mb = len(code_rows)
    step = commit_rounds * bpr
    detectors = np.asarray(detectors, dtype=np.uint8)
    frames, total = detectors.shape[0], detectors.shape[1]
    assert 0 < step < mb and total >= mb and (total - mb) % step == 0, "attempt is not W + k C rounds"
    columns = np.array([(commit_mask >> col) & 1 for col in range(nb)], dtype=bool)
    supports = np.asarray(supports)
    committed = supports * columns[None, :, None].astype(supports.dtype)
    nx = dem_count(dem)
    if not nx:
        dem = None
    dem_committed = None
    if nx and dem_supports is not None:
        dem_supports = np.asarray(dem_supports)[:, :nx]
        dem_committed = dem_supports * dem.committed()[None].astype(dem_supports.dtype)
    use_flags = flags is not None and flag_beats > 0
    if use_flags:
        flags = np.asarray(flags, dtype=bool)
        window_rounds = mb // bpr
        rounds = window_rounds + (total - mb) // bpr
        assert flags.shape[1] == rounds * flag_beats, "flag words do not match the rounds"

    arith = Arithmetic(fixed, norm)
    converged = np.ones(frames, dtype=bool)
    settled = np.ones(frames, dtype=bool)
    solved_any = np.zeros(frames, dtype=bool)
    osd_cost = np.zeros(frames, dtype=np.int64 if fixed else np.float64)
    iterations = np.zeros(frames, dtype=np.int32)
    confidence = np.full(frames, arith.full_scale(), dtype=np.int64 if fixed else np.float64)
    correction = np.zeros(frames, dtype=np.int64)
    erased_total = np.zeros(frames, dtype=np.int64)
    windows, window_osd = [], []
    syndrome = detectors[:, :mb]
    count = (total - mb) // step + 1
    for j in range(count):
        final = j == count - 1
        window_supports = supports if final else committed
        window_dem_supports = dem_supports if final else dem_committed
        erased = dem_erased = None
        if use_flags:
            first = j * commit_rounds * flag_beats
            words = flags[:, first : first + window_rounds * flag_beats]
            erased = erased_columns(words, sources, nb, z)
            counted = erased_count(erased, None if final else columns)
            if nx:
                dem_erased = dem.erased(words, flag_beats)
                counted = counted + (dem_erased if final else dem_erased & dem.committed()[None]).sum(axis=1)
            erased_total = np.minimum(ERASED_MAX, erased_total + counted)
        result = decode(code_rows, nb, z, priors, syndrome, window_supports, norm, cap, depth, fixed, erased,
                        erasure_prior, dem=dem, dem_priors=dem_priors, dem_supports=window_dem_supports,
                        dem_erased=dem_erased)
        windows.append(result)
        flips = dem_flips = None
        window_correction = result.correction
        if osd is not None:
            batch = post_process(code_rows, nb, z, result, syndrome, window_supports, *osd, dem=dem,
                                 dem_supports=window_dem_supports)
            window_osd.append(batch)
            flips, dem_flips = batch.flips, batch.dem_flips
            window_correction = batch.correction
            settled &= result.converged | batch.solved
            solved_any |= batch.solved
            osd_cost = np.maximum(osd_cost, np.where(batch.solved, batch.cost, 0))
        else:
            settled &= result.converged
        converged &= result.converged
        iterations = np.maximum(iterations, result.iterations)
        confidence = np.minimum(confidence, result.confidence)
        correction ^= window_correction
        if not final:
            start = mb + j * step
            retained = carry(code_rows, z, syndrome, result.posterior, step, columns, flips, dem=dem,
                             dem_posterior=result.dem_posterior, dem_flips=dem_flips)
            syndrome = np.concatenate([retained, detectors[:, start : start + step]], axis=1)
    osd_bit = settled & solved_any
    return AttemptResult(converged, iterations, confidence, correction, windows, osd_bit, osd_cost, window_osd,
                         erased_total)
