import numpy as np
import pytest

import benes
import codes
import compare
import decoder


def test_erasure_run_without_leakage_is_the_window_mode():
    code = codes.hgp_code()
    out = compare.run_erasure(code, 1e-7, 40, (7, 0), (7, 400), 8)
    assert out["erased_frames"] == 0 and out["erased_columns"] == 0
    for fixed in (True, False):
        assert out[fixed, True] == out[fixed, False]
        assert out[fixed, True]["accepted"] == 40 and out[fixed, True]["iteration_zero"] == 40


def test_erasure_run_keeps_the_window_mode_errors():
    code = codes.hgp_code()
    p, frames = 0.01, 300
    plain = compare.run(code, p, frames, (7, 0), compare.PRIOR_MAX, compare.NORM, threshold=8)
    leak = compare.run_erasure(code, p, frames, (7, 0), (7, 400), 8)
    assert 0 < leak["erased_frames"] < frames

    # frames without a leaked column decode as in the window mode, so only erased frames can differ
    for fixed in (True, False):
        assert abs(leak[fixed, False]["accepted"] - plain[fixed]["accepted"]) <= leak["erased_frames"]
        assert leak[fixed, True]["iteration_zero"] <= frames - leak["erased_frames"]


def test_erasure_settings():
    assert compare.ERASURE_PRIOR == 0 and compare.ERASURE_LIMIT == 65535 and compare.ERASED_ERROR == 0.5
    assert [name for name, _, _ in compare.PLAN] == ["bb144", "hgp16"]


# DEM variants and the DEM run


@pytest.fixture(scope="module")
def variants():
    return codes.dem_variants()


def test_dem_settings():
    assert codes.DEM_SEED == 29 and codes.DEM_COUNTS == {"bb144": 34, "hgp16": 64}
    assert codes.DEM_RATE_FACTORS == (0.5, 1.0) and codes.DEM_EDGES_PER_CHECK == 2
    assert compare.DEM_ERROR_SEED == 500
    assert list(codes.DEM_COUNTS) == [name for name, _, _ in compare.PLAN]


def test_dem_variants(variants):
    again = codes.dem_variants()
    for name, variant in variants.items():
        code = variant.code
        assert variant.nx == codes.DEM_COUNTS[name] and variant.z_max == benes.FULL_Z_MAX
        assert np.array_equal(variant.pairs, again[name].pairs) and np.array_equal(variant.factors, again[name].factors)
        assert variant.perms == again[name].perms

        # two distinct data columns of the base code that share a check
        h = code.parity()
        kinds = code.column_kinds()
        for a, b in variant.pairs:
            assert a != b and kinds[a] == kinds[b] == codes.DATA and np.any(h[:, a] & h[:, b])
        h_dem = variant.parity()
        assert h_dem.sum(axis=1).max() <= 2 and 1 <= h_dem.sum(axis=0).min() and h_dem.sum(axis=0).max() <= 6
        assert np.array_equal(h_dem, (h @ variant.combination()) & 1)
        low, high = codes.DEM_RATE_FACTORS
        assert np.all((low <= variant.factors) & (variant.factors < high))

        # a row whose check takes two DEM edges has both slots enabled
        for row, slots in enumerate(variant.perms):
            two = h_dem[row * code.z : (row + 1) * code.z].sum(axis=1).max(initial=0) == 2
            assert [enable for enable, _, _ in slots] == [True, True] or not two


def test_dem_cases_route(variants):
    cases = benes.dem_cases()
    expected = sum(3 * len(codes.slot_rows(variant.edges)) for variant in variants.values())
    assert len(cases) == expected
    network = benes.Network(benes.FULL_Z_MAX)
    for kind, z_max, pairs in cases:
        assert z_max == benes.FULL_Z_MAX
        if kind == "route":
            setting, mask = benes.route(network, pairs)
            assert benes.connects(network, setting, mask, pairs)
        else:
            assert sum(len(slot) for slot in benes.split_row(pairs, z_max)) == len(pairs)


def test_dem_priors(variants):
    for name, rate_list, _ in compare.PLAN:
        variant = variants[name]
        for p in rate_list:
            base = compare.priors(variant.code, p, p / 2, compare.PRIOR_MAX, False)
            units = compare.dem_priors(variant, p, p / 2, compare.PRIOR_MAX, False)
            assert base.min() <= units.min() and units.max() <= compare.PRIOR_MAX
            fixed = compare.dem_priors(variant, p, p / 2, compare.PRIOR_MAX, True)
            assert np.array_equal(fixed, np.round(units))


def test_one_dem_error_decodes(variants):
    p = 0.01
    for variant in variants.values():
        code = variant.code
        errors = np.eye(variant.nx, dtype=np.uint8)
        syndromes = variant.syndrome(errors).reshape(variant.nx, code.mb, code.z)
        actual = variant.logical_flips(errors) @ (1 << np.arange(len(code.logicals)))
        for fixed in (True, False):
            result = decoder.decode(code.rows, code.nb, code.z, compare.priors(code, p, p / 2, compare.PRIOR_MAX, fixed),
                                    syndromes, code.logicals, compare.NORM, 32, fixed=fixed, dem=variant.description(),
                                    dem_priors=compare.dem_priors(variant, p, p / 2, compare.PRIOR_MAX, fixed),
                                    dem_supports=variant.supports[:, : variant.nx])
            assert result.converged.all() and np.array_equal(result.correction, actual)
            assert np.array_equal(result.dem_posterior < 0, errors.astype(bool))


def test_dem_run_without_errors_accepts_every_frame(variants):
    out = compare.run_dem(variants["hgp16"], 1e-7, 40, (7, 0), (7, 500), 8)
    assert out["dem_frames"] == 0
    for fixed in (True, False):
        assert out[fixed, True] == out[fixed, False]
        assert out[fixed, True]["accepted"] == 40


def test_dem_run_keeps_the_window_mode_errors(variants):
    p, frames = 0.01, 300
    plain = compare.run(variants["hgp16"].code, p, frames, (7, 0), compare.PRIOR_MAX, compare.NORM, threshold=8)
    out = compare.run_dem(variants["hgp16"], p, frames, (7, 0), (7, 500), 8)
    assert 0 < out["dem_frames"] < frames

    # frames without a DEM error decode as in the window mode when the DEM columns are ignored
    for fixed in (True, False):
        assert abs(out[fixed, False]["accepted"] - plain[fixed]["accepted"]) <= out["dem_frames"]
