import numpy as np
import pytest

import codes
import decoder
import model as m

GF2 = codes.GF2


# codes


@pytest.fixture(scope="module")
def test_codes():
    return codes.test_codes()


@pytest.mark.parametrize("name", ["bb144", "hgp16", "bb90_r2"])
def test_supports_commute(test_codes, name):
    code = test_codes[name]
    code.check_limits()
    data = code.notes.get("data_nb", code.nb - code.mb)
    base = code.logicals[:, :data].reshape(len(code.logicals), -1)
    if code.rounds > 1:
        per_round = data // code.rounds
        base = code.logicals[:, :per_round].reshape(len(code.logicals), -1)
        for t in range(code.rounds):
            assert np.array_equal(code.logicals[:, t * per_round : (t + 1) * per_round], code.logicals[:, :per_round])
    assert not np.any(GF2(code.dual) @ GF2(base).T)
    assert not np.any(code.logicals[:, data:])


def test_code_parameters(test_codes):
    assert test_codes["bb144"].notes["k"] == 12
    assert test_codes["bb90_r2"].notes["k"] == 8
    assert test_codes["hgp16"].notes["k"] == 2


def test_stabilizers_have_no_logical_flip(test_codes):
    code = test_codes["bb144"]
    rng = np.random.default_rng(3)
    data = code.notes["data_nb"] * code.z
    for _ in range(5):
        combination = GF2(rng.integers(0, 2, size=(1, len(code.dual))).astype(np.uint8))
        stabilizer = np.asarray(combination @ GF2(code.dual), dtype=np.uint8)[0]
        error = np.zeros(code.n, dtype=np.uint8)
        error[:data] = stabilizer
        assert not code.syndrome(error).any()
        assert not code.logical_flips(error).any()


@pytest.mark.parametrize("name", ["bb144", "hgp16", "bb90_r2"])
def test_syndrome_against_galois(test_codes, name):
    code = test_codes[name]
    rng = np.random.default_rng(5)
    errors = (rng.random((4, code.n)) < 0.05).astype(np.uint8)
    expected = np.asarray(GF2(errors) @ GF2(code.parity()).T, dtype=np.uint8)
    assert np.array_equal(code.syndrome(errors), expected)


def test_bb_qc_form_is_the_group_algebra():
    code = codes.bivariate_bicycle("bb72", 6, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)], generator=(1, 1), measurement=False)
    assert code.notes["k"] == 12


# check-node arithmetic


def single_layer(q_values, syndrome=0, norm=12):
    q = np.array(q_values, dtype=np.int16).reshape(len(q_values), 1, 1)
    arith = decoder.Arithmetic(True, norm)
    delta, state = decoder.layer_update(arith, q, np.array([[syndrome]], dtype=bool), None)
    n1, n2, index, signs = state
    return delta[:, 0, 0].tolist(), int(n1[0, 0]), int(n2[0, 0]), int(index[0, 0])


def test_messages_hand_worked():
    # min1 3 on slot 1, min2 5; one negative input, so S = 1
    delta, n1, n2, index = single_layer([5, -3, 7])
    assert (n1, n2, index) == ((3 * 12) >> 4, (5 * 12) >> 4, 1)
    assert delta == [-2, 3, -2]


def test_syndrome_bit_flips_every_sign():
    delta, _, _, _ = single_layer([5, -3, 7], syndrome=1)
    assert delta == [2, -3, 2]


def test_tie_takes_lowest_slot():
    delta, n1, n2, index = single_layer([9, 4, 4])
    assert index == 1 and n1 == n2 == 3
    assert delta == [3, 3, 3]


def test_all_equal():
    delta, n1, n2, index = single_layer([-6, -6, -6, -6])
    assert index == 0 and n1 == n2 == 4
    assert delta == [-4, -4, -4, -4]


def test_zero_counts_as_positive():
    delta, n1, n2, index = single_layer([0, -2, 5])
    assert (index, n1, n2) == (0, 0, 1)
    # S = 1 from the single negative input, so edge 0 gets -n2 and the others zero
    assert delta == [-1, 0, 0]


def test_normalization_truncates_then_saturates():
    arith = decoder.Arithmetic(True, 13)
    assert arith.normalize(np.array([5, 7, 127])).tolist() == [4, 5, 31]
    arith = decoder.Arithmetic(True, 16)
    assert arith.normalize(np.array([31, 32, 127])).tolist() == [31, 31, 31]
    arith = decoder.Arithmetic(True, 1)
    assert arith.normalize(np.array([15, 16, 127])).tolist() == [0, 1, 7]


