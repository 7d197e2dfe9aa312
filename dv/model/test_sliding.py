import numpy as np
import pytest

import codes
import decoder
import model as m
import vectors

GF2 = codes.GF2


# windowed test codes


@pytest.fixture(scope="module")
def toric():
    return codes.toric_window(4, 4, 6)


def test_toric_window_code(toric):
    toric.check_limits()
    assert (toric.mb, toric.nb, toric.z, toric.bpr) == (8, 24, 12, 2)
    base = toric.logicals[:, :4].reshape(len(toric.logicals), -1)
    assert toric.notes["k"] == 2
    assert not np.any(GF2(toric.dual) @ GF2(base).T)
    for t in range(toric.rounds):
        assert np.array_equal(toric.logicals[:, 4 * t : 4 * t + 4], toric.logicals[:, :4])
    assert not np.any(toric.logicals[:, 16:])


@pytest.mark.parametrize("commit_rounds", [1, 2, 3])
def test_commit_mask_meets_rule_8(toric, commit_rounds):
    mask = codes.commit_mask(toric, commit_rounds)
    data = [4 * t + d for t in range(commit_rounds) for d in range(4)]
    meas = [16 + 2 * t + r for t in range(commit_rounds) for r in range(2)]
    assert mask == sum(1 << col for col in data + meas)
    assert codes.required_mask(toric, commit_rounds) | mask == mask

    session = vectors.Session("rule8")
    session.program(toric, vectors.prior_table(toric, 0.01, 0.005), sliding=(1, commit_rounds, mask))
    assert session.block.commit_error == 0
    for col in data + meas:
        session.program(toric, vectors.prior_table(toric, 0.01, 0.005), sliding=(1, commit_rounds, mask & ~(1 << col)))
        expected = 1 << m.CERR_SLIDING if (codes.required_mask(toric, commit_rounds) >> col) & 1 else 0
        assert session.block.commit_error == expected
        session.block.settled = True


def test_attempt_syndromes_against_galois(toric):
    whole = codes.attempt_code(toric, 2, 4)
    assert (whole.rounds, whole.mb) == (10, 20)
    rng = np.random.default_rng(4)
    errors = (rng.random((3, whole.n)) < 0.03).astype(np.uint8)
    expected = np.asarray(GF2(errors) @ GF2(whole.parity()).T, dtype=np.uint8)
    assert np.array_equal(whole.syndrome(errors), expected)
    assert np.array_equal(whole.parity()[: toric.mb * toric.z, : 16 * toric.z], toric.parity()[:, : 16 * toric.z])


# carry


def test_carry_hand_worked():
    # block-row 1 is carried and block-columns 0 and 2 are committed (W 2, BPR 1, C 1)
    rows = [[(0, 1), (2, 0)], [(1, 0), (0, 3), (3, 0), (2, 0)]]
    syndrome = np.array([[[0, 0, 0, 0], [1, 0, 1, 0]]], dtype=np.uint8)
    posterior = np.full((1, 4, 4), 9)
    posterior[0, 0, 3] = -4
    posterior[0, 2, 1] = -1
    posterior[0, 0, 1] = 0
    posterior[0, 1, :] = -7
    posterior[0, 3, 2] = -2
    columns = np.array([True, False, True, False])
    # lane i is the syndrome XOR hard(0, (i + 3) mod 4) XOR hard(2, i), and a zero posterior is positive
    assert decoder.carry(rows, 4, syndrome, posterior, 1, columns)[0].tolist() == [[0, 1, 1, 0]]


