import itertools

import numpy as np
import pytest

import codes
import decoder
import model as m


def brute_force(code, posterior, syndrome, k, order):
    """OSD from the definition, with every vector over the list positions enumerated."""
    h = code.parity().astype(np.int64)
    keys = np.abs(posterior).reshape(-1)
    hard = (np.asarray(posterior) < 0).reshape(-1).astype(np.int64)
    listed = sorted(range(code.n), key=lambda n: (keys[n], n))[: min(k, code.n)]
    count = len(listed)
    h_s = h[:, listed]
    r = (np.asarray(syndrome).reshape(-1) + h @ hard) % 2
    vectors = np.array(list(itertools.product([0, 1], repeat=count)), dtype=np.int64).reshape(-1, count)
    images = vectors @ h_s.T % 2

    pivots = []
    for j in range(count):
        earlier = vectors[(vectors[:, j:] == 0).all(axis=1)]
        pivots.append(not ((earlier @ h_s.T % 2) == h_s[:, j]).all(axis=1).any())
    non_pivots = [j for j in range(count) if not pivots[j]]

    solutions = vectors[(images == r).all(axis=1)]
    if len(solutions) == 0:
        return None
    x0 = solutions[(solutions[:, non_pivots] == 0).all(axis=1)]
    assert len(x0) == 1
    kernel = vectors[(images == 0).all(axis=1)]
    flips = []
    for q in non_pivots[: min(order, len(non_pivots))]:
        others = [j for j in non_pivots if j != q]
        d = kernel[(kernel[:, q] == 1) & (kernel[:, others] == 0).all(axis=1)]
        assert len(d) == 1
        flips.append(d[0])
    sweep = [x0[0]] + [x0[0] ^ d for d in flips]
    for a, b in [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]:
        if b < len(flips):
            sweep.append(x0[0] ^ flips[a] ^ flips[b])
    costs = [int(keys[listed] @ x) for x in sweep]
    winner = int(np.argmin(costs))
    return {
        "listed": listed,
        "pivots": [j for j in range(count) if pivots[j]],
        "cost": costs[winner],
        "costs": costs,
        "flipped": sorted(listed[j] for j in range(count) if sweep[winner][j]),
    }


def run_osd(code, posterior, syndrome, k, order):
    return decoder.osd(code.rows, code.nb, code.z, posterior, syndrome, k, order)


def check_against_brute_force(code, posterior, syndrome, k, order):
    got = run_osd(code, posterior, syndrome, k, order)
    want = brute_force(code, posterior, syndrome, k, order)
    if want is None:
        assert not got.solved
        return got, want
    assert got.solved
    assert list(got.candidates) == want["listed"]
    assert got.pivots == want["pivots"]
    assert [int(c) for c in got.costs] == want["costs"]
    assert got.cost == want["cost"]
    assert sorted(got.flipped()) == want["flipped"]
    return got, want


@pytest.mark.parametrize("seed", range(24))
def test_gf2_against_brute_force(seed):
    rng = np.random.default_rng([seed, 90])
    code = codes.small_codes()[seed % 3]
    posterior = rng.choice([-9, -3, -1, 0, 1, 2, 3, 5, 9, 40], size=(code.nb, code.z))
    syndrome = (rng.random((code.mb, code.z)) < 0.3).astype(np.uint8)
    k = int(rng.integers(1, min(code.n, 12) + 1))
    check_against_brute_force(code, posterior, syndrome, k, int(rng.integers(0, 5)))


def small_code():
    return codes.small_codes()[1]


def solvable(code, rng, k, posterior):
    """A syndrome that the first k columns in list order can explain."""
    order = np.lexsort((np.arange(code.n), np.abs(posterior).reshape(-1)))[:k]
    error = np.zeros(code.n, dtype=np.uint8)
    error[rng.choice(order, size=2, replace=False)] = 1
    hard = (posterior < 0).reshape(-1).astype(np.uint8)
    return code.syndrome(error ^ hard).reshape(code.mb, code.z)


def test_dependent_candidates():
    code = small_code()
    rng = np.random.default_rng(3)
    posterior = rng.integers(-20, 21, size=(code.nb, code.z))
    syndrome = solvable(code, rng, 12, posterior)
    got, want = check_against_brute_force(code, posterior, syndrome, 12, 4)
    assert len(got.dependencies) > 0
    assert len(got.pivots) + len(got.dependencies) == 12


def test_failure_when_residual_is_out_of_span():
    code = small_code()
    posterior = np.full((code.nb, code.z), 30)
    posterior[0, 0] = 1
    reached = decoder.parity_matrix(code.rows, code.nb, code.z)[:, 0]
    check = int(np.flatnonzero(~reached)[0])
    syndrome = np.zeros(code.mb * code.z, dtype=np.uint8)
    syndrome[check] = 1
    got, want = check_against_brute_force(code, posterior, syndrome.reshape(code.mb, code.z), 1, 4)
    assert want is None and not got.solved


