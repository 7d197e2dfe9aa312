import numpy as np
import pytest

import codes
import decoder
import model as m
import vectors


def sources_of(code, flag_beats):
    return vectors.erasure_sources(code, flag_beats)


# prior merge and iteration zero


def test_prior_merge_replaces_erased_columns_only():
    priors = np.array([[5, -3, 7], [9, 9, 9]])
    erased = np.array([[1, 0, 1], [0, 0, 1]], dtype=bool)
    merged = decoder.merge_priors(priors, erased[None], 2)
    assert merged[0].tolist() == [[2, -3, 2], [9, 9, 2]]


@pytest.mark.parametrize("fixed", [True, False])
def test_merge_matches_an_edited_table(fixed):
    code = codes.gross_code()
    rng = np.random.default_rng(3)
    priors = vectors.prior_table(code, 0.01, 0.01)
    syndromes, _ = vectors.error_syndromes(code, 0.03, 20, rng)
    erased = rng.random((20, code.nb, code.z)) < 0.05
    value = 0 if fixed else 0.5
    merged = decoder.decode(code.rows, code.nb, code.z, priors, syndromes, code.logicals, 12, 8, fixed=fixed,
                            erased=erased, erasure_prior=value)
    edited = np.where(erased, value, np.broadcast_to(priors, erased.shape))
    table = decoder.decode(code.rows, code.nb, code.z, edited, syndromes, code.logicals, 12, 8, fixed=fixed)
    for name in ("converged", "iterations", "confidence", "correction", "posterior"):
        assert np.array_equal(getattr(merged, name), getattr(table, name))
    assert merged.erased.tolist() == erased.reshape(20, -1).sum(axis=1).tolist()


@pytest.mark.parametrize("fixed", [True, False])
@pytest.mark.parametrize("prior", [0, 5, 127])
def test_erased_zero_syndrome_converges_at_iteration_1(fixed, prior):
    code = codes.gross_code()
    priors = vectors.prior_table(code, 0.01, 0.01)
    zero = np.zeros((2, code.mb, code.z), dtype=np.uint8)
    erased = np.zeros((2, code.nb, code.z), dtype=bool)
    erased[1, 4, 7] = True
    result = decoder.decode(code.rows, code.nb, code.z, priors, zero, code.logicals, 12, 32, fixed=fixed,
                            erased=erased, erasure_prior=prior)
    assert result.converged.all()
    assert result.iterations.tolist() == [0, 1]
    assert result.correction.tolist() == [0, 0]
    full = decoder.CONF_FULL if fixed else np.inf
    assert result.confidence[0] == full
    arith = decoder.Arithmetic(fixed, 12)
    expected, _ = decoder.confidence_pass(arith, result.posterior[1:], code.logicals)
    assert result.confidence[1] == expected[0]
    if fixed and prior == 0:
        assert result.confidence[1] < decoder.CONF_FULL


def test_window_without_erased_column_keeps_iteration_zero():
    block, code = erasure_block()
    named = [col for col, (_, word) in enumerate(sources_of(code, 2)) if word == 1]
    for col in named:
        block.apb_write(m.REG_ERASURE_SOURCE_BASE + 4 * col, 1 << 8)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    words = np.zeros((code.rounds * 2, code.z), dtype=np.uint8)
    words[1, 0] = 1
    (word,) = send(block, code, np.zeros((code.mb, code.z), np.uint8), words, 0)
    assert (word >> 12) & 0x3F == 0 and (word >> 18) & 0x7F == 127 and not (word >> 58) & 1


# block model


def erasure_block(flag_beats=2, prior=0, limit=m.ERASED_MAX, sliding=None):
    """Reduced build, three rounds of one block-row, Z 4; block-columns 0..2 read word 2t and 3..5 word 2t + 1."""
    code = vectors.space_time_small()
    block = m.Block(m.SMALL)
    write = block.apb_write
    write(m.REG_GEOMETRY, code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20)
    write(m.REG_DECODE, 12 | 8 << 8 | len(code.logicals) << 16)
    for r, row in enumerate(code.rows):
        for j, (col, shift) in enumerate(row):
            write(m.REG_SLOT_BASE + (r * 16 + j) * 4, shift | col << 8 | 1 << 16)
    for col in range(code.nb):
        write(m.REG_LLR_BASE + col * 64, 0x0A0A0A0A)
        for logical in range(len(code.logicals)):
            write(m.REG_SUPPORT_BASE + col * 128 + logical * 8, m.pack_lanes(code.logicals[logical, col]))
    if sliding:
        write(m.REG_SLIDING, 1 | sliding << 4)
        write(m.REG_COMMIT_MASK, codes.commit_mask(code, sliding))
    write(m.REG_ERASURE, flag_beats | prior << 8 | limit << 16)
    for col, (enable, word) in enumerate(sources_of(code, flag_beats)):
        write(m.REG_ERASURE_SOURCE_BASE + 4 * col, enable | word << 8)
    assert write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    write(m.REG_CTRL, 1)
    return block, code