def test_carry_two_rows_per_round():
    # block-rows 2 and 3 are carried into block-rows 0 and 1 (W 2, BPR 2, C 1)
    rows = [[(0, 0)], [(1, 0)], [(2, 1), (0, 2)], [(3, 0), (1, 1)]]
    syndrome = np.zeros((1, 4, 3), dtype=np.uint8)
    syndrome[0, 2] = [1, 1, 0]
    posterior = np.full((1, 4, 3), 5)
    posterior[0, 0, 0] = -3
    posterior[0, 1, 2] = -3
    posterior[0, 2, :] = -3
    columns = np.array([True, True, False, False])
    # row 2 lane i takes hard(0, (i + 2) mod 3), set for lane 1
    # row 3 lane i takes hard(1, (i + 1) mod 3), set for lane 1
    assert decoder.carry(rows, 3, syndrome, posterior, 2, columns)[0].tolist() == [[1, 0, 0], [0, 1, 0]]


def test_uncommitted_columns_do_not_reach_the_carry(toric):
    rng = np.random.default_rng(8)
    mask = codes.commit_mask(toric, 2)
    columns = np.array([(mask >> c) & 1 for c in range(toric.nb)], dtype=bool)
    syndrome = (rng.random((5, toric.mb, toric.z)) < 0.3).astype(np.uint8)
    posterior = rng.integers(-20, 20, size=(5, toric.nb, toric.z))
    other = posterior.copy()
    other[:, ~columns] = -other[:, ~columns] - 1
    assert np.array_equal(decoder.carry(toric.rows, toric.z, syndrome, posterior, 4, columns),
                          decoder.carry(toric.rows, toric.z, syndrome, other, 4, columns))


def test_iteration_zero_middle_window(toric):
    priors = vectors.prior_table(toric, 0.01, 0.005)
    detectors = np.zeros((1, toric.mb + 4, toric.z), dtype=np.uint8)
    detectors[0, toric.mb + 1, 3] = 1
    result = vectors.decode_attempts(toric, priors, detectors, 2, codes.commit_mask(toric, 2))
    first, second = result.windows
    assert (first.converged[0], first.iterations[0], first.confidence[0], first.correction[0]) == (True, 0, 127, 0)
    assert second.iterations[0] > 0
    assert result.iterations[0] == second.iterations[0]


# design-review finding W1


@pytest.mark.parametrize("commit_rounds", [1, 2, 3])
def test_w1_measurement_error_in_the_last_committed_round(toric, commit_rounds):
    k = 3
    mask = codes.commit_mask(toric, commit_rounds)
    whole = codes.attempt_code(toric, commit_rounds, k + 1)
    meas_first = whole.rounds * 4
    priors = vectors.prior_table(toric, 0.01, 0.005)
    errors = []
    for j in range(k):
        last = j * commit_rounds + commit_rounds - 1
        for row in range(2):
            for lane in range(toric.z):
                error = np.zeros(whole.n, dtype=np.uint8)
                error[(meas_first + 2 * last + row) * toric.z + lane] = 1
                errors.append(error)
    errors = np.array(errors)
    detectors = whole.syndrome(errors).reshape(len(errors), whole.mb, whole.z).astype(np.uint8)
    result = vectors.decode_attempts(toric, priors, detectors, commit_rounds, mask, norm=14)
    assert result.converged.all() and not result.correction.any()

    # the committing window takes the error, and nothing of it reaches the window after
    for index, error in enumerate(errors):
        j = index // (2 * toric.z)
        assert result.windows[j].iterations[index] > 0
        assert result.windows[j + 1].iterations[index] == 0


def test_w1_decision_through_the_block(toric):
    session = vectors.Session("w1")
    priors = vectors.prior_table(toric, 0.01, 0.005)
    session.program(toric, priors, norm=14, threshold=4, mask=0xFFFF, sliding=vectors.sliding_words(toric, 1))
    session.enable()
    whole = codes.attempt_code(toric, 1, 3)
    error = np.zeros(whole.n, dtype=np.uint8)
    error[(whole.rounds * 4 + 2 * 1 + 1) * toric.z + 5] = 1
    detectors = whole.syndrome(error).reshape(whole.mb, whole.z).astype(np.uint8)
    session.job(toric, detectors, 0)
    word = session.block.decisions[-1]
    assert (word >> 8) & 1 and (word >> 9) & 1 and (word >> 25) & 0xFFFF == 0
    assert session.block.live_windows == 3


