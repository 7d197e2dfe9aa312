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