def send(block, code, detectors, words, tag, outcome=0, flag_beats=2):
    raw = m.raw_beats(detectors, code.bpr)
    beats = vectors.interleave(raw, words, code.bpr, flag_beats)
    decisions = []
    for k, (data, index) in enumerate(beats):
        last = k == len(beats) - 1
        decisions += block.beat(m.pack_lanes(data), tag | index << 8 | (outcome if last else 0) << 11, int(last))
    return decisions


def expected_job(code, detectors, words, flag_beats=2, prior=0):
    erased = decoder.erased_columns(words[None], sources_of(code, flag_beats), code.nb, code.z)
    result = decoder.decode(code.rows, code.nb, code.z, np.full((code.nb, code.z), 10), detectors[None],
                            code.logicals, 12, 8, erased=erased, erasure_prior=prior)
    return result, int(erased.sum())


def test_flag_beats_are_not_xored_and_stay_out_of_the_zero_flag():
    block, code = erasure_block()
    rng = np.random.default_rng(5)
    for tag in range(12):
        detectors = (rng.random((code.mb, code.z)) < 0.2).astype(np.uint8)
        if tag % 3 == 0:
            detectors[:] = 0
        words = (rng.random((code.rounds * 2, code.z)) < 0.3).astype(np.uint8)
        (word,) = send(block, code, detectors, words, tag)
        result, count = expected_job(code, detectors, words)
        assert (word >> 10) & 3 == m.STATUS_DECODED
        assert (word >> 9) & 1 == result.converged[0]
        assert (word >> 12) & 0x3F == result.iterations[0]
        assert (word >> 18) & 0x7F == result.confidence[0]
        assert (word >> 25) & 0xFFFF == result.correction[0]
        assert (word >> 58) & 1 == (count > 0)
        if not detectors.any() and count:
            assert (word >> 12) & 0x3F == 1


def test_erased_count_over_middle_and_final_windows():
    commit_rounds = 1
    block, code = erasure_block(sliding=commit_rounds)
    mask = codes.commit_mask(code, commit_rounds)
    rounds = code.rounds + 2 * commit_rounds
    words = np.zeros((rounds * 2, code.z), dtype=np.uint8)
    # one lane of round 0 data, counted by window 0; two lanes of round 2 ancillas, held by
    # windows 0 to 2 and counted by the final window only
    words[0, 1] = 1
    words[5, 0] = words[5, 3] = 1
    detectors = np.zeros((code.mb + 2 * commit_rounds * code.bpr, code.z), dtype=np.uint8)
    result = decoder.decode_attempt(code.rows, code.nb, code.z, np.full((code.nb, code.z), 10), detectors[None],
                                    code.logicals, 12, 8, code.bpr, commit_rounds, mask, flags=words[None],
                                    flag_beats=2, sources=sources_of(code, 2))
    data_words = sum(1 for enable, word in sources_of(code, 2) if enable and word == 0)
    meas_words = sum(1 for enable, word in sources_of(code, 2) if enable and word == 1)
    assert result.erased[0] == data_words + 2 * meas_words
    (word,) = send(block, code, detectors, words, 0)
    assert block.live_erased_hist[min(15, int(result.erased[0]))] == 1
    assert (word >> 58) & 1 and (word >> 12) & 0x3F == 1