def test_single_edge_uses_missing_minimum():
    delta, n1, n2, index = single_layer([-9], norm=4)
    assert (n1, n2, index) == (2, 31, 0)
    assert delta == [31]


def test_extrinsic_saturates():
    arith = decoder.Arithmetic(True, 16)
    p = np.array([120, -120, 30], dtype=np.int16).reshape(3, 1, 1)
    old = (np.array([[20]]), np.array([[25]]), np.array([[2]], dtype=np.int8), np.array([[[1]], [[0]], [[0]]], dtype=bool))
    delta, state = decoder.layer_update(arith, p, np.zeros((1, 1), dtype=bool), old)
    # R_old = [-20, 20, 25], Q = [127 (clamped from 140), -127 (clamped from -140), 5]
    n1, n2, index, signs = state
    assert (int(n1[0, 0]), int(n2[0, 0]), int(index[0, 0])) == (5, 31, 2)
    assert delta[:, 0, 0].tolist() == [15, -15, -56]


# whole decoder against a scalar reference


def clamp(value):
    return max(-127, min(127, value))


def reference_layer(p, rows, r, z, syndrome, state, norm):
    """Scalar check-node update of one layer; returns the deltas and whether every check held."""
    deltas, satisfied = {}, True
    for i in range(z):
        cols = [(c, (i + s) % z) for c, s in rows[r]]
        reads = [p[k] for k in cols]
        if (sum(v < 0 for v in reads) + syndrome[r][i]) % 2:
            satisfied = False
        r_old = [0] * len(cols)
        if (r, i) in state:
            m1, m2, idx, sg = state[(r, i)]
            r_old = [(-1 if sg[j] else 1) * (m2 if j == idx else m1) for j in range(len(cols))]
        q = [clamp(reads[j] - r_old[j]) for j in range(len(cols))]
        mags = [abs(v) for v in q]
        idx = min(range(len(q)), key=lambda j: (mags[j], j))
        m2 = min([mags[j] for j in range(len(q)) if j != idx], default=127)
        n1, n2 = min(31, mags[idx] * norm // 16), min(31, m2 * norm // 16)
        s = (syndrome[r][i] + sum(v < 0 for v in q)) % 2
        sg = [s ^ int(v < 0) for v in q]
        state[(r, i)] = (n1, n2, idx, sg)
        for j, k in enumerate(cols):
            deltas[k] = (-1 if sg[j] else 1) * (n2 if j == idx else n1) - r_old[j]
    return deltas, satisfied


def reference_confidence(p, nb, z, supports):
    confidence, correction = 127, 0
    for l, support in enumerate(supports):
        members = [(c, i) for c in range(nb) for i in range(z) if support[c][i]]
        if members:
            correction |= (sum(p[k] < 0 for k in members) % 2) << l
            confidence = min(confidence, min(abs(p[k]) for k in members))
    return confidence, correction


def reference_decode(rows, nb, z, priors, syndrome, supports, norm, cap, depth):
    """Frame-at-a-time decoder that walks the pipeline one cycle at a time."""
    p = {(c, i): clamp(int(priors[c][i])) for c in range(nb) for i in range(z)}
    if not syndrome.any() and min(p.values()) >= 0:
        return True, 0, 127, 0
    masks = [set(c for c, _ in row) for row in rows]
    state, history, last = {}, [], {}
    first, last_issue, satisfied, flips, pending = {}, {}, {}, {}, {}
    iteration, unissued, cycle = 1, list(range(len(rows))), 0
    while True:
        if unissued:
            recent = set()
            for when, mask in history:
                if 1 <= cycle - when <= depth - 1:
                    recent |= mask
            eligible = [r for r in unissued if r not in last or cycle - last[r] >= depth]
            if eligible:
                r = min(eligible, key=lambda x: (len(masks[x] & recent), x))
                unissued.remove(r)
                history.append((cycle, masks[r]))
                last[r] = cycle
                first.setdefault(iteration, cycle)
                last_issue[iteration] = cycle
                deltas, ok = reference_layer(p, rows, r, z, syndrome, state, norm)
                satisfied[iteration] = satisfied.get(iteration, True) and ok
                pending[cycle + depth - 1] = deltas
                if not unissued and iteration < cap:
                    iteration, unissued = iteration + 1, list(range(len(rows)))
        if cycle in pending:
            flipped = False
            for k, d in pending.pop(cycle).items():
                after = clamp(p[k] + d)
                flipped |= (after < 0) != (p[k] < 0)
                p[k] = after
            flips[cycle] = flipped
        for k in list(last_issue):
            if last_issue[k] + depth - 1 != cycle or (k == iteration and unissued):
                continue
            stable = not any(flips.get(t, False) for t in range(first[k], cycle + 1))
            if satisfied[k] and stable:
                return (True, k) + reference_confidence(p, nb, z, supports)
            if k == cap:
                sweep = all(reference_layer(p, rows, r, z, syndrome, {}, norm)[1] for r in range(len(rows)))
                return (sweep, cap) + reference_confidence(p, nb, z, supports)
        cycle += 1


@pytest.mark.parametrize("seed", range(6))
@pytest.mark.parametrize("depth", [1, 4])
def test_decoder_matches_scalar_reference(seed, depth):
    rng = np.random.default_rng(seed)
    mb = [1, 2, 3, 3, 4, 6][seed]
    code = codes.random_code("ref", mb, 6, 4 + seed, min(4, 6), seed=seed, logicals=3)
    priors = rng.integers(-3, 14, size=(code.nb, code.z))
    frames = 12
    syndromes = (rng.random((frames, code.mb, code.z)) < 0.25).astype(np.uint8)
    syndromes[0] = 0
    norm, cap = int(rng.integers(6, 17)), int(rng.integers(1, 9))
    result = decoder.decode(code.rows, code.nb, code.z, priors, syndromes, code.logicals, norm, cap, depth)
    for f in range(frames):
        expected = reference_decode(code.rows, code.nb, code.z, priors, syndromes[f], code.logicals, norm, cap, depth)
        got = (bool(result.converged[f]), int(result.iterations[f]), int(result.confidence[f]), int(result.correction[f]))
        assert got == expected, f"frame {f}"


def test_float_model_follows_fixed_when_nothing_saturates():
    code = codes.gross_code()
    rng = np.random.default_rng(9)
    errors = codes.sample_errors(code, 0.004, 0.004, 200, rng)
    syndromes = code.syndrome(errors).reshape(200, code.mb, code.z)
    fixed = decoder.decode(code.rows, code.nb, code.z, 8, syndromes, code.logicals, 16, 8, fixed=True)
    real = decoder.decode(code.rows, code.nb, code.z, 8.0, syndromes, code.logicals, 16, 8, fixed=False)
    assert np.mean(fixed.converged == real.converged) > 0.95


# scheduler


def test_schedule_least_overlap():
    rows = [[(0, 0), (1, 0)], [(0, 0), (2, 0)], [(3, 0), (4, 0)], [(1, 0), (2, 0)]]
    schedule = decoder.build_schedule(rows, 4, 2)
    assert [(i.cycle, i.layer, i.iteration) for i in schedule.issues] == [
        (0, 0, 1), (1, 2, 1), (2, 1, 1), (3, 3, 1), (4, 0, 2), (5, 2, 2), (6, 1, 2), (7, 3, 2)
    ]


def test_schedule_depth_one_is_natural_order():
    rows = [[(0, 0), (1, 0)], [(0, 0), (2, 0)], [(3, 0), (4, 0)], [(1, 0), (2, 0)]]
    schedule = decoder.build_schedule(rows, 1, 2)
    assert [i.layer for i in schedule.issues] == [0, 1, 2, 3, 0, 1, 2, 3]


def test_schedule_bubbles_for_short_codes():
    one = decoder.build_schedule([[(0, 0)]], 4, 3)
    assert [i.cycle for i in one.issues] == [0, 4, 8]
    two = decoder.build_schedule([[(0, 0)], [(1, 0)]], 4, 2)
    assert [(i.cycle, i.layer) for i in two.issues] == [(0, 0), (1, 1), (4, 0), (5, 1)]
    assert two.last_writeback(1) == 4


def test_full_size_never_bubbles():
    code = codes.full_size_code()
    schedule = decoder.build_schedule(code.rows, 4, 4)
    assert [i.cycle for i in schedule.issues] == list(range(32))


# convergence corner cases


def test_iteration_zero():
    code = codes.gross_code()
    zero = np.zeros((1, code.mb, code.z), dtype=np.uint8)
    result = decoder.decode(code.rows, code.nb, code.z, 14, zero, code.logicals, 12, 32)
    assert (result.converged[0], result.iterations[0], result.confidence[0], result.correction[0]) == (True, 0, 127, 0)
    priors = np.full((code.nb, code.z), 14)
    priors[2, 3] = -1
    result = decoder.decode(code.rows, code.nb, code.z, priors, zero, code.logicals, 12, 32)
    assert result.iterations[0] > 0


def test_cap_one_can_converge_through_the_sweep():
    code = codes.gross_code()
    error = np.zeros(code.n, dtype=np.uint8)
    error[5] = 1
    syndrome = code.syndrome(error).reshape(1, code.mb, code.z)
    result = decoder.decode(code.rows, code.nb, code.z, 14, syndrome, code.logicals, 12, 1)
    assert result.iterations[0] == 1 and result.converged[0]


# block model: framing, commit, decision


def small_block(rounds=1):
    block = m.Block(m.SMALL)
    code = codes.random_code("framing", 3, 4, 3, 3, seed=1, logicals=2, rounds=rounds)
    write = block.apb_write
    write(m.REG_GEOMETRY, code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20)
    write(m.REG_DECODE, 12 | 8 << 8 | 2 << 16)
    for r, row in enumerate(code.rows):
        for j, (col, shift) in enumerate(row):
            write(m.REG_SLOT_BASE + (r * 16 + j) * 4, shift | col << 8 | 1 << 16)
    for col in range(code.nb):
        write(m.REG_LLR_BASE + col * 64, 0x0A0A0A0A)
    assert write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.configured and not block.commit_error
    write(m.REG_CTRL, 1)
    return block


def beat(block, tag, round_index=0, last=False, outcome=0, data=0):
    return block.beat(data, tag | round_index << 8 | outcome << 11, int(last))


def status(word):
    return (word & 0xFF, (word >> 10) & 3, (word >> 41) & 0xFFFF)


def test_good_job_and_zero_syndrome():
    block = small_block()
    beat(block, 1)
    beat(block, 1)
    (word,) = beat(block, 1, last=True, outcome=0x0003)
    assert status(word) == (1, m.STATUS_DECODED, 0x0003)
    assert (word >> 9) & 1 and (word >> 12) & 0x3F == 0 and (word >> 18) & 0x7F == 127


def test_rule_a_lost_last_beat():
    block = small_block()
    beat(block, 1)
    beat(block, 1)
    (word,) = beat(block, 2)
    assert status(word) == (1, m.STATUS_FRAME_ERROR, 0)
    beat(block, 2)
    (word,) = beat(block, 2, last=True)
    assert status(word)[:2] == (2, m.STATUS_DECODED)


def test_rule_b_round_mismatch_discards_to_tlast():
    block = small_block(rounds=3)
    beat(block, 1, 0)
    (word,) = beat(block, 1, 2)
    assert status(word) == (1, m.STATUS_FRAME_ERROR, 0)
    assert block.state == m.DISCARD
    assert beat(block, 1, 2, last=True) == []
    assert block.state == m.IDLE


def test_rule_b_tag_change_and_new_job_from_discard():
    block = small_block(rounds=3)
    beat(block, 1, 0)
    (word,) = beat(block, 9, 1)
    assert status(word)[:2] == (1, m.STATUS_FRAME_ERROR)
    assert beat(block, 1, 0) == []
    beat(block, 2, 0)
    beat(block, 2, 1)
    (word,) = beat(block, 2, 2, last=True)
    assert status(word)[:2] == (2, m.STATUS_DECODED)


def test_rule_c_idle_drops_until_tlast():
    block = small_block(rounds=3)
    assert beat(block, 4, 1) == [] and block.state == m.DISCARD
    assert beat(block, 4, 2, last=True) == [] and block.state == m.IDLE
    assert beat(block, 4, 1, last=True) == [] and block.state == m.IDLE


def test_rule_d_early_tlast_keeps_outcome():
    block = small_block()
    beat(block, 1)
    (word,) = beat(block, 1, last=True, outcome=0xBEEF)
    assert status(word) == (1, m.STATUS_FRAME_ERROR, 0xBEEF)
    assert block.state == m.IDLE


def test_rule_e_missing_tlast():
    block = small_block()
    beat(block, 1)
    beat(block, 1)
    (word,) = beat(block, 1, outcome=0x1111)
    assert status(word) == (1, m.STATUS_FRAME_ERROR, 0)
    assert block.state == m.DISCARD
    assert beat(block, 1, last=True) == []


def one_row_block():
    block = m.Block(m.SMALL)
    write = block.apb_write
    write(m.REG_GEOMETRY, 1 | 4 << 4 | 4 << 9 | 1 << 16 | 1 << 20)
    write(m.REG_DECODE, 12 | 8 << 8)
    write(m.REG_THRESHOLD, 0x00F0 << 16)
    for slot in range(4):
        write(m.REG_SLOT_BASE + slot * 4, (slot * 3 + 1) % 4 | slot << 8 | 1 << 16)
    for col in range(4):
        write(m.REG_LLR_BASE + col * 64, 0x0A0A0A0A)
    assert write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.configured and not block.commit_error
    write(m.REG_CTRL, 1)
    return block


@pytest.mark.parametrize("tag", [0, 5])
def test_discard_starts_any_tag_before_the_first_job(tag):
    block = one_row_block()
    assert beat(block, tag, 1, data=0xBEEF) == [] and block.state == m.DISCARD
    (word,) = beat(block, tag, 0, last=True, outcome=0xA50F, data=0xF0)
    assert word == m.decision_word(tag, 1, 1, m.STATUS_DECODED, 0, 127, 0, 0xA50F)
    assert block.state == m.IDLE and block.live["tag_gaps"] == 0 and block.live["frame_errors"] == 0

    # once a job has started, a round-0 beat of its tag ends no discard
    assert beat(block, tag, 1) == [] and block.state == m.DISCARD
    assert beat(block, tag, 0, last=True) == [] and block.state == m.IDLE
    assert len(block.decisions) == 1


def test_flush_and_tag_gap():
    block = small_block()
    beat(block, 1)
    block.apb_write(m.REG_CMD, m.CMD_FLUSH)
    assert status(block.decisions[-1]) == (1, m.STATUS_FRAME_ERROR, 0)
    block.apb_write(m.REG_CMD, m.CMD_FLUSH)
    assert len(block.decisions) == 1
    beat(block, 5)
    beat(block, 5)
    beat(block, 5, last=True)
    assert block.live["tag_gaps"] == 1 and block.irq_status & (1 << m.IRQ_TAG_GAP)
    assert block.live["frame_errors"] == 1


def test_commit_rules():
    block = small_block()
    block.apb_write(m.REG_DECODE, 0 | 40 << 8)
    block.apb_write(m.REG_CMD, m.CMD_COMMIT)
    assert block.commit_error == (1 << m.CERR_ITER_CAP) | (1 << m.CERR_DECODE)
    block.apb_write(m.REG_DECODE, 12 | 8 << 8)
    block.apb_write(m.REG_SLOT_BASE, 3 | 1 << 8 | 1 << 16)
    block.apb_write(m.REG_SLOT_BASE + 4, 0 | 1 << 8 | 1 << 16)
    block.apb_write(m.REG_CMD, m.CMD_COMMIT)
    assert block.commit_error == (1 << m.CERR_SHIFT) | (1 << m.CERR_SLOT_DUP)


def test_refused_reads_and_writes():
    block = small_block()
    unmapped = (0x01C, 0x080, 0x0A4, 0x0BC, 0x110, 0x480, m.REG_LLR_BASE + 64 * 6, m.REG_SUPPORT_BASE + 128 * 6)
    for addr in unmapped:
        assert block.apb_read(addr) == (0, 1)
        assert block.apb_write(addr, 0xFFFFFFFF) == 1
    for addr in (m.REG_CTRL + 2, m.REG_OUTCOME_MAP + 1, m.REG_SLOT_BASE + 3, m.REG_LLR_BASE + 1):
        before = block.apb_read(addr & ~3)
        assert block.apb_read(addr)[1] == 1
        assert block.apb_write(addr, 0) == 1
        assert block.apb_read(addr & ~3) == before
    assert block.apb_read(m.REG_CMD) == (0, 0)


def test_commit_mid_job_keeps_the_old_bank():
    block = small_block()
    beat(block, 1)
    block.apb_write(m.REG_THRESHOLD, 0x0001 << 16)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.busy
    assert block.apb_write(m.REG_THRESHOLD, 5) == 1
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 1
    beat(block, 1)
    (old,) = beat(block, 1, last=True, outcome=1)
    assert not block.busy and block.banks[0].check_mask == block.banks[1].check_mask == 1
    block.settled = True
    beat(block, 2)
    beat(block, 2)
    (new,) = beat(block, 2, last=True, outcome=1)
    assert (old >> 8) & 1 == 1 and (new >> 8) & 1 == 0


def test_detector_xor_round_trip():
    rng = np.random.default_rng(2)
    detectors = rng.integers(0, 2, size=(8, 5)).astype(np.uint8)
    raw = m.raw_beats(detectors, 2)
    job = m.Job(tag=0, bank=m.Bank(m.FULL, mb=8, z=5, bpr=2, rounds=4))
    job.beats = [m.pack_lanes(row) for row in raw]
    assert np.array_equal(m.detector_bits(job), detectors)


def test_decision_fields():
    word = m.decision_word(0xA5, 1, 1, 0, 32, 127, 0xFFFF, 0x8001)
    assert word == 0xA5 | 1 << 8 | 1 << 9 | 32 << 12 | 127 << 18 | 0xFFFF << 25 | 0x8001 << 41
    assert word >> 57 == 0