def test_ties_across_the_k_boundary():
    code = small_code()
    posterior = np.full((code.nb, code.z), 50)
    tied = [(1, 2), (2, 0), (4, 1), (5, 2)]
    posterior[0, 1] = 3
    for col, lane in tied:
        posterior[col, lane] = -7
    got = run_osd(code, posterior, np.zeros((code.mb, code.z), np.uint8), 3, 0)
    assert list(got.candidates) == [0 * code.z + 1, 1 * code.z + 2, 2 * code.z + 0]
    floats = posterior.astype(float)
    got = run_osd(code, floats, np.zeros((code.mb, code.z), np.uint8), 3, 0)
    assert list(got.candidates) == [0 * code.z + 1, 1 * code.z + 2, 2 * code.z + 0]


def test_k_above_the_active_columns():
    code = codes.small_codes()[0]
    rng = np.random.default_rng(5)
    posterior = rng.integers(-10, 11, size=(code.nb, code.z))
    syndrome = (rng.random((code.mb, code.z)) < 0.5).astype(np.uint8)
    got, _ = check_against_brute_force(code, posterior, syndrome, 48, 4)
    assert len(got.candidates) == code.n


def test_order_above_the_non_pivots():
    code = codes.small_codes()[0]
    rng = np.random.default_rng(6)
    for _ in range(20):
        posterior = rng.integers(-10, 11, size=(code.nb, code.z))
        syndrome = (rng.random((code.mb, code.z)) < 0.5).astype(np.uint8)
        got, want = check_against_brute_force(code, posterior, syndrome, 6, 4)
        if want and 0 < len(got.dependencies) < 4:
            break
    else:
        pytest.fail("no case with fewer non-pivots than the order")
    flips = len(got.dependencies)
    assert len(got.costs) == 1 + flips + flips * (flips - 1) // 2


def test_sweep_picks_a_flip_over_x0():
    rng = np.random.default_rng(8)
    code = small_code()
    for _ in range(200):
        posterior = rng.integers(-30, 31, size=(code.nb, code.z))
        syndrome = solvable(code, rng, 14, posterior)
        got = run_osd(code, posterior, syndrome, 14, 4)
        if got.solved and got.winner > 0:
            break
    else:
        pytest.fail("x0 always wins")
    check_against_brute_force(code, posterior, syndrome, 14, 4)
    assert got.cost < got.costs[0]
    assert got.costs.index(got.cost) == got.winner


def test_equal_costs_keep_the_earliest():
    rng = np.random.default_rng(9)
    code = small_code()
    for _ in range(300):
        posterior = rng.choice([-1, 0, 1], size=(code.nb, code.z))
        syndrome = solvable(code, rng, 10, posterior)
        got = run_osd(code, posterior, syndrome, 10, 4)
        if got.solved and got.costs.count(got.cost) > 1:
            break
    else:
        pytest.fail("no tie of costs")
    assert got.winner == got.costs.index(got.cost)


def test_order_zero_takes_x0():
    code = small_code()
    rng = np.random.default_rng(10)
    posterior = rng.integers(-30, 31, size=(code.nb, code.z))
    syndrome = solvable(code, rng, 14, posterior)
    got, _ = check_against_brute_force(code, posterior, syndrome, 14, 0)
    assert got.costs == [got.cost] and np.array_equal(got.solution, got.x0)


# the frame and the block


def osd_block(k=6, order=4, accept=1, threshold=0, cost_limit=m.OSD_COST_MAX, cap=1):
    """Small build with a code that rarely converges at a cap of 1. K None keeps the reset value."""
    code = codes.small_codes()[1]
    block = m.Block(m.SMALL)
    bank = block.shadow
    k = bank.osd_k if k is None else k
    bank.mb, bank.nb, bank.z, bank.rounds, bank.bpr = code.mb, code.nb, code.z, 1, code.mb
    bank.iter_cap, bank.logicals, bank.norm = cap, len(code.logicals), 12
    bank.check_mask = 0
    for r, slots in enumerate(code.rows):
        for j, (col, shift) in enumerate(slots):
            bank.slots[r, j] = (1, col, shift)
    bank.llr[: code.nb, : code.z] = 6
    bank.support[: code.nb, : len(code.logicals), : code.z] = code.logicals.transpose(1, 0, 2)
    block.write_config(m.REG_OSD, 1 | accept << 1 | min(k, 63) << 8 | order << 16)
    block.write_config(m.REG_OSD_LIMITS, threshold | cost_limit << 16)
    block.apb_write(m.REG_CMD, m.CMD_COMMIT)
    assert block.configured, block.commit_error
    block.apb_write(m.REG_CTRL, 1)
    return block, code