def test_flag_words_of_retained_rounds_are_carried():
    commit_rounds = 1
    block, code = erasure_block(sliding=commit_rounds)
    rng = np.random.default_rng(8)
    mask = codes.commit_mask(code, commit_rounds)
    for tag in range(6):
        k = tag % 3
        rows = code.mb + k * commit_rounds * code.bpr
        detectors = (rng.random((rows, code.z)) < 0.15).astype(np.uint8)
        words = (rng.random((rows // code.bpr * 2, code.z)) < 0.2).astype(np.uint8)
        (word,) = send(block, code, detectors, words, tag)
        result = decoder.decode_attempt(code.rows, code.nb, code.z, np.full((code.nb, code.z), 10), detectors[None],
                                        code.logicals, 12, 8, code.bpr, commit_rounds, mask, flags=words[None],
                                        flag_beats=2, sources=sources_of(code, 2))
        assert (word >> 25) & 0xFFFF == result.correction[0]
        assert (word >> 18) & 0x7F == result.confidence[0]
        assert (word >> 58) & 1 == (result.erased[0] > 0)


def test_count_saturates():
    assert decoder.erased_count(np.ones((1, 24, 64), dtype=bool))[0] == 1536
    job = m.Job(tag=0, bank=m.Bank(m.FULL, mb=1, nb=1, z=2, rounds=1, bpr=1))
    for _ in range(43):
        job.fold(True, 1, 127, 0, erased=1536)
    assert job.erased == m.ERASED_MAX


@pytest.mark.parametrize("offset", [0, 1])
def test_limit_at_and_past_the_count(offset):
    code = vectors.space_time_small()
    words = np.zeros((code.rounds * 2, code.z), dtype=np.uint8)
    words[0, :2] = 1
    detectors = np.zeros((code.mb, code.z), dtype=np.uint8)
    _, count = expected_job(code, detectors, words)
    assert count > 0
    block, _ = erasure_block(limit=count - offset)
    block.apb_write(m.REG_THRESHOLD, 0)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0
    (word,) = send(block, code, detectors, words, 0)
    assert (word >> 8) & 1 == (offset == 0)
    assert (word >> 9) & 1 and (word >> 58) & 1
    assert block.live_erased["limit_rejects"] == offset
    assert block.live_erased["erased"] == 1 and block.live_erased["erased_accepts"] == 1 - offset
    assert block.live_hist[((word >> 18) & 0x7F) >> 3] == 1 - offset
    assert block.live_erased_hist[min(count, 15)] == 1
    block.apb_write(m.REG_CMD, m.CMD_SNAPSHOT)
    assert block.apb_read(m.REG_STAT_LIMIT_REJECTS) == (offset, 0)
    assert block.apb_read(m.REG_ERASED_HIST_BASE + 4 * min(count, 15)) == (1, 0)


# commit rule 10 and registers


def test_rule_10():
    bank = m.Bank(m.FULL, mb=8, nb=24, z=4, rounds=8, bpr=1)
    bank.flag_beats = 3
    assert not bank.validate() >> m.CERR_ERASURE & 1
    bank.flag_beats = 4
    assert bank.validate() >> m.CERR_ERASURE & 1
    bank.flag_beats = 2
    bank.sources[23] = (1, 16)
    assert bank.validate() >> m.CERR_ERASURE & 1
    bank.sources[23] = (0, 16)
    assert not bank.validate() >> m.CERR_ERASURE & 1
    bank.nb = 23
    bank.sources[23] = (1, 31)
    assert not bank.validate() >> m.CERR_ERASURE & 1


def test_fb_zero_alone_switches_off():
    block, code = erasure_block()
    block.apb_write(m.REG_ERASURE, 0 | 0 << 8 | m.ERASED_MAX << 16)
    block.apb_write(m.REG_GEOMETRY, code.mb | code.nb << 4 | code.z << 9 | code.rounds << 16 | code.bpr << 20)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    assert block.apb_read(m.REG_ERASURE_SOURCE_BASE + 4 * 5)[0] & 1
    rng = np.random.default_rng(12)
    detectors = (rng.random((code.mb, code.z)) < 0.2).astype(np.uint8)
    (word,) = send(block, code, detectors, np.zeros((0, code.z), np.uint8), 3, flag_beats=0)
    plain = decoder.decode(code.rows, code.nb, code.z, np.full((code.nb, code.z), 10), detectors[None],
                           code.logicals, 12, 8)
    assert (word >> 25) & 0xFFFF == plain.correction[0] and not (word >> 58) & 1

    # the sources fail rule 10 with FB set, not with FB 0
    block.apb_write(m.REG_ERASURE_SOURCE_BASE, 1 | 7 << 8)
    assert block.apb_write(m.REG_CMD, m.CMD_COMMIT) == 0 and block.commit_error == 0
    block.apb_write(m.REG_ERASURE, 2)
    block.apb_write(m.REG_CMD, m.CMD_COMMIT)
    assert block.commit_error == 1 << m.CERR_ERASURE


def test_erasure_registers_in_the_reduced_build():
    block = m.Block(m.SMALL)
    assert block.apb_read(m.REG_ID) == (m.DEM_ID_VALUE, 0)
    assert block.apb_read(m.REG_ERASURE) == (0xFFFF_0000, 0)
    block.apb_write(m.REG_ERASURE, 0xFFFFFFFF)
    assert block.apb_read(m.REG_ERASURE) == (0xFFFF_7FE7, 0)
    for col in range(m.ERASURE_SOURCES):
        assert block.apb_write(m.REG_ERASURE_SOURCE_BASE + 4 * col, 0xFFFFFFFF) == 0
        expected = 0x0701 if col < 6 else 0
        assert block.apb_read(m.REG_ERASURE_SOURCE_BASE + 4 * col) == (expected, 0)
    full = m.Block(m.FULL)
    full.apb_write(m.REG_ERASURE, 0xFFFFFFFF)
    full.apb_write(m.REG_ERASURE_SOURCE_BASE + 4 * 23, 0xFFFFFFFF)
    assert full.apb_read(m.REG_ERASURE) == (0xFFFF_7FFF, 0)
    assert full.apb_read(m.REG_ERASURE_SOURCE_BASE + 4 * 23) == (0x1F01, 0)
    assert full.apb_read(m.REG_ERASURE_SOURCE_BASE + 4 * 24) == (0, 1)
    assert full.apb_read(0x1FC) == (0, 1)
    for addr in (m.REG_STAT_ERASED, m.REG_STAT_ERASED_ACCEPTS, m.REG_STAT_LIMIT_REJECTS, m.REG_ERASED_HIST_BASE,
                 m.REG_ERASED_HIST_BASE + 0x3C):
        assert full.apb_read(addr) == (0, 0)
        assert full.apb_write(addr, 1) == 1
    for addr in (0x0A4, 0x0BC):
        assert full.apb_read(addr) == (0, 1)


# framing with flag beats


def test_early_tlast_on_a_flag_beat():
    block, code = erasure_block()
    words = np.zeros((code.rounds * 2, code.z), dtype=np.uint8)
    beats = vectors.interleave(m.raw_beats(np.zeros((code.mb, code.z), np.uint8), code.bpr), words, code.bpr, 2)
    for data, index in beats[:4]:
        assert block.beat(0, 1 | index << 8, 0) == []
    data, index = beats[4]
    (word,) = block.beat(0, 1 | index << 8 | 0x55 << 11, 1)
    assert (word >> 10) & 3 == m.STATUS_FRAME_ERROR and (word >> 41) & 0xFFFF == 0x55
    assert block.state == m.IDLE


def test_missing_tlast_on_the_last_flag_beat():
    block, code = erasure_block()
    words = np.zeros((code.rounds * 2, code.z), dtype=np.uint8)
    beats = vectors.interleave(m.raw_beats(np.zeros((code.mb, code.z), np.uint8), code.bpr), words, code.bpr, 2)
    decisions = []
    for data, index in beats:
        decisions += block.beat(0, 2 | index << 8 | 0x77 << 11, 0)
    (word,) = decisions
    assert (word >> 10) & 3 == m.STATUS_FRAME_ERROR and (word >> 41) & 0xFFFF == 0
    assert block.state == m.DISCARD


def test_round_index_change_inside_the_flag_beats():
    block, code = erasure_block()
    assert block.beat(0, 3, 0) == []
    assert block.beat(0, 3, 0) == []
    (word,) = block.beat(0, 3 | 1 << 8, 0)
    assert (word >> 10) & 3 == m.STATUS_FRAME_ERROR
    assert block.state == m.DISCARD
    assert block.beat(0, 3 | 1 << 8, 1) == []
    assert block.state == m.IDLE


def test_job_length_with_flag_beats():
    block, code = erasure_block(flag_beats=1)
    beats = code.rounds * (code.bpr + 1)
    decisions = []
    for k in range(beats):
        decisions += block.beat(0, 4 | m.round_index(k // (code.bpr + 1)) << 8, int(k == beats - 1))
    assert len(decisions) == 1 and (decisions[0] >> 10) & 3 == m.STATUS_DECODED


@pytest.mark.parametrize("fixed", [True, False])
@pytest.mark.parametrize("name, flag_beats, commit_rounds",
                         [("st", 3, 2), ("st", 1, 7), ("toric", 6, 1), ("toric", 2, 3)])
def test_each_column_of_an_attempt_is_counted_once(fixed, name, flag_beats, commit_rounds):
    code = vectors.space_time_bpr1() if name == "st" else codes.toric_window(4, 4, 6)
    whole = codes.attempt_code(code, commit_rounds, 3)
    rng = np.random.default_rng(17)
    detectors, _, flags = vectors.erasure_draws(whole, flag_beats, 3, 0.005, 0.05, rng)
    erased = decoder.erased_columns(flags, vectors.erasure_sources(whole, flag_beats), whole.nb, whole.z)
    result = decoder.decode_attempt(code.rows, code.nb, code.z, 8 if fixed else 8.0, detectors, code.logicals,
                                    14, 4, code.bpr, commit_rounds, codes.commit_mask(code, commit_rounds),
                                    fixed=fixed, flags=flags, flag_beats=flag_beats,
                                    sources=vectors.erasure_sources(code, flag_beats))
    assert result.erased.tolist() == decoder.erased_count(erased).tolist()
