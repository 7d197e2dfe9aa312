import numpy as np
import pytest

import codes
import random_vectors as rv


@pytest.fixture(scope="module")
def draws():
    rng = np.random.default_rng(17)
    return [rv.draw_code(rng, index) for index in range(150)], rng


def test_drawn_codes_keep_the_commit_rules(draws):
    for draw in draws[0]:
        assert rv.rule_errors(draw.geometry_word(), draw.decode_word(), draw.slot_words) == 0
        assert rv.model_errors(draw.geometry_word(), draw.decode_word(), draw.slot_words) == 0
        draw.code.check_limits()
        assert all(1 <= len(row) <= codes.SLOT_LIMIT for row in draw.code.rows)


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
        for label, geometry, decode, rows, expected in rv.broken_draws(rng, draw):
            assert expected != 0
            assert rv.model_errors(geometry, decode, rows) == expected
            found.add(label)
    assert {"z one", "nb 25", "cap 33", "norm zero", "logicals 17", "duplicate block-column",
            "shift at or above Z", "column weight seven", "rounds times bpr"} <= found