def send(block, code, syndrome, tag, outcome=0):
    raw = m.raw_beats(syndrome, code.bpr)
    words = []
    for k, row in enumerate(raw):
        last = k == len(raw) - 1
        tuser = tag | m.round_index(k // code.bpr) << 8 | (outcome if last else 0) << 11
        words += block.beat(m.pack_lanes(row), tuser, int(last))
    return words


def find_frames(code, cap, count=40, seed=11):
    rng = np.random.default_rng(seed)
    priors = np.full((code.nb, code.z), 6)
    syndromes = (rng.random((400, code.mb, code.z)) < 0.3).astype(np.uint8)
    result = decoder.decode(code.rows, code.nb, code.z, priors, syndromes, code.logicals, 12, cap)
    batch = decoder.post_process(code.rows, code.nb, code.z, result, syndromes, code.logicals, 6, 4)
    return syndromes, result, batch


def test_solved_job_decision_and_statistics():
    block, code = osd_block()
    syndromes, result, batch = find_frames(code, 1)
    solved = np.flatnonzero(batch.solved)
    failed = np.flatnonzero(batch.ran & ~batch.solved)
    assert len(solved) and len(failed)
    word = send(block, code, syndromes[solved[0]], 0)[0]
    assert (word >> 57) & 1 and not (word >> 9) & 1 and (word >> 8) & 1
    assert (word >> 25) & 0xFFFF == batch.correction[solved[0]]
    word = send(block, code, syndromes[failed[0]], 1)[0]
    assert not (word >> 57) & 1 and not (word >> 8) & 1
    block.apb_write(m.REG_CMD, m.CMD_SNAPSHOT)
    assert block.apb_read(m.REG_STAT_OSD_RUNS) == (2, 0)
    assert block.apb_read(m.REG_STAT_OSD_SOLVED) == (1, 0)
    assert block.apb_read(m.REG_STAT_OSD_ACCEPTS) == (1, 0)
    confidence = int(result.confidence[solved[0]])
    cost = int(batch.cost[solved[0]])
    assert block.apb_read(m.REG_OSD_CONF_HIST_BASE + 4 * (confidence >> 3)) == (1, 0)
    assert block.apb_read(m.REG_OSD_COST_HIST_BASE + 4 * min(cost >> 4, 15)) == (1, 0)
    assert sum(block.snap_osd_conf) == 1 and sum(block.snap_osd_cost) == 1


@pytest.mark.parametrize("case", ["accept off", "threshold at", "threshold past", "cost at", "cost past", "mask"])
def test_accept_rule(case):
    code = codes.small_codes()[1]
    syndromes, result, batch = find_frames(code, 1)
    index = next(i for i in np.flatnonzero(batch.solved) if 0 < batch.cost[i] and result.confidence[i] > 0)
    confidence, cost = int(result.confidence[index]), int(batch.cost[index])
    settings = {
        "accept off": (dict(accept=0), 0),
        "threshold at": (dict(threshold=confidence), 1),
        "threshold past": (dict(threshold=confidence + 1), 0),
        "cost at": (dict(cost_limit=cost), 1),
        "cost past": (dict(cost_limit=cost - 1), 0),
        "mask": ({}, 0),
    }
    options, accepted = settings[case]
    block, _ = osd_block(**options)
    outcome = 0
    if case == "mask":
        block.banks[block.active].check_mask = 0xFFFF
        outcome = 1 ^ (int(batch.correction[index]) & 1)
    word = send(block, code, syndromes[index], 0, outcome)[0]
    assert (word >> 57) & 1 and (word >> 8) & 1 == accepted


def test_enable_alone_after_reset():
    block, code = osd_block(k=None, accept=0)
    assert block.banks[block.active].osd_k == m.SMALL.k_max and block.commit_error == 0
    syndromes, result, batch = find_frames(code, 1)
    frames = np.flatnonzero(batch.ran)[:12]
    assert batch.solved[frames].any() and not batch.solved[frames].all()
    for tag, index in enumerate(frames):
        word = send(block, code, syndromes[index], tag)[0]
        assert (word >> 57) & 1 == batch.solved[index] and not (word >> 8) & 1
        assert (word >> 25) & 0xFFFF == batch.correction[index]


def test_disabled_keeps_earlier_decisions():
    code = codes.small_codes()[1]
    syndromes, result, batch = find_frames(code, 1)
    block, _ = osd_block()
    block.banks[block.active].osd_enable = 0
    for tag, index in enumerate(np.flatnonzero(batch.ran)[:10]):
        word = send(block, code, syndromes[index], tag)[0]
        assert not (word >> 57) & 1 and (word >> 25) & 0xFFFF == result.correction[index]
    assert block.live_osd["osd_runs"] == 0


def test_registers_and_rule_9():
    block = m.Block(m.FULL)
    assert block.apb_read(m.REG_ID) == (m.DEM_ID_VALUE, 0)
    assert block.apb_read(m.REG_OSD) == (0x0004_2000, 0)
    assert block.apb_read(m.REG_OSD_LIMITS) == (0x1FFF_0000, 0)
    block.apb_write(m.REG_OSD, 0xFFFFFFFF)
    block.apb_write(m.REG_OSD_LIMITS, 0xFFFFFFFF)
    assert block.apb_read(m.REG_OSD) == (0x0007_3F03, 0)
    assert block.apb_read(m.REG_OSD_LIMITS) == (0x1FFF_007F, 0)
    for addr in (m.REG_STAT_OSD_RUNS, m.REG_STAT_OSD_ACCEPTS, m.REG_OSD_CONF_HIST_BASE, 0x47C):
        assert block.apb_read(addr) == (0, 0)
        assert block.apb_write(addr, 1) == 1
    for addr in (0x0A4, 0x480):
        assert block.apb_read(addr) == (0, 1)

    bank = m.Bank(m.SMALL, mb=1, nb=2, z=2, rounds=1, bpr=1)
    for enable, k, order, refused in [(1, 0, 0, 1), (1, 1, 4, 0), (1, 6, 4, 0), (1, 7, 0, 1), (1, 3, 5, 1),
                                      (0, 0, 7, 0), (0, 63, 0, 0)]:
        bank.osd_enable, bank.osd_k, bank.osd_order = enable, k, order
        assert (bank.validate() >> m.CERR_OSD) & 1 == refused


def test_reset_k_per_build():
    for build, k, word in ((m.FULL, 32, 0x0004_2000), (m.LAYOUT, 16, 0x0004_1000), (m.SMALL, 6, 0x0004_0600)):
        assert build.k_max == k and build.osd_k_reset == k
        block = m.Block(build)
        assert block.apb_read(m.REG_OSD) == (word, 0)
        assert [bank.osd_k for bank in block.banks] == [k, k]

        # the enable alone, K left at reset
        assert block.apb_write(m.REG_OSD, word | 1) == 0
        assert not (block.shadow.validate() >> m.CERR_OSD) & 1


def test_carry_patch():
    code = codes.random_space_time("st_small", 3, 1, 4, 1, seed=52, logicals=3)
    mask = codes.commit_mask(code, 1)
    columns = np.array([(mask >> c) & 1 for c in range(code.nb)], dtype=bool)
    rng = np.random.default_rng(12)
    detectors = (rng.random((300, code.mb + 2, code.z)) < 0.3).astype(np.uint8)
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    committed = code.logicals * columns[None, :, None]

    result = decoder.decode(code.rows, code.nb, code.z, priors, detectors[:, : code.mb], committed, 12, 1)
    batch = decoder.post_process(code.rows, code.nb, code.z, result, detectors[:, : code.mb], committed, 6, 4)
    hits = np.flatnonzero(batch.solved)
    assert len(hits)
    plain = decoder.carry(code.rows, code.z, detectors[:, : code.mb], result.posterior, 1, columns)
    patched = decoder.carry(code.rows, code.z, detectors[:, : code.mb], result.posterior, 1, columns, batch.flips)

    # expected carry patch
    for f in range(len(detectors)):
        patch = np.zeros((code.mb - 1, code.z), dtype=np.uint8)
        for c, i in zip(*np.nonzero(batch.flips[f])):
            if not columns[c]:
                continue
            for b in range(1, code.mb):
                for col, shift in code.rows[b]:
                    if col == c:
                        patch[b - 1, (i - shift) % code.z] ^= 1
        assert np.array_equal(patched[f], plain[f] ^ patch)


def test_attempt_osd_bit_and_cost():
    code = codes.random_space_time("st_small", 3, 1, 4, 1, seed=52, logicals=3)
    mask = codes.commit_mask(code, 1)
    rng = np.random.default_rng(13)
    detectors = (rng.random((300, code.mb + 2, code.z)) < 0.3).astype(np.uint8)
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    result = decoder.decode_attempt(code.rows, code.nb, code.z, priors, detectors, code.logicals, 12, 1, code.bpr, 1,
                                    mask, osd=(6, 4))

    windows = list(zip(result.windows, result.window_osd))
    settled = np.all([w.converged | o.solved for w, o in windows], axis=0)
    solved = np.any([o.solved for _, o in windows], axis=0)
    assert np.array_equal(result.osd, settled & solved)
    assert np.array_equal(result.osd_cost, np.max([np.where(o.solved, o.cost, 0) for _, o in windows], axis=0))
    assert result.osd.any() and (~result.osd & solved).any()
    assert not (result.osd & result.converged).any()