# framing


def test_round_index_rule():
    assert [m.round_index(n) for n in range(17)] == [0, 1, 2, 3, 4, 5, 6, 7, 1, 2, 3, 4, 5, 6, 7, 1, 2]
    assert all(m.round_index(n) == n % 8 for n in range(8))


def small_sliding(commit_rounds=1, cap=4, enable=1):
    code = vectors.space_time_small()
    session = vectors.Session("small", m.SMALL)
    priors = np.full((code.nb, code.z), 6)
    session.program(code, priors, cap=cap, threshold=0, sliding=(enable, commit_rounds, codes.commit_mask(code, commit_rounds)))
    session.enable()
    return session, code


def test_long_attempt_wraps_the_round_index():
    session, code = small_sliding()
    detectors = np.zeros((code.mb + 14, code.z), dtype=np.uint8)
    session.job(code, detectors, 0x00AA)
    word = session.block.decisions[-1]
    assert (word >> 10) & 3 == m.STATUS_DECODED and (word >> 41) & 0xFFFF == 0x00AA
    assert session.block.live_windows == 15

    # round 8 with index 0, as counting modulo 8 gives, is refused
    tag = session.next_tag()
    for n in range(9):
        session.beat(0, tag, 0 if n == 8 else m.round_index(n), False)
    assert (session.block.decisions[-1] >> 10) & 3 == m.STATUS_FRAME_ERROR
    assert session.block.state == m.DISCARD


def test_middle_and_good_closes():
    session, code = small_sliding(commit_rounds=2)
    block = session.block
    tag = session.next_tag()
    for n in range(3):
        session.beat(0, tag, m.round_index(n), False)
    assert block.state == m.OPEN and block.job.window == 1 and block.job.row == 1 and block.live_windows == 1
    session.beat(0, tag, 3, False)
    assert block.job.row == 2 and not block.decisions
    session.beat(0, tag, 4, True, 0x0F)
    assert len(block.decisions) == 1 and block.state == m.IDLE and block.live_windows == 2


def test_window_end_without_tlast_is_rule_e_with_the_enable_clear():
    session, code = small_sliding(enable=0)
    tag = session.next_tag()
    for n in range(3):
        session.beat(0, tag, n, False)
    assert (session.block.decisions[-1] >> 10) & 3 == m.STATUS_FRAME_ERROR
    assert session.block.state == m.DISCARD and session.block.live_windows == 0


def test_frame_error_ends_the_whole_attempt():
    session, code = small_sliding()
    tag = session.next_tag()
    for n in range(5):
        session.beat(1, tag, m.round_index(n), False)
    assert session.block.live_windows == 3
    session.beat(0, tag, 5, True, 0xBEEF)
    assert len(session.block.decisions) == 1
    word = session.block.decisions[-1]
    assert (word >> 10) & 3 == m.STATUS_DECODED

    tag = session.next_tag()
    for n in range(4):
        session.beat(1, tag, m.round_index(n), False)
    session.write(m.REG_CMD, m.CMD_FLUSH)
    word = session.block.decisions[-1]
    assert (word >> 10) & 3 == m.STATUS_FRAME_ERROR and (word >> 41) & 0xFFFF == 0
    assert session.block.state == m.DISCARD
    session.beat(0, tag, 4, False)
    session.beat(0, tag, 5, True)
    assert session.block.state == m.IDLE and len(session.block.decisions) == 2


def test_flush_with_no_job_open_ends_discard():
    session, code = small_sliding()
    session.beat(0, 9, 2, False)
    assert session.block.state == m.DISCARD
    session.write(m.REG_CMD, m.CMD_FLUSH)
    assert session.block.state == m.IDLE and not session.block.decisions


