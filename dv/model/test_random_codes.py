import numpy as np
import pytest

import codes
import random_vectors as rv


@pytest.fixture(scope="module")
def draws():
    rng = np.random.default_rng(17)
    return [rv.draw_code(rng, index, sliding=index % 3 == 1) for index in range(150)], rng


def test_drawn_codes_keep_the_commit_rules(draws):
    for draw in draws[0]:
        assert rv.rule_errors(draw.shadow()) == (0, 0)
        assert rv.model_errors(draw.shadow()) == 0
        draw.code.check_limits()
        assert all(1 <= len(row) <= codes.SLOT_LIMIT for row in draw.code.rows)


def test_sliding_draws(draws):
    sliding = [d for d in draws[0] if d.sliding]
    assert len(sliding) == 50
    for draw in sliding:
        assert draw.code.rounds >= 2 and 1 <= draw.commit_rounds < draw.code.rounds
        required = codes.required_mask(draw.code, draw.commit_rounds)
        assert draw.commit_mask & required == required
    assert {1, 2} <= {d.code.bpr for d in sliding}
    assert any(d.commit_mask >> d.code.nb for d in sliding if d.code.nb < 24)
    assert any(d.commit_rounds == d.code.rounds - 1 for d in sliding) and any(d.commit_rounds == 1 for d in sliding)


def test_lowest_prior_lands_where_the_decoder_loads_it(draws):
    placed = [d for d in draws[0] if "-128" in d.prior_mode]
    assert len(placed) >= 20
    for draw in placed:
        named = {col for row in draw.code.rows for col, _ in row}
        assert any((draw.priors[col] == -128).any() for col in named)


def test_sessions_mix_jobs_and_attempts():
    s = rv.session(5, 40)
    assert s.events["sliding_codes"] >= 1 and s.events["codes"] > s.events["sliding_codes"]
    assert s.events["attempts"] >= 1
    assert any(line.startswith("R 0084") for line in s.lines)
    assert s.events["erasure_codes"] >= 1 and s.events["codes"] > s.events["erasure_codes"]
    assert s.events["erasure_sliding_codes"] >= 1


def test_draws_span_the_code_model(draws):
    seen = draws[0]
    assert {1, 8} <= {d.code.mb for d in seen}
    assert 64 in {d.code.z for d in seen} and 2 in {d.code.z for d in seen}
    assert 24 in {d.code.nb for d in seen}
    assert {1, 32} <= {d.cap for d in seen}
    assert {0, 16} <= {d.logicals for d in seen}
    assert any(d.priors.min() == -128 for d in seen) and any(d.priors.max() == 127 for d in seen)
    assert any(d.code.rounds > 1 and d.code.bpr > 1 for d in seen)
    assert any(max(len(row) for row in d.code.rows) == codes.SLOT_LIMIT for d in seen)


def test_broken_draws_are_refused(draws):
    found = set()
    seen, rng = draws
    for draw in seen[:60]:
        for label, shadow, expected, open_bits in rv.broken_draws(rng, draw):
            assert expected != 0
            assert rv.model_errors(shadow) & ~open_bits == expected
            found.add(label)
    assert {"z one", "nb 25", "cap 33", "norm zero", "logicals 17", "duplicate block-column",
            "shift at or above Z", "column weight seven", "rounds times bpr", "sliding C 0", "sliding C equal to W",
            "sliding C above W", "sliding one round", "sliding committed column missing",
            "sliding enable with C 0", "OSD K 0", "OSD K above K_MAX", "OSD order above 4",
            "OSD enable with K 0"} <= found


def test_osd_draws(draws):
    seen = draws[0]
    enabled = [d for d in seen if d.osd_enable]
    assert 0.35 < len(enabled) / len(seen) < 0.65
    assert any(d.sliding for d in enabled) and any(not d.sliding for d in enabled)
    assert all(1 <= d.osd_k <= rv.m.FULL.k_max and d.osd_order <= 4 for d in enabled)
    assert {1, rv.m.FULL.k_max} <= {d.osd_k for d in enabled} and {0, 4} <= {d.osd_order for d in enabled}
    assert any(d.osd_k == 0 or d.osd_order > 4 for d in seen if not d.osd_enable)


def test_erasure_draws_keep_rule_10(draws):
    seen = draws[0]
    flagged = [d for d in seen if d.flag_beats]
    release = [d for d in seen if not d.flag_beats]
    assert 0.25 < len(release) / len(seen) < 0.55
    assert any(d.sliding for d in flagged) and any(not d.sliding for d in flagged)
    for draw in flagged:
        words = draw.code.rounds * draw.flag_beats
        assert 1 <= words <= rv.FW_MAX
        assert all(word < words for enable, word in draw.sources() if enable)
        assert 0 <= draw.erasure_prior <= 127
    assert any(d.code.rounds * d.flag_beats == rv.FW_MAX for d in flagged)
    assert any(d.flag_beats == 1 for d in flagged)
    assert {0, 127} <= {d.erasure_prior for d in flagged}

    # sources the rule leaves alone: disabled ones and those at or above NB
    assert any(word & 1 and (word >> 8) & 0x1F >= d.code.rounds * d.flag_beats
               for d in flagged for word in d.source_words[d.code.nb :])
    assert any(any(d.source_words) for d in release)


