import codes
import compare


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