def test_commit_during_an_attempt_keeps_its_bank():
    session, code = small_sliding(commit_rounds=2)
    block = session.block
    tag = session.next_tag()
    for n in range(4):
        session.beat(0, tag, m.round_index(n), False)
    session.program(code, np.full((code.nb, code.z), 6), cap=2, sliding=(1, 1, codes.commit_mask(code, 1)), commit=False)
    assert session.write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.busy
    session.write(m.REG_CTRL, 0)
    session.beat(0, tag, 4, True)
    assert not block.busy and block.banks[block.active].commit_rounds == 1
    assert block.live_windows == 2


# attempt result


def test_attempt_result_folds_every_window():
    code = vectors.space_time_small()
    rng = np.random.default_rng(12)
    priors = rng.integers(2, 12, size=(code.nb, code.z))
    detectors = (rng.random((200, code.mb + 4, code.z)) < 0.2).astype(np.uint8)
    mask = codes.commit_mask(code, 1)
    result = vectors.decode_attempts(code, priors, detectors, 1, mask, cap=4)
    windows = result.windows
    assert len(windows) == 5
    assert np.array_equal(result.converged, np.logical_and.reduce([w.converged for w in windows]))
    assert np.array_equal(result.iterations, np.max([w.iterations for w in windows], axis=0))
    assert np.array_equal(result.confidence, np.min([w.confidence for w in windows], axis=0))
    assert np.array_equal(result.correction, np.bitwise_xor.reduce([w.correction for w in windows]))

    # a middle window's pass sees the committed block-columns only
    supports = code.logicals * np.array([(mask >> c) & 1 for c in range(code.nb)], dtype=np.uint8)[None, :, None]
    arith = decoder.Arithmetic(True, 12)
    confidence, correction = decoder.confidence_pass(arith, windows[0].posterior, supports)
    live = ~(windows[0].converged & (windows[0].iterations == 0))
    assert np.array_equal(confidence[live], windows[0].confidence[live])
    assert np.array_equal(correction[live], windows[0].correction[live])


@pytest.mark.parametrize("name", ["toric", "space_time"])
def test_block_matches_the_vectorized_attempts(name, toric):
    code = toric if name == "toric" else vectors.space_time_bpr1()
    rng = np.random.default_rng(21)
    commit_rounds = 2 if name == "toric" else 3
    priors = vectors.prior_table(code, 0.01, 0.005)
    session = vectors.Session(name)
    session.program(code, priors, norm=14, threshold=6, mask=0x00FF, sliding=vectors.sliding_words(code, commit_rounds))
    session.enable()
    for k in (0, 1, 3):
        detectors, flips = vectors.attempt_errors(code, commit_rounds, k + 1, 0.015, 4, rng)
        result = vectors.decode_attempts(code, priors, detectors, commit_rounds, codes.commit_mask(code, commit_rounds),
                                         norm=14)
        for index in range(4):
            session.job(code, detectors[index], int(flips[index]))
            fields = (bool(result.converged[index]), int(result.iterations[index]), int(result.confidence[index]),
                      int(result.correction[index]))
            word, _, _ = m.decision(session.block.banks[session.block.active], session.tag - 1, int(flips[index]), *fields)
            assert session.block.decisions[-1] == word


# commit rules


def rule_bank(**fields):
    bank = m.Bank(m.FULL, mb=4, nb=6, z=8, rounds=2, bpr=2, sliding=1, commit_rounds=1, commit_mask=0b000011)
    for r, row in enumerate([[(0, 1), (1, 0)], [(1, 2)], [(2, 0), (0, 5)], [(3, 1), (4, 0), (5, 0)]]):
        for j, (col, shift) in enumerate(row):
            bank.slots[r, j] = (1, col, shift)
    for key, value in fields.items():
        setattr(bank, key, value)
    return bank