def test_rule_10_cases_are_refused(draws):
    found = set()
    seen, rng = draws
    for draw in seen[:40]:
        for label, shadow, expected, open_bits in rv.broken_draws(rng, draw):
            if "flag" in label:
                assert expected >> 10 & 1
                found.add(label)
    assert {"flag beats over FW_MAX", "erasure source past the flag words",
            "flag beats with a source past the flag words"} <= found


def test_flag_beats_follow_each_round():
    rng = np.random.default_rng(3)
    s = rv.RandomSession("flags", rng)
    draw = next(d for d in (rv.draw_code(rng, i, sliding=i % 2 == 1) for i in range(40))
                if d.flag_beats and d.code.bpr > 1 and not d.sliding)
    jobs, outcomes = s.plan_jobs(draw, 4)
    s.switch(draw)
    detectors, flags = jobs[0]
    assert len(flags) == draw.code.rounds * draw.flag_beats
    first = len(s.lines)
    s.send(jobs[0], outcomes[0], tag=s.start_job())
    beats = [line for line in s.lines[first:] if line.startswith("B ")]
    span = draw.code.bpr + draw.flag_beats
    assert len(beats) == draw.code.rounds * span
    for k, line in enumerate(beats):
        data, tuser = int(line.split()[1], 16), int(line.split()[2], 16)
        assert (tuser >> 8) & 7 == rv.m.round_index(k // span)
        if k % span >= draw.code.bpr:
            assert data == flags[(k // span) * draw.flag_beats + k % span - draw.code.bpr] & ((1 << 64) - 1)
    assert beats[-1].endswith(" 1") and not any(line.endswith(" 1") for line in beats[:-1])



# DEM columns


@pytest.fixture(scope="module")
def dem_draws():
    rng = np.random.default_rng(23)
    return [rv.draw_code(rng, index, sliding=index % 3 == 1, erasure=index % 2 == 0, with_dem=True)
            for index in range(60)], rng


def test_dem_draws_keep_the_commit_rules(dem_draws):
    for draw in dem_draws[0]:
        assert rv.rule_errors(draw.shadow()) == (0, 0)
        assert rv.model_errors(draw.shadow()) == 0
        assert draw.perms and len(draw.perms) == rv.m.FULL.mb_max
        if draw.nx:
            weights = draw.dem_parity.sum(axis=0)
            assert weights.max() <= 6 and draw.dem_parity.sum(axis=1).max() <= 2


def test_dem_draws_keep_the_circulant_code(dem_draws):
    """An enabled position never holds a circulant of the code, stale valid slot words included."""
    stale = 0
    for draw in dem_draws[0]:
        block = rv.m.Block(rv.m.FULL)
        shadow = draw.shadow()
        for row, words in enumerate(shadow.slot_words):
            for slot, word in enumerate(words):
                block.write_config(rv.m.REG_SLOT_BASE + (16 * row + slot) * 4, word)
        for addr, word in rv.dem_words(shadow):
            block.write_config(addr, word)
        block.write_config(rv.m.REG_GEOMETRY, shadow.geometry)
        assert block.shadow.code_rows() == [list(row) for row in draw.code.rows]
        for row in range(draw.code.mb):
            for k in range(2):
                stale += draw.perms[row][k][0] and (draw.slot_words[row][rv.PERM_POSITION + k] >> 16) & 1
    assert stale > 0


def test_dem_draws_span_the_feature(dem_draws):
    seen = dem_draws[0]
    active = [d for d in seen if d.nx]
    assert any(not d.nx for d in seen) and any(d.nx == 64 for d in active)
    assert any(d.sliding and d.dem_commit_mask for d in active)
    assert any(d.flag_beats and d.dem_source_word & 1 for d in active)
    assert any(d.dem_parity.sum(axis=0).max() == 6 for d in active)
    assert any(d.nx > d.code.z and d.dem_parity[:, d.code.z :].any() for d in active)


def test_dem_cases_are_refused(dem_draws):
    found = set()
    seen, rng = dem_draws
    for draw in seen:
        for label, shadow, expected, open_bits in rv.broken_draws(rng, draw):
            assert rv.model_errors(shadow) & ~open_bits == expected
            if "DEM" in label or "permutation" in label or label == "NX above Z_MAX":
                assert expected >> 10 & 0xF
                found.add(label)
    assert {"NX above Z_MAX", "permutation mask bit at or above Z", "one check to one DEM column through both slots",
            "DEM commit mask misses a committed column", "DEM source past the flag words"} <= found


def test_sessions_hold_dem_codes():
    s = rv.session(5, 60)
    assert s.events["dem_codes"] >= 2 and s.events["dem_sliding_codes"] >= 1
    assert s.events["dem_osd_codes"] >= 1 and s.events["dem_erasure_codes"] >= 2
    assert any(line.startswith("W 1800") for line in s.lines)
