"""Fixed point against floating point on random error patterns.

Both models run the same layer schedule on the same patterns. The float model
works in prior units (priors scaled exactly as the fixed table before
rounding), so the float acceptance rule is the fixed one with the threshold
taken as the same number of units: converged and confidence >= threshold."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

import codes
import decoder

TOLERANCE = 0.10
MEASUREMENT_RATIO = 0.5

# The truncating normalization attenuates small messages, and at 12/16 the
# fixed decoder drops hard frames that the float decoder keeps (see the sweep),
# so the gated comparison runs at 14/16.
NORM = 14
PRIOR_MAX = 14

# code, physical error rates, threshold in prior units
PLAN = [
    ("bb144", (0.03, 0.04, 0.05), 8),
    ("hgp16", (0.01, 0.015, 0.02), 8),
]
EXTRA = [("bb90_r2", (0.01, 0.02, 0.03), 8)]

# sliding-window mode: code, physical error rates, threshold, C, k (attempts of W + k C rounds)
SLIDING_PLAN = [("toric4x6_r4", (0.015, 0.02, 0.025), 8, 2, 3)]
SLIDING_FRAMES = 100000
CHUNK = 20000

# post-processor K, L and cost limit on the window-mode points, with the window threshold as OSD threshold
OSD_K = 32
OSD_ORDER = 4
OSD_COST_LIMIT = 8191

# reported only: attempts of four rounds in windows of W = 2 or 3, against the four rounds as one window
ONE_WINDOW_PLAN = [("toric4x6_r2", 1, 2, "toric4x6_r4"), ("toric4x6_r3", 1, 1, "toric4x6_r4")]

# leakage on the window-mode points: every column erased with probability p, then in error with probability
# one half, exact flags, erasure prior 0, limit off
ERASURE_PRIOR = 0
ERASURE_LIMIT = 65535
ERASED_ERROR = 0.5
ERASURE_SEED = 400

# DEM variants on the window-mode points, OSD off: the ordinary errors are the window mode's, and the DEM columns
# (drawn from codes.DEM_SEED, rate a fixed factor times p) take their errors from a generator of their own
DEM_ERROR_SEED = 500


def priors(code, p, p_meas, prior_max, fixed):
    """Prior table in units, the largest prior being prior_max; the fixed table rounds."""
    llr = np.log((1 - np.array([p, p_meas])) / np.array([p, p_meas]))
    units = llr * prior_max / llr.max()
    table = np.where(code.kinds[:, None] == codes.MEASUREMENT, units[1], units[0])
    table = np.broadcast_to(table, (code.nb, code.z))
    return np.round(table).astype(np.int64) if fixed else table.astype(np.float64)


def dem_priors(variant, p, p_meas, prior_max, fixed):
    """DEM priors in the units of priors(), from the rates of the DEM columns."""
    llr = np.log((1 - np.array([p, p_meas])) / np.array([p, p_meas]))
    rates = variant.rates(p)
    units = np.log((1 - rates) / rates) * prior_max / llr.max()
    return np.round(units).astype(np.int64) if fixed else units.astype(np.float64)


def run(code, p, frames, seed, prior_max=14, norm=12, depth=decoder.PIPE_DEPTH, cap=32, threshold=16, models=(True, False)):
    rng = np.random.default_rng(seed)
    p_meas = p * MEASUREMENT_RATIO
    errors = codes.sample_errors(code, p, p_meas, frames, rng)
    syndromes = code.syndrome(errors).reshape(frames, code.mb, code.z)
    actual = code.logical_flips(errors) @ (1 << np.arange(len(code.logicals)))
    out = {}
    for fixed in models:
        table = priors(code, p, p_meas, prior_max, fixed)
        result = decoder.decode(code.rows, code.nb, code.z, table, syndromes, code.logicals, norm, cap, depth, fixed)
        accepted = result.converged & (result.confidence >= threshold)
        failed = accepted & (result.correction != actual)
        out[fixed] = {
            "accepted": int(accepted.sum()),
            "failed": int(failed.sum()),
            "converged": int(result.converged.sum()),
            "iterations": float(result.iterations[result.converged].mean()) if result.converged.any() else 0.0,
        }
    return out


def run_osd(code, p, frames, seed, threshold, cap=32):
    """The window-mode patterns of run() with OSD on unconverged frames and OSD accept on, in both formats."""
    rng = np.random.default_rng(seed)
    p_meas = p * MEASUREMENT_RATIO
    errors = codes.sample_errors(code, p, p_meas, frames, rng)
    syndromes = code.syndrome(errors).reshape(frames, code.mb, code.z)
    actual = code.logical_flips(errors) @ (1 << np.arange(len(code.logicals)))
    out, by_osd = {}, {}
    for fixed in (True, False):
        table = priors(code, p, p_meas, PRIOR_MAX, fixed)
        result = decoder.decode(code.rows, code.nb, code.z, table, syndromes, code.logicals, NORM, cap, fixed=fixed)
        batch = decoder.post_process(code.rows, code.nb, code.z, result, syndromes, code.logicals, OSD_K, OSD_ORDER)
        plain = result.converged & (result.confidence >= threshold)
        rescued = batch.solved & (result.confidence >= threshold) & (batch.cost <= OSD_COST_LIMIT)
        accepted = plain | rescued
        by_osd[fixed] = rescued, rescued & (batch.correction != actual)
        out[fixed] = {
            "accepted": int(accepted.sum()),
            "failed": int((accepted & (batch.correction != actual)).sum()),
            "solved": int(batch.solved.sum()),
            "ran": int(batch.ran.sum()),
            "rescued": int(rescued.sum()),
            "rescued_failed": int((rescued & (batch.correction != actual)).sum()),
            "off_accepted": int(plain.sum()),
            "off_failed": int((plain & (result.correction != actual)).sum()),
        }

    # frames accepted through OSD by both formats, and by one format only
    both = by_osd[True][0] & by_osd[False][0]
    for fixed in (True, False):
        rescued, failed = by_osd[fixed]
        out[fixed]["both_failed"] = int((failed & both).sum())
        out[fixed]["alone"] = int((rescued & ~both).sum())
        out[fixed]["alone_failed"] = int((failed & ~both).sum())
    out["both"] = int(both.sum())
    return out


def run_erasure(code, p, frames, seed, erasure_seed, threshold, cap=32):
    """The window-mode patterns with leaked columns added, decoded with exact flags and with the flags
    ignored, in both formats."""
    rng = np.random.default_rng(seed)
    p_meas = p * MEASUREMENT_RATIO
    errors = codes.sample_errors(code, p, p_meas, frames, rng)

    # leakage draws come from their own generator, so the ordinary errors stay those of the window mode
    leak = np.random.default_rng(erasure_seed)
    erased = leak.random((frames, code.n)) < p
    errors ^= (erased & (leak.random((frames, code.n)) < ERASED_ERROR)).astype(np.uint8)
    erased = erased.reshape(frames, code.nb, code.z)
    syndromes = code.syndrome(errors).reshape(frames, code.mb, code.z)
    actual = code.logical_flips(errors) @ (1 << np.arange(len(code.logicals)))

    out = {"erased_frames": int(erased.any(axis=(1, 2)).sum()), "erased_columns": int(erased.sum())}
    for fixed in (True, False):
        table = priors(code, p, p_meas, PRIOR_MAX, fixed)
        for flags in (True, False):
            result = decoder.decode(code.rows, code.nb, code.z, table, syndromes, code.logicals, NORM, cap,
                                    fixed=fixed, erased=erased if flags else None, erasure_prior=ERASURE_PRIOR)
            accepted = result.converged & (result.confidence >= threshold) & (result.erased <= ERASURE_LIMIT)
            out[fixed, flags] = {
                "accepted": int(accepted.sum()),
                "failed": int((accepted & (result.correction != actual)).sum()),
                "converged": int(result.converged.sum()),
                "iteration_zero": int((result.converged & (result.iterations == 0)).sum()),
            }
    return out


def run_dem(variant, p, frames, seed, dem_seed, threshold, cap=32):
    """The window-mode patterns with DEM errors added, decoded with the DEM columns and with the base code alone
    (a DEM error then shows as the syndrome and logical effect of its two data columns), in both formats."""
    code = variant.code
    rng = np.random.default_rng(seed)
    p_meas = p * MEASUREMENT_RATIO
    errors = codes.sample_errors(code, p, p_meas, frames, rng)
    dem_errors = (np.random.default_rng(dem_seed).random((frames, variant.nx)) < variant.rates(p)).astype(np.uint8)
    syndromes = (code.syndrome(errors) ^ variant.syndrome(dem_errors)).reshape(frames, code.mb, code.z)
    actual = (code.logical_flips(errors) ^ variant.logical_flips(dem_errors)) @ (1 << np.arange(len(code.logicals)))
    description = variant.description()
    supports = variant.supports[:, : variant.nx]

    out = {"dem_frames": int(dem_errors.any(axis=1).sum()), "dem_errors": int(dem_errors.sum())}
    for fixed in (True, False):
        table = priors(code, p, p_meas, PRIOR_MAX, fixed)
        for aware in (True, False):
            extra = {}
            if aware:
                extra = {"dem": description, "dem_priors": dem_priors(variant, p, p_meas, PRIOR_MAX, fixed),
                         "dem_supports": supports}
            result = decoder.decode(code.rows, code.nb, code.z, table, syndromes, code.logicals, NORM, cap,
                                    fixed=fixed, **extra)
            entry = outcome(result, actual, threshold)
            entry.pop("decision")
            out[fixed, aware] = entry
    return out


def run_sliding(code, p, frames, seed, commit_rounds, k, threshold, one_window=None, cap=32):
    """Attempts of k + 1 windows, fixed and float with the same schedule, and the fixed decoder on the
    whole attempt as one window when one_window is given."""
    rng = np.random.default_rng(seed)
    p_meas = p * MEASUREMENT_RATIO
    whole = codes.attempt_code(code, commit_rounds, k + 1)
    errors = codes.sample_errors(whole, p, p_meas, frames, rng)
    syndromes = whole.syndrome(errors).reshape(frames, whole.mb, whole.z)
    actual = whole.logical_flips(errors) @ (1 << np.arange(len(whole.logicals)))
    mask = codes.commit_mask(code, commit_rounds)
    out = {}
    for fixed in (True, False) if one_window is None else (True,):
        table = priors(code, p, p_meas, PRIOR_MAX, fixed)
        result = decoder.decode_attempt(code.rows, code.nb, code.z, table, syndromes, code.logicals, NORM, cap,
                                        code.bpr, commit_rounds, mask, fixed=fixed)
        out[fixed] = outcome(result, actual, threshold)
    if one_window is not None:
        assert (one_window.mb, one_window.nb) == (whole.mb, whole.nb)
        table = priors(one_window, p, p_meas, PRIOR_MAX, True)
        result = decoder.decode(one_window.rows, one_window.nb, one_window.z, table, syndromes, one_window.logicals,
                                NORM, cap)
        out["one"] = outcome(result, actual, threshold)
        out["agree"] = float(np.mean(out[True].pop("decision") == out["one"]["decision"]))
    for entry in out.values():
        if isinstance(entry, dict):
            entry.pop("decision", None)
    return out


def outcome(result, actual, threshold):
    accepted = result.converged & (result.confidence >= threshold)
    failed = accepted & (result.correction != actual)
    return {
        "accepted": int(accepted.sum()),
        "failed": int(failed.sum()),
        "converged": int(result.converged.sum()),
        "decision": np.where(accepted, result.correction, -1),
    }


_CODES = {}
_VARIANTS = {}


def load_codes():
    if not _CODES:
        _CODES.update(codes.test_codes())
        for rounds in (2, 3, 4):
            _CODES[f"toric4x6_r{rounds}"] = codes.toric_window(rounds, 4, 6)


def load_variants():
    load_codes()
    if not _VARIANTS:
        _VARIANTS.update(codes.dem_variants(_CODES))


def point(task):
    """One comparison point, run in a worker process."""
    load_codes()
    if task[0] == "dem":
        load_variants()
        _, name, p, frames, seed, dem_seed, threshold = task
        return run_dem(_VARIANTS[name], p, frames, seed, dem_seed, threshold)
    if task[0] == "osd":
        _, name, p, frames, seed, threshold = task
        return run_osd(_CODES[name], p, frames, seed, threshold)
    if task[0] == "erasure":
        _, name, p, frames, seed, erasure_seed, threshold = task
        return run_erasure(_CODES[name], p, frames, seed, erasure_seed, threshold)
    if task[0] == "sliding":
        _, name, p, frames, seed, commit_rounds, k, threshold, one_window = task
        other = _CODES[one_window] if one_window else None
        return run_sliding(_CODES[name], p, frames, seed, commit_rounds, k, threshold, other)
    name, p, frames, seed, prior_max, norm, depth, threshold, models = task
    return run(_CODES[name], p, frames, seed, prior_max, norm, depth, threshold=threshold, models=models)


def relative(fixed, floating):
    if floating == 0:
        return 0.0 if fixed == 0 else float("inf")
    return fixed / floating - 1.0


def rates(entry):
    accept = entry["accepted"]
    return accept, (entry["failed"] / accept if accept else 0.0)


def table(header, rows):
    widths = [max(len(str(x)) for x in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(str(x).ljust(w) for x, w in zip(row, widths)) for row in rows]
    return lines + [rule, ""]


def main():
    parser = argparse.ArgumentParser(description="fixed-point against floating-point decoding")
    parser.add_argument("--frames", type=int, default=20000)
    parser.add_argument("--quick", action="store_true", help="2,000 patterns and a short sweep, not gated")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--out", help="write the RST tables here")
    parser.add_argument("--sliding-frames", type=int, default=SLIDING_FRAMES, help="attempts per sliding rate")
    parser.add_argument("--extra", action="store_true", help="also report the two-round window code")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--modes", default="window,sliding,osd,erasure,dem",
                        help="window, sliding, osd, erasure and dem, comma-separated")
    args = parser.parse_args()
    modes = set(args.modes.split(","))
    frames = 2000 if args.quick else args.frames
    sweep_frames = 500 if args.quick else 5000
    began = time.time()
    text, misses = [], []
    plan = PLAN + (EXTRA if args.extra else [])
    main_tasks = [
        (name, p, frames, (args.seed, index), PRIOR_MAX, NORM, decoder.PIPE_DEPTH, threshold, (True, False))
        for name, rate_list, threshold in plan
        for index, p in enumerate(rate_list)
    ]
    sweep_tasks = [
        (name, rate_list[1], sweep_frames, (args.seed, 99), prior_max, norm, decoder.PIPE_DEPTH,
         round(threshold * prior_max / PRIOR_MAX), (True, False))
        for name, rate_list, threshold in PLAN
        for prior_max in (12, 14, 16)
        for norm in (10, 12, 13, 14)
    ]
    depth_tasks = [
        (name, p, frames, (args.seed, index), PRIOR_MAX, NORM, 1, threshold, (True,))
        for name, rate_list, threshold in PLAN
        for index, p in enumerate(rate_list)
    ]
    # each point is split in chunks of paired patterns so that two workers share the load evenly
    sliding_frames = 2000 if args.quick else args.sliding_frames
    sliding_tasks = [
        ("sliding", name, p, min(CHUNK, sliding_frames - first), (args.seed, 200 + index, first // CHUNK),
         commit_rounds, k, threshold, None)
        for name, rate_list, threshold, commit_rounds, k in SLIDING_PLAN
        for index, p in enumerate(rate_list)
        for first in range(0, sliding_frames, CHUNK)
    ]
    one_window_tasks = [
        ("sliding", name, p, frames, (args.seed, 300 + index), commit_rounds, k, threshold, whole)
        for name, commit_rounds, k, whole in ONE_WINDOW_PLAN
        for index, p in enumerate(SLIDING_PLAN[0][1])
        for threshold in [SLIDING_PLAN[0][2]]
    ]
    # the same seeds as the window-mode points, so OSD off is the window-mode result
    osd_tasks = [
        ("osd", name, p, frames, (args.seed, index), threshold)
        for name, rate_list, threshold in plan
        for index, p in enumerate(rate_list)
    ]
    # the window-mode seeds for the ordinary errors, and a second seed per point for the leakage
    erasure_tasks = [
        ("erasure", name, p, frames, (args.seed, index), (args.seed, ERASURE_SEED + index), threshold)
        for name, rate_list, threshold in PLAN
        for index, p in enumerate(rate_list)
    ]
    # the window-mode seeds for the ordinary errors, and a second seed per point for the DEM columns
    dem_tasks = [
        ("dem", name, p, frames, (args.seed, index), (args.seed, DEM_ERROR_SEED + index), threshold)
        for name, rate_list, threshold in PLAN
        for index, p in enumerate(rate_list)
    ]
    if "dem" not in modes:
        dem_tasks = []
    if "osd" not in modes:
        osd_tasks = []
    if "erasure" not in modes:
        erasure_tasks = []
    if "window" not in modes:
        main_tasks, sweep_tasks, depth_tasks = [], [], []
    if "sliding" not in modes:
        sliding_tasks, one_window_tasks = [], []
    tasks = dem_tasks + erasure_tasks + osd_tasks + sliding_tasks + one_window_tasks + main_tasks + sweep_tasks
    tasks += depth_tasks
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(point, tasks, chunksize=1)
    dem_out = results[: len(dem_tasks)]
    results = results[len(dem_tasks) :]
    erasure_out = results[: len(erasure_tasks)]
    results = results[len(erasure_tasks) :]
    osd_out = results[: len(osd_tasks)]
    results = results[len(osd_tasks) :]
    sliding_out = results[: len(sliding_tasks)]
    results = results[len(sliding_tasks) :]
    one_window_out = results[: len(one_window_tasks)]
    results = results[len(one_window_tasks) :]
    main_out = results[: len(main_tasks)]
    sweep_out = results[len(main_tasks) : len(main_tasks) + len(sweep_tasks)]
    depth_out = results[len(main_tasks) + len(sweep_tasks) :]

    # main comparison
    rows = []
    for task, out in zip(main_tasks, main_out):
        name, p, threshold = task[0], task[1], task[7]
        fixed_accept, fixed_lfr = rates(out[True])
        float_accept, float_lfr = rates(out[False])
        d_accept = relative(fixed_accept, float_accept)
        d_lfr = relative(fixed_lfr, float_lfr)
        gated = any(name == entry[0] for entry in PLAN)
        for label, value in (("acceptance", d_accept), ("logical failure", d_lfr)):
            if gated and abs(value) > TOLERANCE:
                misses.append(f"{name} p={p}: {label} differs by {value:+.1%}")
        rows.append(
            (name, p, threshold, fixed_accept, float_accept, f"{d_accept:+.1%}",
             f"{fixed_lfr:.2e} ({out[True]['failed']})", f"{float_lfr:.2e} ({out[False]['failed']})", f"{d_lfr:+.1%}",
             "yes" if gated else "no")
        )
    if main_tasks:
        text += ["Fixed point against floating point", "-" * 34, "",
                 f"{frames} patterns per rate, measurement errors at half the data rate, largest prior {PRIOR_MAX} "
                 f"units, normalization {NORM}/16, D = 4, cap 32. Failure is the rate among accepted frames, with the "
                 "count in parentheses.", ""]
        text += table(("code", "p", "threshold", "accepted fixed", "accepted float", "difference",
                       "failure fixed", "failure float", "difference", "gated"), rows)

    # ordered-statistics post-processor, gated fixed against float
    rows, effect, split = [], [], []
    for task, out in zip(osd_tasks, osd_out):
        _, name, p, _, _, threshold = task
        fixed_accept, fixed_lfr = rates(out[True])
        float_accept, float_lfr = rates(out[False])
        d_accept = relative(fixed_accept, float_accept)
        d_lfr = relative(fixed_lfr, float_lfr)
        gated = any(name == entry[0] for entry in PLAN)
        for label, value in (("acceptance", d_accept), ("logical failure", d_lfr)):
            if gated and abs(value) > TOLERANCE:
                misses.append(f"{name} OSD p={p}: {label} differs by {value:+.1%}")
        rows.append((name, p, fixed_accept, float_accept, f"{d_accept:+.1%}",
                     f"{fixed_lfr:.2e} ({out[True]['failed']})", f"{float_lfr:.2e} ({out[False]['failed']})",
                     f"{d_lfr:+.1%}", out[True]["solved"],
                     out[False]["solved"], "yes" if gated else "no"))
        split.append((name, p, f"{out['both']} ({out[True]['both_failed']} / {out[False]['both_failed']})",
                      f"{out[True]['alone']} ({out[True]['alone_failed']})",
                      f"{out[False]['alone']} ({out[False]['alone_failed']})"))
        for fixed, label in ((True, "fixed"), (False, "float")):
            entry = out[fixed]
            off = {"accepted": entry["off_accepted"], "failed": entry["off_failed"]}
            off_accept, off_lfr = rates(off)
            on_accept, on_lfr = rates(entry)
            effect.append((name, p, label, off_accept, on_accept, f"{off_lfr:.2e} ({off['failed']})",
                           f"{on_lfr:.2e} ({entry['failed']})", f"{entry['solved']} / {entry['ran']}",
                           f"{entry['rescued']} ({entry['rescued_failed']})"))
    if osd_tasks:
        text += ["Ordered-statistics post-processor, fixed point against floating point", "-" * 69, "",
                 f"The window-mode patterns ({frames} per rate) with OSD on every unconverged frame, K {OSD_K}, "
                 f"L {OSD_ORDER}, OSD accept on, OSD threshold equal to the window threshold, cost limit "
                 f"{OSD_COST_LIMIT}. Gated like the window mode.", ""]
        text += table(("code", "p", "accepted fixed", "accepted float", "difference", "failure fixed", "failure float",
                       "difference", "solved fixed", "solved float", "gated"), rows)
        text += ["OSD on against OSD off", "-" * 22, "",
                 "The same patterns, reported, not gated. Solved counts frames solved among those OSD ran on, and "
                 "accepted by OSD the decisions accepted with the OSD bit, with their failures in parentheses.", ""]
        text += table(("code", "p", "format", "accepted off", "accepted on", "failure off", "failure on", "solved",
                       "accepted by OSD"), effect)
        text += ["Frames accepted through OSD by both formats and by one only", "-" * 60, "",
                 "Failures in parentheses, fixed / float for the frames that both accept.", ""]
        text += table(("code", "p", "both", "fixed only", "float only"), split)

    # erasure-aware priors, gated fixed against float with exact flags
    rows, effect = [], []
    for task, out in zip(erasure_tasks, erasure_out):
        _, name, p, _, seed, erasure_seed, threshold = task
        fixed_accept, fixed_lfr = rates(out[True, True])
        float_accept, float_lfr = rates(out[False, True])
        d_accept = relative(fixed_accept, float_accept)
        d_lfr = relative(fixed_lfr, float_lfr)
        for label, value in (("acceptance", d_accept), ("logical failure", d_lfr)):
            if abs(value) > TOLERANCE:
                misses.append(f"{name} erasure p={p}: {label} differs by {value:+.1%}")
        rows.append((name, p, f"{seed} {erasure_seed}", out["erased_frames"], out["erased_columns"],
                     fixed_accept, float_accept, f"{d_accept:+.1%}", f"{fixed_lfr:.2e} ({out[True, True]['failed']})",
                     f"{float_lfr:.2e} ({out[False, True]['failed']})", f"{d_lfr:+.1%}"))
        for fixed, label in ((True, "fixed"), (False, "float")):
            on, off = out[fixed, True], out[fixed, False]
            on_accept, on_lfr = rates(on)
            off_accept, off_lfr = rates(off)
            effect.append((name, p, label, off_accept, on_accept, f"{off_lfr:.2e} ({off['failed']})",
                           f"{on_lfr:.2e} ({on['failed']})", off["iteration_zero"], on["iteration_zero"]))
    if erasure_tasks:
        text += ["Erasure-aware priors, fixed point against floating point", "-" * 56, "",
                 f"The window-mode patterns ({frames} per rate) with leakage added: every data and measurement column "
                 f"is erased with probability p, and an erased column is in error with probability {ERASED_ERROR} "
                 f"independently of its ordinary error. Flags are exact, erasure prior {ERASURE_PRIOR}, erasure limit "
                 f"{ERASURE_LIMIT} (off), threshold and normalization as in the window mode. The seeds column gives "
                 "the generator seed of the ordinary errors (the window mode's) and that of the leakage. Gated like "
                 "the window mode.", ""]
        text += table(("code", "p", "seeds", "erased frames", "erased columns", "accepted fixed", "accepted float",
                       "difference", "failure fixed", "failure float", "difference"), rows)
        text += ["Erasure-aware priors against flags ignored", "-" * 42, "",
                 "The same patterns decoded with the flags ignored (every prior from the table), reported, not gated. "
                 "Iteration zero counts the frames decided there.", ""]
        text += table(("code", "p", "format", "accepted ignored", "accepted flags", "failure ignored",
                       "failure flags", "iteration zero ignored", "iteration zero flags"), effect)

    # DEM columns, gated fixed against float with the DEM columns decoded
    rows, effect = [], []
    for task, out in zip(dem_tasks, dem_out):
        _, name, p, _, seed, dem_seed, threshold = task
        fixed_accept, fixed_lfr = rates(out[True, True])
        float_accept, float_lfr = rates(out[False, True])
        d_accept = relative(fixed_accept, float_accept)
        d_lfr = relative(fixed_lfr, float_lfr)
        for label, value in (("acceptance", d_accept), ("logical failure", d_lfr)):
            if abs(value) > TOLERANCE:
                misses.append(f"{name} DEM p={p}: {label} differs by {value:+.1%}")
        rows.append((name, p, f"{seed} {dem_seed}", out["dem_frames"], out["dem_errors"], fixed_accept, float_accept,
                     f"{d_accept:+.1%}", f"{fixed_lfr:.2e} ({out[True, True]['failed']})",
                     f"{float_lfr:.2e} ({out[False, True]['failed']})", f"{d_lfr:+.1%}"))
        for fixed, label in ((True, "fixed"), (False, "float")):
            aware, ignorant = out[fixed, True], out[fixed, False]
            aware_accept, aware_lfr = rates(aware)
            ignorant_accept, ignorant_lfr = rates(ignorant)
            effect.append((name, p, label, ignorant_accept, aware_accept, f"{ignorant_lfr:.2e} ({ignorant['failed']})",
                           f"{aware_lfr:.2e} ({aware['failed']})", ignorant["converged"], aware["converged"]))
    if dem_tasks:
        counts = ", ".join(f"{name} {count}" for name, count in codes.DEM_COUNTS.items())
        low, high = codes.DEM_RATE_FACTORS
        text += ["Detector-error-model columns, fixed point against floating point", "-" * 64, "",
                 f"The window-mode patterns ({frames} per rate) with DEM errors added. Each DEM column is the sum of two "
                 f"data columns that share a check, with at most {codes.DEM_EDGES_PER_CHECK} DEM edges per check "
                 f"({counts} columns, seed {codes.DEM_SEED}), and is in error at its own rate, a factor drawn "
                 f"uniformly from {low} to {high} times p. Its prior comes from that rate on the scale of the data "
                 "priors. OSD is off, threshold and normalization as in the window mode. The seeds column gives the "
                 "generator seed of the ordinary errors (the window mode's) and that of the DEM errors. Gated like "
                 "the window mode.", ""]
        text += table(("code", "p", "seeds", "DEM frames", "DEM errors", "accepted fixed", "accepted float",
                       "difference", "failure fixed", "failure float", "difference"), rows)
        text += ["DEM columns decoded against DEM columns ignored", "-" * 47, "",
                 "The same patterns decoded on the base code alone with its own priors, reported, not gated.", ""]
        text += table(("code", "p", "format", "accepted ignored", "accepted DEM", "failure ignored", "failure DEM",
                       "converged ignored", "converged DEM"), effect)

    # sliding-window mode, gated
    rows = []
    points = {}
    for task, out in zip(sliding_tasks, sliding_out):
        key = task[1], task[2], task[5], task[6], task[7]
        if key not in points:
            points[key] = {True: dict.fromkeys(out[True], 0), False: dict.fromkeys(out[False], 0)}
        for fixed in (True, False):
            for field, value in out[fixed].items():
                points[key][fixed][field] += value
    for (name, p, commit_rounds, k, threshold), out in points.items():
        fixed_accept, fixed_lfr = rates(out[True])
        float_accept, float_lfr = rates(out[False])
        d_accept = relative(fixed_accept, float_accept)
        d_lfr = relative(fixed_lfr, float_lfr)
        for label, value in (("acceptance", d_accept), ("logical failure", d_lfr)):
            if abs(value) > TOLERANCE:
                misses.append(f"{name} sliding p={p}: {label} differs by {value:+.1%}")
        rows.append((name, commit_rounds, k + 1, p, threshold, fixed_accept, float_accept, f"{d_accept:+.1%}",
                     f"{fixed_lfr:.2e} ({out[True]['failed']})", f"{float_lfr:.2e} ({out[False]['failed']})",
                     f"{d_lfr:+.1%}"))
    if sliding_tasks:
        text += ["Sliding-window mode, fixed point against floating point", "-" * 55, "",
                 f"{sliding_frames} attempts per rate, each decoded as a chain of windows with the same schedule in both "
                 "formats, measurement errors at half the data rate. Gated like the window mode.", ""]
        text += table(("code", "C", "windows", "p", "threshold", "accepted fixed", "accepted float", "difference",
                       "failure fixed", "failure float", "difference"), rows)

    # sliding windows against one window, reported
    rows = []
    for task, out in zip(one_window_tasks, one_window_out):
        _, name, p, _, _, commit_rounds, k, threshold, whole = task
        slide_accept, slide_lfr = rates(out[True])
        one_accept, one_lfr = rates(out["one"])
        rows.append((name, commit_rounds, k + 1, whole, p, f"{out['agree']:.1%}", slide_accept, one_accept,
                     f"{slide_lfr:.2e} ({out[True]['failed']})", f"{one_lfr:.2e} ({out['one']['failed']})"))
    if one_window_tasks:
        text += ["Sliding windows against one window", "-" * 34, "",
                 f"Fixed point, {frames} attempts of four rounds per rate. Agreement counts the attempts with the same "
                 "accept decision and, when accepted, the same correction. Reported, not gated.", ""]
        text += table(("windows of", "C", "windows", "one window", "p", "agreement", "accepted sliding",
                       "accepted one window", "failure sliding", "failure one window"), rows)

    # prior scale and normalization sweep
    rows = []
    for task, out in zip(sweep_tasks, sweep_out):
        fa, fl = rates(out[True])
        ga, gl = rates(out[False])
        rows.append((task[0], task[1], task[4], task[5], task[7], f"{relative(fa, ga):+.1%}", f"{relative(fl, gl):+.1%}",
                     out[True]["converged"], out[False]["converged"]))
    if sweep_tasks:
        text += ["Prior scale and normalization", "-" * 29, "",
                 f"{sweep_frames} patterns per point, threshold scaled with the prior. Reported, not gated.", ""]
        text += table(("code", "p", "largest prior", "norm", "threshold", "acceptance", "logical failure",
                       "converged fixed", "converged float"), rows)

    # pipeline depth, fixed point
    rows = []
    by_point = {(t[0], t[1]): out[True] for t, out in zip(main_tasks, main_out)}
    for task, out in zip(depth_tasks, depth_out):
        deep, shallow = by_point[(task[0], task[1])], out[True]
        rows.append((task[0], task[1], deep["converged"], f"{deep['iterations']:.2f}",
                     shallow["converged"], f"{shallow['iterations']:.2f}"))
    if depth_tasks:
        text += ["Pipeline depth", "-" * 14, "", f"Fixed point, {frames} patterns per rate.", ""]
        text += table(("code", "p", "converged D=4", "mean iterations D=4", "converged D=1", "mean iterations D=1"),
                      rows)

    text.append(f"Run time {time.time() - began:.0f} s.")
    text.append("")
    if args.quick:
        text.append("Quick run with too few patterns for the target, so nothing is gated.")
        misses = []
    else:
        text.append("Target met." if not misses else "Target missed: " + "; ".join(misses) + ".")
    report = "\n".join(text) + "\n"
    print(report)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(report)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