@pytest.mark.parametrize("fields, expected", [
    ({}, 0),
    ({"rounds": 1, "bpr": 4}, 1 << m.CERR_SLIDING),
    ({"commit_rounds": 0}, 1 << m.CERR_SLIDING),
    ({"commit_rounds": 2}, 1 << m.CERR_SLIDING),
    ({"commit_rounds": 9}, 1 << m.CERR_SLIDING),
    ({"commit_mask": 0b000001}, 1 << m.CERR_SLIDING),
    ({"commit_mask": 0b111111}, 0),
    ({"commit_mask": 0b000011 | 1 << 20}, 0),
    ({"sliding": 0, "commit_rounds": 0, "commit_mask": 0}, 0),
    ({"sliding": 0, "commit_rounds": 7}, 0),
    ({"commit_rounds": 0, "iter_cap": 0}, 1 << m.CERR_SLIDING | 1 << m.CERR_ITER_CAP),
])
def test_rule_8(fields, expected):
    assert rule_bank(**fields).validate() == expected


def test_rules_2_to_5_look_below_mb_only():
    bank = rule_bank()
    bank.slots[5, 0] = (1, 2, 3)
    bank.slots[5, 1] = (1, 2, 40)
    bank.slots[6, 0] = (1, 23, 9)
    assert bank.validate() == 0
    bank.slots[3, 3] = (1, 3, 0)
    assert bank.validate() == 1 << m.CERR_SLOT_DUP
    bank.slots[3, 3] = (1, 0, 8)
    assert bank.validate() == 1 << m.CERR_SHIFT


def test_sliding_registers():
    block = m.Block(m.FULL)
    block.apb_write(m.REG_SLIDING, 0xFFFFFFFF)
    block.apb_write(m.REG_COMMIT_MASK, 0xFFFFFFFF)
    assert block.apb_read(m.REG_SLIDING) == (0xF1, 0)
    assert block.apb_read(m.REG_COMMIT_MASK) == (0xFFFFFF, 0)
    small = m.Block(m.SMALL)
    small.apb_write(m.REG_SLIDING, 0xFFFFFFFF)
    small.apb_write(m.REG_COMMIT_MASK, 0xFFFFFFFF)
    assert small.apb_read(m.REG_SLIDING) == (0x31, 0)
    assert small.apb_read(m.REG_COMMIT_MASK) == (0x3F, 0)
    assert block.apb_read(m.REG_STAT_WINDOWS) == (0, 0) and block.apb_read(m.REG_STAT_OVERRUNS) == (0, 0)
    block.apb_write(m.REG_IRQ_ENABLE, 0xFF)
    assert block.apb_read(m.REG_IRQ_ENABLE) == (0x3F, 0)
    for addr in (0x080, 0x0A4, 0x110):
        assert block.apb_read(addr) == (0, 1)


# sliding decoding against one window


def test_sliding_against_one_window(toric, capsys):
    """Reported, not gated: W 2 and C 1 over four rounds against the four rounds as one window."""
    short = codes.toric_window(2, 4, 6)
    rng = np.random.default_rng(30)
    priors_short = vectors.prior_table(short, 0.01, 0.005)
    priors_long = vectors.prior_table(toric, 0.01, 0.005)
    detectors, flips = vectors.attempt_errors(short, 1, 3, 0.01, 400, rng)
    sliding = vectors.decode_attempts(short, priors_short, detectors, 1, codes.commit_mask(short, 1), norm=14)
    whole = decoder.decode(toric.rows, toric.nb, toric.z, priors_long, detectors, toric.logicals, 14, 32)
    same = (sliding.converged == whole.converged) & (~whole.converged | (sliding.correction == whole.correction))
    right = lambda r: r.converged & (r.correction == flips)
    with capsys.disabled():
        print(f"\nsliding W 2 C 1 against one window of 4 rounds, p 0.01: {same.mean():.1%} agree, "
              f"converged {sliding.converged.mean():.1%} and {whole.converged.mean():.1%}, "
              f"converged and right {right(sliding).mean():.1%} and {right(whole).mean():.1%}")
    assert len(same) == 400
