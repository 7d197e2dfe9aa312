Verification
============

The block is verified against one transaction-level reference model, written from the interface and architecture
specifications without reference to the RTL. Expected values come from that model, from the independent behavioural
models in the unit testbenches, or from rules of the specification that a testbench checks directly. The RTL is
never used to produce an expected value.

Reference model and test codes
------------------------------

The model (dv/model) is a bit-exact NumPy description of the whole block: register map and both banks, commit
checks, stream framing and every error rule, detector formation, the layer scheduler with its pipeline depth and the
stale reads that follow from it, the check-node arithmetic, convergence with the speculative iteration and the
check-only sweep, the confidence pass, the decision and the statistics. A floating-point decoder with the same
schedule serves the number-format comparison. The model is checked by its own pytest suite, which compares the
vectorized decoder with a frame-at-a-time decoder and with hand-worked cases.

.. list-table:: Test codes, built with galois at test time
   :header-rows: 1

   * - Name
     - Code
     - Geometry
     - Use
   * - bb144
     - bivariate-bicycle [[144,12,12]] with measurement-error columns
     - MB 6, NB 18, Z 12
     - comparison, replay tests
   * - bb90_r2
     - bivariate-bicycle [[90,8,10]], window of two rounds
     - MB 6, NB 18, Z 15
     - comparison, replay tests
   * - hgp16
     - hypergraph product of a quasi-cyclic cycle code and a repetition code
     - MB 8, NB 24, Z 16
     - comparison, replay tests
   * - random full size
     - random code with 12 circulants per block-row
     - MB 8, NB 24, Z 64
     - latency, throughput, full-size replay
   * - small codes
     - random codes
     - Z 2 to 4, 2 or 3 block-rows
     - unit and reduced-build runs

The builder asserts that every logical support commutes with the stabilizers of the other type and is independent of
the checks.

Number-format comparison
------------------------

``make compare`` decodes 20,000 random error patterns at three physical error rates per code with the fixed-point and
the floating-point decoders (largest prior 14 units, normalization 14/16, D = 4, cap 32, threshold 8) and gates the
accepted-frame logical failure rate and the acceptance rate at 10% relative. The target is met at every gated point of
window mode. The whole run, with the OSD, sliding-window and erasure plans below, took 12 minutes with two worker
processes on a loaded 8-core machine and is not part of CI. It ends with an error because of the two OSD points and
the two erasure points that miss.

.. list-table:: Gated points (``make compare``)
   :header-rows: 1

   * - Code
     - p
     - Acceptance difference
     - Failure rate, fixed
     - Failure rate, float
     - Failure difference
   * - bb144
     - 0.03
     - +0.5%
     - 4.80e-3
     - 4.89e-3
     - -1.9%
   * - bb144
     - 0.04
     - -0.1%
     - 1.15e-2
     - 1.28e-2
     - -9.9%
   * - bb144
     - 0.05
     - +0.2%
     - 2.58e-2
     - 2.73e-2
     - -5.7%
   * - hgp16
     - 0.01
     - -1.1%
     - 5.47e-3
     - 5.65e-3
     - -3.1%
   * - hgp16
     - 0.015
     - -2.1%
     - 1.22e-2
     - 1.24e-2
     - -1.4%
   * - hgp16
     - 0.02
     - -3.3%
     - 2.51e-2
     - 2.52e-2
     - -0.2%

The bb144 point at p = 0.04 is within the target by 0.1%. Side runs of the same point with other seeds (13, 17, 19 and
23, 20,000 patterns each, not gated, described under Erasure-aware priors) gave -9.1%, -11.9%, -10.2% and -7.4%, so
the point misses the gate on two of four side seeds, each time with fewer failures in fixed point (known issue
compare-seeds). At normalization 12/16 the same comparison misses the target on bb144 (failure rate -33% at p = 0.04
and -35% at p = 0.05), so the reset value of the factor is 14/16. The error rates were moved up after a first run at
lower rates, where 5 to 25 failures per point could not resolve a 10% difference. bb90_r2 is reported but not gated,
for the same reason at p = 0.01. The run also sweeps the prior scale (largest prior 12, 14 and 16) and the factor (10
to 14), and reports converged frames and mean iterations at D = 4 and D = 1 (bb144 at p = 0.04: 12,161 and 12,453
converged, 6.69 and 4.13 mean iterations).

In sliding-window mode ``make compare`` decodes 100,000 attempts per rate on toric4x6_r4, the toric code of Z 12 as a
bivariate-bicycle code of two block-rows, in windows of W = 4 rounds with BPR 2 and C = 2, attempts of four windows
(10 rounds), measurement errors at half the data rate and threshold 8, as in window mode. The fixed-point and the
floating-point models decode the same attempts on the same schedule. Both gated figures are within 10% at every rate.

.. list-table:: Sliding-window mode, 100,000 attempts per rate (``make compare``)
   :header-rows: 1

   * - p
     - Accepted, fixed / float
     - Acceptance difference
     - Failures, fixed / float
     - Failure difference
   * - 0.015
     - 46,061 / 45,982
     - +0.2%
     - 303 / 319
     - -5.2%
   * - 0.02
     - 26,500 / 26,094
     - +1.6%
     - 349 / 359
     - -4.3%
   * - 0.025
     - 13,563 / 13,130
     - +3.3%
     - 326 / 312
     - +1.2%

With 300 to 360 accepted failures per point the comparison resolves differences of about 5%. Two earlier runs
decoded 20,000 attempts per rate, with 58 to 80 failures per point. The first, at threshold 8, missed the failure
target at p = 0.025 (-11.6%). The second, at threshold 6, was within 10% at every rate (worst -9.6%, at p = 0.025).
The threshold was then set back to that of window mode and the attempt count raised to 100,000.

The same run reports, without a target, attempts of four rounds decoded in windows of two or three rounds (C = 1)
against the same four rounds decoded as one window, on 20,000 attempts per rate: 91% to 96% of the attempts get the
same accept decision and correction, and one window accepts 4% to 17% more attempts at about the same failure rate,
as a check that the carry is right.

Ordered-statistics post-processor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make compare`` also decodes the window-mode patterns with OSD on every unconverged frame (K = 32, L = 4, OSD accept
on, OSD threshold 8 like the window threshold, cost limit 8191), in both number formats. The float model orders its
candidates by the float magnitude of the posterior, with ties by column index. These settings were fixed before the
first run. The gate is the one of window mode, and it is missed on bb144 at p = 0.04 and p = 0.05.

.. list-table:: OSD, fixed point against floating point, 20,000 patterns per rate (``make compare``)
   :header-rows: 1

   * - Code
     - p
     - Acceptance difference
     - Failures, fixed / float
     - Failure difference
     - Frames solved, fixed / float
   * - bb144
     - 0.03
     - +0.7%
     - 136 / 134
     - +0.8%
     - 4,651 / 4,575
   * - bb144
     - 0.04
     - -0.2%
     - 213 / 255
     - -16.3% (missed)
     - 6,819 / 6,621
   * - bb144
     - 0.05
     - +0.1%
     - 320 / 358
     - -10.7% (missed)
     - 8,206 / 7,870
   * - hgp16
     - 0.01
     - +0.0%
     - 109 / 110
     - -0.9%
     - 3,188 / 2,972
   * - hgp16
     - 0.015
     - +0.1%
     - 233 / 234
     - -0.5%
     - 6,243 / 5,879
   * - hgp16
     - 0.02
     - +0.3%
     - 397 / 391
     - +1.2%
     - 9,185 / 8,688

Both misses come from the frames that OSD accepts. Without OSD the same bb144 patterns give 136 and 151 failures at
p = 0.04 (-9.9%) and 224 and 237 at p = 0.05 (-5.7%), and the frames accepted through OSD add 77 failures to the
fixed-point count and 104 to the floating-point count at p = 0.04 (96 and 121 at p = 0.05) from about the same
number of accepted frames. The fixed-point decoder therefore fails less often, not more. On the frames that both
formats accept through OSD the failures are almost the same (51 and 53 at p = 0.04, 70 and 71 at p = 0.05). The
difference lies in about 100 frames per format that only one format accepts through OSD, and of those 26 fail in
fixed point against 51 in floating point at p = 0.04 (26 against 50 at p = 0.05). bb90_r2 is reported but not gated
(+36%, +16% and +8% from 11 to 140 failures).

To find the cause, both models were run side by side on the gated bb144 patterns (the seeds of ``make compare``, 20,000
per rate), which reproduces the failure counts above. Every frame on which the formats differ in acceptance or
outcome is counted once, at the first stage at which the two part. A negative failure difference means fewer failures
in fixed point.

.. list-table:: bb144 frames on which the formats differ, accepted frames with their failures in parentheses
   :header-rows: 1

   * - Stage
     - p
     - Fixed only
     - Float only
     - Both, outcome differs
     - Failure difference
   * - Converged in one format only
     - 0.04
     - 63 (3)
     - 116 (14)
     - 2 (2 fixed)
     - -9
   * - Both converged, confidence
     - 0.04
     - 246 (11)
     - 177 (12)
     - 0
     - -1
   * - Both converged, correction
     - 0.04
     - 0
     - 0
     - 2 (2 float)
     - -2
   * - Neither converged, confidence
     - 0.04
     - 62 (21)
     - 98 (49)
     - 0
     - -28
   * - Neither converged, OSD solution
     - 0.04
     - 0
     - 0
     - 2 (2 float)
     - -2
   * - Converged in one format only
     - 0.05
     - 97 (11)
     - 121 (29)
     - 2 (1 each)
     - -18
   * - Both converged, confidence
     - 0.05
     - 271 (23)
     - 207 (15)
     - 0
     - +8
   * - Both converged, correction
     - 0.05
     - 0
     - 0
     - 1 (1 float)
     - -1
   * - Neither converged, confidence
     - 0.05
     - 91 (21)
     - 125 (48)
     - 0
     - -27
   * - Neither converged, OSD solved in one format only
     - 0.05
     - 1 (1)
     - 0
     - 0
     - +1
   * - Neither converged, OSD solution
     - 0.05
     - 0
     - 0
     - 1 (1 float)
     - -1

OSD itself contributes almost nothing. The cost limit never acts, since no solved frame costs more than 120 units.
The key format does not matter either. On the fixed-point posteriors, ordering ties by descending instead of ascending
column index changes the logical result of 4 frames at or above the threshold at each rate. On the floating-point
posteriors, keys truncated to whole units change 0 and 2 such frames. The rounding of the confidence has no effect
because the threshold is a whole number of units.

The formats part in belief propagation. Of the 42 failures of difference at p = 0.04 (38 at p = 0.05), frames that
converge in one format only account for 9 (18), and frames that neither format brings to convergence but that part at
the confidence threshold for 28 (27). On the 152 frames of that group that both formats solve (197 at p = 0.05) the
two confidences at the cap differ by a median of 6 units (7.6), and only 1 of them (9) has both within one unit of the
threshold. The confidence of an unconverged frame is a snapshot of posteriors that are still moving. Decoding the same
frames at p = 0.04 with one more iteration changes the OSD accept decision of 103 of the 6,806 frames that fixed point
still solves (111 of 6,594 in floating point), about as many as part between the formats. The two trajectories differ
through quantization alone. Given the rounded priors of the fixed table (11 and 14 units against 11.43 and 14) and the
truncating normalization, the floating-point model reproduces the bit-exact posteriors of every frame at p = 0.04 and
the bit-exact counts at p = 0.05 without saturation, so saturation plays no part at these rates. With one of the two
changes alone the floating-point model gives 228 failures at p = 0.04 either way (against 213 and 255). At p = 0.05
the rounded priors alone give 351 and the truncation alone 299 (against 320 and 358), so the truncating normalization
weighs more.

The parting is biased. Of the frames that both formats solve, both accept about the same number of right solutions
(1,330 fixed and 1,335 float at p = 0.04, 1,159 and 1,167 at p = 0.05), but the floating-point confidence also passes
99 wrong solutions against 72 (118 against 89). In the unconverged confidence group the failures split 21 to 49 and 21
to 48, more than three standard deviations away from an even split at both rates. The two formats share the code of
the confidence pass, the candidate order, the sweep and the acceptance rule and differ only in their arithmetic, so
the miss is not a model fault. On bb144 the fixed-point confidence at the cap rejects wrong OSD solutions more often
than the floating-point one. Three frames at p = 0.04 show the pattern (frame numbers count from 0 in the pattern
stream):

- Frame 8453 (error weight 5) has the same hard decision at the cap in both formats. Fixed point reaches confidence 8
  and accepts a wrong OSD solution of cost 82, while the floating-point confidence of 7.53 rejects the frame.
- Frame 8259 (error weight 13) has the same hard decision and the same wrong OSD winner (columns 135, 144, 145 and
  159) in both formats. Column 135 lies in a logical support and ends at +1 in fixed point but at +18.04 in floating
  point, so only the floating-point decoder accepts the frame (confidence 17.16) and fails.
- Frame 11214 (error weight 9) is accepted by both formats with confidence 11 and 8.84. The hard decisions differ in
  3 columns, and the OSD winners differ (cost 6 in fixed point, 19.90 in floating point). Only the fixed-point
  correction is right.

The effect of OSD, reported without a target, is given below for the fixed-point decoder. OSD solves 75% to 97% of
the unconverged bb144 frames and every unconverged hgp16 frame but two. Acceptance rises by 9% to 15% on bb144 and by
11% to 41% on hgp16, and the failure rate of the accepted frames rises with it, because a frame accepted through OSD
fails three to ten times as often as a converged one on bb144.

.. list-table:: OSD on against OSD off, fixed point (``make compare``)
   :header-rows: 1

   * - Code
     - p
     - Accepted, off / on
     - Failure rate, off / on
     - Solved / unconverged
   * - bb144
     - 0.03
     - 14,990 / 16,279
     - 4.80e-3 / 8.35e-3
     - 4,651 / 4,809
   * - bb144
     - 0.04
     - 11,818 / 13,254
     - 1.15e-2 / 1.61e-2
     - 6,819 / 7,839
   * - bb144
     - 0.05
     - 8,693 / 9,984
     - 2.58e-2 / 3.21e-2
     - 8,206 / 10,929
   * - hgp16
     - 0.01
     - 16,804 / 18,608
     - 5.47e-3 / 5.86e-3
     - 3,188 / 3,188
   * - hgp16
     - 0.015
     - 13,747 / 17,112
     - 1.22e-2 / 1.36e-2
     - 6,243 / 6,243
   * - hgp16
     - 0.02
     - 10,779 / 15,243
     - 2.51e-2 / 2.60e-2
     - 9,185 / 9,187

Erasure-aware priors
~~~~~~~~~~~~~~~~~~~~

``make compare`` also decodes the window-mode patterns with leakage added, in both number formats. Every data and
measurement column is erased independently with probability p, an erased column is in error with probability one half
(its bit is XORed with a fair coin), the flags are exact, the erasure prior is 0 and the limit 65,535. The ordinary
errors use the window-mode seeds and the leakage a generator of its own (seed (7, 400 + i) at rate i), so the same
patterns without leakage are the window-mode ones. These settings were fixed before the first run, and the run was made
once. The gate is the one of window mode. It is met on bb144 at every rate, and the accepted-frame failure rate is
within 10% at every point, but acceptance misses the gate on hgp16 at p = 0.015 and p = 0.02.

.. list-table:: Erasure-aware priors, fixed point against floating point, 20,000 patterns per rate (``make compare``)
   :header-rows: 1

   * - Code
     - p
     - Accepted, fixed / float
     - Acceptance difference
     - Failures, fixed / float
     - Failure difference
   * - bb144
     - 0.03
     - 14,110 / 14,222
     - -0.8%
     - 223 / 221
     - +1.7%
   * - bb144
     - 0.04
     - 10,040 / 10,235
     - -1.9%
     - 366 / 404
     - -7.6%
   * - bb144
     - 0.05
     - 6,226 / 6,417
     - -3.0%
     - 428 / 472
     - -6.5%
   * - hgp16
     - 0.01
     - 15,367 / 16,373
     - -6.1%
     - 106 / 119
     - -5.1%
   * - hgp16
     - 0.015
     - 11,334 / 12,891
     - -12.1% (missed)
     - 168 / 199
     - -4.0%
   * - hgp16
     - 0.02
     - 7,886 / 9,593
     - -17.8% (missed)
     - 247 / 303
     - -0.8%

The hgp16 misses lie in convergence, not in the confidence pass. A separate run of 5,000 hgp16 patterns at p = 0.02,
not gated, converged 2,039 frames in fixed point and 2,586 in floating point, and of the frames that both converged
only 23 and 24 fell on opposite sides of the threshold.

The cause is an exact tie in the fixed-point format. At all three hgp16 rates the data prior rounds to 12 units
(11.86, 11.99 and 12.15 in floating point at p = 0.02, 0.015 and 0.01). An unerased measurement column has prior 14,
and its normalized message is 12 units in fixed point (14 x 14 / 16 truncated) against 12.25 in floating point. Where
such a message of opposite sign meets a data column, the fixed-point posterior cancels to exactly 0, while the
floating-point one is left at -0.39 at p = 0.02 (-0.26 at p = 0.015, -0.10 at p = 0.01). A zero posterior then blocks
the frame twice. Its hard decision is "no error", which is wrong when the column is in error. And an erased
measurement column, which has prior 0 and lies in one check only, takes its posterior from the smallest other
magnitude of that check, which is now 0, so it stays at 0 as well. The floating-point decoder gives the same column a
small magnitude of the right sign, and converges, while the fixed-point frame oscillates until the cap.

The trace was made on side runs with seeds other than the gated ones (ordinary errors (11, 2), leakage (11, 402)),
hgp16 at p = 0.02. In frame 15 (frames count from 0) data column 193 (block-column 12, lane 1) is in error. In the
first iteration layer 6 sends it -12, which takes it from 12 to 0 in fixed point and from 11.857 to -0.393 in
floating point. The erased measurement column 321 (block-column 20, lane 1) shares the check of layer 4 and holds 0
from iteration 3 in fixed point, against +0.344 in floating point. Floating point converges at iteration 6, and fixed
point reaches the cap without converging.

On 5,000 patterns of these seeds floating point converged 2,553 frames and fixed point 2,029. 524 frames converged in
floating point only and none in fixed point only. 509 of the 524 end with a column at exactly 0 in fixed point, and
465 with an erased column at 0, 453 of them with an erased measurement column. In each of the 490 erased measurement
columns stuck at 0 in these frames, the smallest other magnitude of the check is exactly 0 in fixed point and 0.30 to
0.39 in floating point, and no check holds a second erased measurement column. The largest posterior magnitude in
these frames is 36 units, so saturation plays no part. A rule that keeps every nonzero normalized magnitude at 1 or
more leaves the fixed-point count at 2,029, and so does round-to-nearest normalization, because 12.25 still rounds to
12.

Two rules that break the tie were tried in the model only, on side runs, and were not applied to the design:

- Round-up normalization, n = min(31, (m x alpha + 15) >> 4) for a magnitude m and the factor alpha in
  sixteenths.
- Step past zero. After the saturating write-back P' = clamp(P + delta), a P' of 0 with delta nonzero becomes +1 or
  -1 with the sign of delta.

Both close the hgp16 gap, but both push the failure rate of bb144 at p = 0.03, which meets the gate in the gated run
(-1.9% in window mode, +1.7% with erasure-aware priors), past 10% on side seeds. Seed 13 is the seed option of the
comparison script at 13 in place of 7, so its patterns are drawn like those of the gated run from another seed. The
runs at seeds 17, 19 and 23 use the generator streams (s, 2) and (s, 402) at every rate. All runs hold 20,000 patterns
per point.

.. list-table:: Candidate rules on side seeds, difference of fixed point against floating point (not gated)
   :header-rows: 1

   * - Rule
     - hgp16 erasure acceptance, p = 0.015 / 0.02, seeds 13 and 17
     - bb144 window failure rate, p = 0.03, seeds 13 / 17 / 19 / 23
     - bb144 erasure failure rate, p = 0.03, seeds 13 / 17 / 19 / 23
     - bb144 OSD failure rate, p = 0.03, seed 13
     - toric4x6_r4 sliding failure rate, p = 0.02, seed 13, 40,000 attempts
     - Points missed in the whole run at seed 13
   * - Truncation (design)
     - -11.8% / -19.0%, -11.8% / -18.2%
     - +1.1% / +2.6% / -2.7% / -0.5%
     - -1.9% / -1.3% / -2.0% / -3.7%
     - +5.8%
     - not run
     - 4 (sliding mode not run)
   * - Round-up
     - +1.0% / +2.3%, seed 17 not run
     - +11.7% / +5.8% / +27.0% / +8.3%
     - +10.8% / +11.0% / +12.3% / +7.7%
     - +2.2%
     - +7.4%
     - 2
   * - Step past zero
     - -0.5% / -0.7%, -0.5% / -0.8%
     - +24.1% / +8.9% / +24.9% / +4.0%
     - +4.4% / +2.8% / +1.5% / +1.3%
     - +31.7%
     - +11.4%
     - 3

The points missed at seed 13 are bb144 OSD and erasure at p = 0.04 (-14.5% and -11.2%) and hgp16 erasure acceptance
at p = 0.015 and 0.02 with truncation, bb144 window and erasure at p = 0.03 (+11.7% and +10.8%) with round-up, and
bb144 window and OSD at p = 0.03 (+24.1% and +31.7%) and sliding mode at p = 0.02 (+11.4%) with step past zero.

Step past zero hurts because its kick of one unit is a whole step of the format where the floating-point posterior
moves by a fraction of a unit. It lets oscillating frames settle late on a wrong word. In the window run at seed 13 it
has 22 accepted failures at bb144 p = 0.03 that truncation does not have, and 12 of them are frames that neither
floating point nor truncation converges, which with the rule converge at iterations 10 to 31 on a wrong correction
with confidence 8 to 14. The difference that decides these frames, 0.1 to 0.4 of a unit, lies below the resolution of
the 8-bit posterior. Unbiased rounding keeps the tie, and a rule that breaks it moves a whole unit. The design
therefore keeps the truncating normalization and the plain saturating write-back.

The gated run stands as measured, with acceptance of hgp16 at -12.1% (p = 0.015) and -17.8% (p = 0.02), and it was
not repeated, because design and model are unchanged and the run is deterministic. The side runs used other seeds and
are not gated measurements (known issue compare-erasure).

On the same side seeds the bb144 erasure point at p = 0.04, at -7.6% in the gated run, gave -11.2%, -11.1%, -9.9% and
-4.0% with truncation, with fewer failures in fixed point (known issue compare-seeds).

The same patterns decoded with the flags ignored (every prior from the table) are reported without a target. The
erasure-aware priors raise acceptance and lower the failure rate of accepted frames at every point in both formats.

.. list-table:: Flags used against flags ignored, fixed point (``make compare``)
   :header-rows: 1

   * - Code
     - p
     - Accepted, ignored / used
     - Failure rate, ignored / used
   * - bb144
     - 0.03
     - 8,734 / 14,110
     - 3.30e-2 / 1.58e-2
   * - bb144
     - 0.04
     - 4,443 / 10,040
     - 7.81e-2 / 3.65e-2
   * - bb144
     - 0.05
     - 2,008 / 6,226
     - 1.59e-1 / 6.87e-2
   * - hgp16
     - 0.01
     - 13,148 / 15,367
     - 1.88e-2 / 6.90e-3
   * - hgp16
     - 0.015
     - 8,356 / 11,334
     - 3.96e-2 / 1.48e-2
   * - hgp16
     - 0.02
     - 4,963 / 7,886
     - 7.44e-2 / 3.13e-2

With the DEM columns (``compare.py --modes dem``, part of ``make compare``) the window-mode patterns get DEM errors:
each DEM column of the test variants (34 on bb144, 64 on hgp16, drawn once from seed 29 under the limit of two DEM
edges per check) is the sum of two data columns that share a check and is in error at its own rate, between 0.5 and
1.0 times p. OSD is off. The run was made on the final design with the settings fixed in the script, and every point
is within 10%:

.. list-table:: DEM columns, fixed point against floating point, 20,000 patterns per rate (``make compare``)
   :header-rows: 1

   * - Code
     - p
     - Accepted, fixed / float
     - Difference
     - Failures, fixed / float
     - Difference
   * - bb144
     - 0.03
     - 13,311 / 13,273
     - +0.3%
     - 79 / 75
     - +5.0%
   * - bb144
     - 0.04
     - 9,499 / 9,551
     - -0.5%
     - 149 / 161
     - -6.9%
   * - bb144
     - 0.05
     - 6,073 / 6,077
     - -0.1%
     - 162 / 165
     - -1.8%
   * - hgp16
     - 0.01
     - 15,705 / 15,965
     - -1.6%
     - 163 / 168
     - -1.4%
   * - hgp16
     - 0.015
     - 12,096 / 12,305
     - -1.7%
     - 288 / 299
     - -2.0%
   * - hgp16
     - 0.02
     - 8,818 / 9,024
     - -2.3%
     - 394 / 402
     - +0.3%

The same patterns decoded on the base code alone, ignoring the DEM columns, are accepted less often and fail about
twice as often (bb144 at p = 0.05 in fixed point: 5,535 accepted with a failure rate of 5.24e-02, against 6,073 and
2.67e-02 with the DEM columns).

Testbenches
-----------

The top-level testbench (dv/tb) drives APB with a bus-functional master, the syndrome stream with an aggregator model
that inserts random gaps, and takes decisions with a factory-sequencer model that applies random or scripted
backpressure. A scoreboard compares every decision beat bit for bit and in order, and a cycle watchdog fails a test
that stops making progress. In every test a port monitor checks the wait states of every APB access against the
interface specification, that no output moves between clock edges, and that ``s_axis_tready_o`` agrees with some
occupancy of the two-entry input slice. The same testbench runs in the event-driven simulator and in Verilator. Two
unit testbenches (dv/unit) check the circulant shifter and the check-node array against behavioural models of their
own, and a third checks the permutation network against cases written from the model (Permutation network
testbench).

Each group of tests is a class in a package of its own (dv/tb/tb_tests_*.sv), and each test is a static task of that
class. tb_top selects the test named by the ``+TEST`` plusarg and runs it. The tests reach the bus models only through
the request queues of tb_bus_pkg, which the APB master and the aggregator poll, and the monitors only through
tb_env_pkg. The sequencer, the scoreboard, the latency and throughput meters, the aggregator and the APB master keep
there, as static members of one class each, every variable that a test reads or sets. A probe interface in tb_top
holds the block reset and copies of the ports that tests read (``irq_o``, ``s_axis_tready_o``, ``m_axis_tvalid_o``),
and tb_env_pkg keeps a virtual interface to it. A test resets the block with ``tb_reset::apply``, which drives the
probe's reset, and tb_top then empties the queues of the bus models. The checks of a test group that sample signals
at every clock edge, among them the port checks and the cover point on the ingest checker's inputs, stay in a monitor
module beside the group's package, which writes what its tests read into the package's class. Only these modules and
the watchdog read signals by hierarchical name. Verilator compiles every test and helper task as a coroutine of its
own, because no task reads another scope. Tests that wait for a clock edge wait for the events of ``tb_clock``,
because Verilator evaluates the edge of a virtual interface signal before tb_top sets the handle, and stops on a null
handle. Every test and replay of ``make test`` gave the same result and the same INFO lines (cycle stamps, decision
counts and measured latencies) in the event-driven simulator before and after the tests became class tasks (104 runs
at seed 1).

.. list-table:: Tests run by ``make test``
   :header-rows: 1

   * - Test
     - What it checks
   * - ``replay_*``
     - one per model vector file: zero syndrome, trapping set, threshold equal and one below, outcome map, zero
       logicals, code switch with a job in flight, framing errors at one and eight rounds, commit errors, register
       map with unmapped and misaligned reads refused, random jobs on bb144, bb90_r2 and hgp16, convergence at
       iterations 1 to 6, self-hazard codes of one and two block-rows, small codes, full size, the check-only sweep
       at caps 1 and 2, the jobs of the timing tests under both of their banks, and commit rules 2 to 4 with the
       offending slots at and above MB (accepted) and below MB (refused)
   * - ``replay_sliding_*``
     - model vectors of the sliding-window mode: attempts of one to 13 windows at C = 1 and C = W - 1, BPR 1 and 2,
       the window counter and a section paced at T(b) with no overrun (``basic``), a measurement error in the last
       committed round of every middle window (``w1``), iteration-zero, converging and capped windows at caps 1 and
       4 (``zero``), every framing rule in window 0, a middle and the final window, rule e with the enable clear,
       the enable cleared and a commit in mid-attempt (``errors``), every refused sliding setting with its exact
       COMMIT_ERROR bits and the field widths (``commit``), round indices wrapping from 7 to 1 (``wrap``), and the
       full-size attempts of the timing tests (``timing``)
   * - ``replay_osd_*``
     - model vectors of the post-processor: solved, failed and converged frames of bb144 and hgp16 at K 32 and L 4
       (``solved``), residuals outside the span of the candidates (``fail``), dependent candidates won by a flipped
       solution (``dependent``), a key at list position K - 1 shared by columns past the list (``ties``), K 1, K_MAX
       and K above the active columns (``k``), L 0 and 4 (``order``), the OSD accept enable, the OSD threshold and
       the cost limit at and past a frame's confidence and cost, and the check mask (``accept``), middle and final
       windows of sliding attempts (``sliding``), the OSD counters and histograms with clear and snapshot
       (``hist``), the enable clear with the other fields set (``disabled``), reset values, masks and commit rule 9
       of the OSD registers (``regs``), shadow writes, refused commits, snapshot and strobed writes of the OSD
       registers (``shadow``, ``stats``, ``strobes``, below), the frames of the gate-level replay at K 16 (``layout``),
       and in the reduced build a commit after reset that writes only the OSD enable byte, so that K keeps its reset
       value of K_MAX = 6, followed by OSD frames that K 5 fails or solves differently, with the OSD accept enable
       clear and then set (``k_reset``). Those frames decode alike at every larger K, so the replay also holds on the
       full build, where K resets to 32
   * - ``sliding_latency``
     - full size, BPR 1, W 8, C 6, cap 32, one beat every 64 cycles, non-converging attempts of one to six windows:
       every decision within 448 cycles and within J(b) of the attempt's last beat, and the iteration length from
       the same attempts at caps 32 and 24
   * - ``sliding_period``
     - full size at the same setting: no aggregator stall, window-ending beats 384 cycles apart, then ending beats
       exactly T(b) apart with a burst behind each, no overrun, STAT_WINDOWS
   * - ``sliding_flush``, ``sliding_reset``
     - a flush and a reset at points through an attempt, including the beat after round 8 (index 1): one frame-error
       decision after a flush, none after a reset, and the attempt's later beats dropped up to its TLAST
   * - ``sliding_overrun``
     - windows sent faster than T(b): IRQ_STATUS bit 5, irq_o, STAT_OVERRUNS once per overrun window, nothing lost,
       and a window-ending beat that breaks a framing rule counted as a frame error, not as an overrun
   * - ``sliding_backpressure``, ``sliding_disable``, ``sliding_code_switch``
     - the decision stream stalled for 2,500 cycles with attempts arriving, the enable cleared in mid-attempt, and a
       commit in mid-attempt between sliding and window mode and between two values of C
   * - ``sliding_first_cycle``, ``sliding_expiry``
     - an access and a beat in the first cycle after a reset that cut an attempt of a sliding bank, and deadline
       expiry of a final window and of a buffer that a middle window has just handed back
   * - ``sliding_carry_beat``
     - BPR 1, W 3, C 2, window-ending beats T(b) apart, the first new beat of each later window accepted 1 to
       T(b) - 2 cycles after the ending beat before it. Attempts of 20 to 40 middle windows (zero-syndrome, and
       random at caps 8 and 1), then attempts of one zero-syndrome middle window and a final window whose
       detector row 1 differs from its zero carry row 0 on two equal block-rows, so that it must reach the cap
       unconverged. Checked are the decisions, STAT_WINDOWS, no overrun, and a carry write in a cycle in which
       ingest takes a beat into the same window buffer (the ingest checker's cover, counted by the test), in the
       last group at least once
   * - ``osd_latency``
     - full size, cap 32, K 32, L 4, jobs every 512 cycles that all go through OSD, half of them solved: every
       decision within 448 cycles and within J(b) + O(b) of its last beat, no timeout, and the OSD counters and
       histograms. K above K_MAX (32) cannot be set, so the larger K that the reset deadline would allow is not run
   * - ``osd_period``, ``osd_iteration``
     - full size, OSD in every job, one beat every 64 cycles with no aggregator stall and last beats 512 cycles
       apart, the iteration length (8 cycles) from caps 32 and 24, and the latency difference of K 32 and K 8
       (30 cycles, as O(b) gives) and of OSD on and off (reported)
   * - ``osd_sliding_latency``
     - full size, BPR 1, W 8, C 7, cap 32, K 32, one round every 64 cycles, OSD in every window: every decision
       within 448 cycles and within J(b) + O(b) of the attempt's last beat, no overrun, STAT_OSD_RUNS equal to the
       number of windows
   * - ``osd_expiry``, ``osd_deadline_setting``
     - deadlines that expire from before OSD starts through every stage of its schedule, at K 6 and K 1: a timeout
       within 8 cycles of the expiry, the queued job behind it decided normally, and only finished passes counted.
       Settings with J(b) + O(b) above DEADLINE(b), taken by the commit, where OSD frames time out and a last beat
       behind a busy decoder is held until the decoder is idle
   * - ``osd_flush``, ``osd_reset``
     - a flush with and without a job open while a frame is in OSD (no effect on the frame), and resets inside
       OSD and at random points of traffic, followed by an access to an OSD register in the first cycle after reset
   * - ``osd_flush_full``, ``osd_reset_full``, ``osd_expiry_full``
     - ``osd_flush`` and ``osd_reset`` with the same codes on the full-size build, so that ``make coverage`` scores
       the abort paths of OSD and the expiry arms of the decoder on that build as well. ``osd_expiry_full`` has the
       codes of ``osd_expiry`` but not its sweep of every deadline, which is too long for the full-size model. It
       finds the first deadline with a normal result by bisection and then lets one deadline expire in the middle
       of each stage of the OSD schedule and once before OSD starts, with the same checks
   * - ``osd_code_switch``, ``osd_enable_change``
     - commits that change the OSD enable, K, the accept enable and both limits while a frame is in OSD (the frame
       keeps its bank), the enable changed between jobs, CFG_OSD written and CTRL.enable cleared during OSD,
       commit rule 9 with the enable set and clear, solved frames rejected by the check mask, and support bits of
       logicals that are not loaded kept out of a solved frame's correction
   * - ``osd_backpressure``, ``osd_first_cycle``
     - the decision stream stalled for 2,500 cycles and at 20% ready with OSD frames arriving, nothing lost and no
       timeout, and an access to every new register in the first cycle after a reset that cut an OSD frame
   * - ``gaps_osd_sliding_flush``, ``gaps_osd_sliding_reset``
     - reduced build, C 1 and 2: a flush and a reset while window 0 of an attempt is in OSD (at C 2 with the first
       new beat of window 1 taken). The flush gives one frame-error decision and the reset none, the attempt's later
       beats are dropped, and the next attempt, whose middle and final windows are both solved, is decided
       normally. After the flush the middle window counts in STAT_WINDOWS, STAT_OSD_RUNS and STAT_OSD_SOLVED, with
       no overrun
   * - ``gaps_osd_sliding_expiry``
     - reduced build, attempts whose middle and final windows are both solved by OSD: every deadline from O(b) + 24
       cycles below the attempt's latency up to it, with the checks of ``osd_expiry``, the latency within J(b) +
       O(b), and only finished passes and decoded final windows counted. Then the final beat is sent right behind the middle window at deadlines
       0 to 2, where it waits for the middle window's pass (one overrun each) and times out
   * - ``gaps_osd_sliding_backpressure``
     - reduced build, the decision stream stalled for 2,500 cycles and then at 20% ready while attempts of one to
       three windows arrive back to back, with their middle and final windows solved by OSD: nothing lost, no
       timeout, and the OSD counters, histograms and STAT_WINDOWS
   * - ``gaps_osd_k_columns``
     - reduced build, K 6, 4 and 1 on a code of four active columns: every candidate alone, two columns and a
       residual outside the span. The decisions at K 6 and K 4 are 2 cycles apart and those at K 6 and K 1 are 5
       cycles apart, because O(b) is set by the programmed K and not by K'
   * - ``erasure_latency``
     - full size, cap 32, K 32, L 4, every job erased and through OSD, jobs every 512 cycles, at BPR 1 with FB 3 and at
       BPR 8 with FB 24 (32 beats): every decision within 448 cycles and within J(b) + O(b) of TLAST, a flag beat, no
       timeout, and the counters
   * - ``erasure_sliding_latency``
     - full size, BPR 1, FB 3, W 8, C 7, cap 32, K 32, OSD in every window, one round every 64 cycles: every
       decision within 448 cycles of TLAST, no overrun, the window and OSD counters and the erased-count histogram
   * - ``erasure_latency_match``
     - the same job that runs to its cap with FB 0, with flag beats whose bits are all clear and with erased
       columns, OSD off and on: equal latency from TLAST (design review E4, F13)
   * - ``erasure_limit``
     - an erased zero-syndrome job decided at iteration 1, limits 0, 1, 2 and 65,535, every counter and the
       histogram, and a clear
   * - ``erasure_frame_errors``, ``erasure_more_rule_a``
     - early TLAST on each flag beat (rule d, outcome kept), a round index change inside the flag beats (rule b), a
       missing TLAST (rule e), detector beats without their flag beats, and rule a in place of every flag beat
   * - ``erasure_reset_flush``
     - a reset or a flush after one or two beats of round 0 with FB > 0: exactly one frame-error decision, then
       three jobs decided in order (design review E2)
   * - ``erasure_off``
     - commit rule 10 (a source past ROUNDS x FB, ROUNDS x FB above FW_MAX), sources at or above NB ignored, and FB 0
       written alone: the commit is accepted with every source out of range and the next jobs decode without flags
       (design review E3)
   * - ``erasure_code_switch``, ``erasure_more_commit_busy``
     - commits that change FB (2, 0, 1) while a job is half received, and a commit while a flagged job is in the
       decoder (STATUS decoder busy at the commit): every job keeps its bank's FB, prior and limit
   * - ``erasure_backpressure``, ``erasure_first_cycle``
     - the decision stream stalled and then at random ready with flagged jobs, nothing lost and no timeout, and an
       access to every new register in the first cycle after reset with their reset values
   * - ``dem_latency``
     - full size, cap 32, K 32, L 4, NX 64, BPR 1, FB 3 with the DEM source on flag word 7. The same unconverged job
       on an idle decoder with NX 64 and NX 0, OSD on and off: J(b) 2 cycles and J(b) + O(b) 3 cycles longer with
       DEM columns, OSD on against off apart by O(b), and the bounds J(b) = 342, O(b) = 81 and J(b) + O(b) = 423.
       Then three DEM columns flagged in the DEM source word with the limit at the erased count and one below, a
       zero-syndrome job kept from iteration zero by erased DEM columns alone, and solved and failed erased jobs
       every 512 cycles, each decision within 448 cycles and within J(b) + O(b), no aggregator stall, no timeout,
       and the counters
   * - ``dem_period``
     - full size, NX 64, K 32, L 4, eight-round jobs of one beat every 64 cycles, solved and failed in turn: no
       aggregator stall, last beats accepted exactly 512 cycles apart, every decision within 448 cycles and within
       J(b) + O(b), and the OSD counters
   * - ``dem_sliding_latency``
     - full size, BPR 1, W 8, C 7, cap 32, K 32, L 4, NX 64 with the DEM commit mask that rule 13 asks for, one round
       every 64 cycles, attempts of one to five windows that OSD fails in every window: every decision within 448
       cycles and within J(b) + O(b) of the attempt's last beat, STAT_WINDOWS and STAT_OSD_RUNS equal to the number
       of windows, no overrun
   * - ``dem_sliding_cap``
     - full size, BPR 1, W 8, C 4, NX 64, T(b) = 98 + 8 cap: cap 19 at one round every 64 cycles with no overrun and
       every decision within J(b), cap 20 at the same rate with nothing lost, at most one overrun per window in
       STAT_OVERRUNS and IRQ_STATUS bit 5 and irq_o set when one is counted, and cap 20 with window-ending beats
       T(b) apart and no overrun (design review G4)
   * - ``dem_osd_expiry``
     - the code of ``osd_expiry`` with block-rows 0 and 1 equal in their permutation slots, NX 0 and
       NX > 0: every deadline from O(b) + 24 cycles below the latency up to it, a timeout within 8 cycles of the
       expiry below the first normal deadline and the normal result from it on, the latency and the first normal
       deadline 3 cycles later with DEM columns, a solved and a failed frame at the first normal deadline and one
       below, and OSD on against off apart by O(b) = 17 + NB + K + 2 ceil(K / 8) (design review G3)
   * - ``dem_registers``
     - ID 0x494D4205 and the reset values, widths, byte strobes and unmapped neighbours of the DEM
       registers, the permutation slot words and the DEM table words, every DEM word refused while a commit waits
       for a job of the old bank, and rules 11 to 13 with their COMMIT_ERROR bits and interrupts (NX above Z_MAX, a
       connected column at NX, a mask bit at Z, one check on one column through both slots, stale slots at and
       above MB and a stale circulant at an enabled position accepted, the DEM commit mask in sliding mode, NX 0
       written alone). Then the first TREADY MB_MAX + 1 cycles later with NX > 0, the busy time of a good commit
       with NX 0 and NX > 0 before and after a DEM word is written (MB_MAX + 2 NB_MAX + 5, 2 MB_MAX + 2 NB_MAX + 6,
       MB_MAX + 2 NB_MAX + 7 and 2 MB_MAX + 2 NB_MAX + 8 cycles, taken relative to the first), and DEM words
       written at NX 0 that reach the new active bank when NX alone is committed
   * - ``dem_reset``
     - eight resets with a frame in flight that has an error on a DEM column and at random points of
       traffic, each followed by a read or write of a DEM register in the first cycle after reset, every DEM
       register at its reset value, no beat taken before the first commit, and the same bank's jobs decided and
       counted from zero. Then resets after two, five and eight beats of a sliding attempt with DEM columns, whose
       later beats are dropped before the next attempt is decided
   * - ``dem_flush``
     - a flush with no job open (no effect, no frame-error interrupt) and a flush with a job open
       behind a DEM frame, each 8 cycles before, in and 8 cycles after the middle of that frame's OSD pass: the
       frame decided as without the flush, the open job closed as a frame error, its last beat dropped and the
       next job decoded. Then flushes at points through sliding attempts with DEM columns, one frame-error decision
       each, and the window counters
   * - ``dem_backpressure``
     - the decision stream stalled for 2,500 cycles and then at 20% ready with DEM jobs (zero
       syndrome, an error on a circulant column, an error on a DEM column, never solved) at a deadline 4 cycles
       above J(b) + O(b), and sliding attempts with DEM columns behind a stalled stream: nothing lost, no timeout,
       TREADY low at the end of the sliding stall, the counters and STAT_WINDOWS
   * - ``dem_code_switch``
     - commits between banks with NX 2, with NX 0 and the enables kept (empty positions) and with
       NX 0 and the enables clear, while a job of the old bank decodes and while one is open at ingest: the new
       bank active and the commit busy after the check, every job decided by the bank it is bound to, and the
       shadow equal to the active bank, DEM word included, after the copy. Then sliding attempts open across
       commits that switch the DEM columns off and on keep their bank
   * - ``stats_lag``
     - a snapshot and a clear one cycle before, in and one cycle after the cycle in which a decision counts
   * - ``port_reset_one_edge``, ``port_first_cycle_one_edge``
     - the two port reset tests with a reset that spans a single rising edge
   * - ``smoke``
     - random traffic, gaps and backpressure, a code switch, statistics, histogram and interrupts
   * - ``random_init``
     - as ``smoke``, from a random initial state of the design
   * - ``latency``
     - full size, 32 iterations, non-converging jobs every 512 cycles, worst latency against 448 cycles
   * - ``throughput``
     - full size, 8-round jobs at one beat per 64 cycles, no aggregator stall, one job every 512 cycles
   * - ``backpressure``
     - decision stream stalled for 2,000 and 2,500 cycles while syndromes arrive, nothing lost, no timeout, the late
       job after the stall decoded
   * - ``deadline``
     - deadlines around the job bound with an idle decoder, a sweep of deadlines with bursts, every job decided
       once, in order and in time, then a deadline far below the bound, where every job times out at the ports
   * - ``late_arrival``
     - a round-0 beat with a new tag while both windows are taken is held, not lost
   * - ``framing``
     - framing rules a to e, discard, a lost last beat
   * - ``discard_first_tag``, ``discard_first_tag_full``
     - after each of two resets, a round-1 beat that moves ingest to discard, then in the next cycle a one-beat job
       of tag 0 and of tag 5, each decided once with no tag gap, on the reduced and on the full build
   * - ``reset``
     - five resets at random points in traffic, an APB access and a beat in the first cycle after reset
   * - ``flush``, ``disable_commit``, ``commit_stall``
     - flush of a partial job, enable cleared in mid-job then a commit, commit while the aggregator is stalled
   * - ``resync``
     - configuration writes and a second commit refused during drain and copy, shadow equal to the active bank after
   * - ``table_access``
     - APB table access during decoding waits and returns the right data
   * - ``timeout``
     - deadlines from 0 to past the latency of a zero-syndrome, a converging and a non-converging job of the
       model. Each job times out below one deadline and gets the model's decision from it on, that deadline lies
       the same number of cycles below the latency for all three jobs, and a timeout leaves within 8 cycles of the
       expiry. The output FIFO is then filled before the job closes and the decision stream opened at delays
       through the job, where a delay of r cycles lowers that deadline by r + 1, and deadline 0 expires while the
       FIFO is full
   * - ``timing_covers``
     - every pair of model jobs back to back under two banks, a frame-error job right after each decoded job, a
       job stopped by its deadline at 40 points with the next job queued, a deadline expiring while the output
       FIFO is full, and a statistics clear in the cycle in which a decision counts (one cycle after it leaves) and
       one cycle before it, with the counters read back (the first decision lost, the second counted)
   * - ``bank_switch``
     - the first beat of a job taken by ingest one cycle before, in and one cycle after the cycle in which a
       commit switches banks, the decision that of the old, old and new bank
   * - ``port_burst``, ``port_toggle``
     - beats back to back through whole jobs at one beat per cycle, and TVALID low between beats with every beat
       accepted in the cycle it is presented
   * - ``port_slice_full``
     - enable 0 and both windows taken: exactly two beats accepted after ingest stops, TREADY low until a window
       is free, nothing lost
   * - ``port_admission``
     - a last beat held in the input slice by the admission rule behind a long job and after a 2,000-cycle stall of
       the decision stream, then taken, no timeout
   * - ``port_admission_release``
     - a last beat held by the admission rule behind a job that runs to its cap, at three deadlines of J(b) plus 40,
       70 and 100 cycles. R is taken as the running job's J(b) less the cycles since its last beat was accepted, and
       the beat behind the held one must be accepted within 8 cycles of R falling to DEADLINE(b) - J(b), no timeout
   * - ``port_rule_a``
     - rule a with both windows taken, the new job's first beat waits in the slice
   * - ``port_flush``
     - flush with a last beat held in the slice at one and two rounds, which is then dropped under the discard rule
   * - ``port_reset``
     - resets with beats held in the slice, no decision from them before or after the reset
   * - ``port_first_cycle``
     - an APB read or write and a beat in the first cycle after reset, the beat waiting until TREADY rises
       MB_MAX + 6 cycles after the first commit write, in the cycle after STATUS.configured first reads 1
   * - ``apb_waits``
     - reset values, read data and wait states of every register group, tables idle and while decoding, reads right
       behind commit, snapshot, clear and flush
   * - ``apb_errors``
     - PSLVERR, read data and wait states of unmapped, misaligned and read-only accesses, of accesses while a
       commit is busy, and of a configuration write, a table write and a second commit right behind a commit
   * - ``unit_shifter``
     - every lifting size and shift, forward and inverse, lanes above Z zero, the stage-2 register, the same for the
       inverse shifts with the wrap amounts (Z minus the stage 4 shift) and the lane mask that the core registers for
       them, random jobs, the reset values (wrap 0, empty mask), and a row kept across a change of Z, whose slots
       with a shift at or above the new Z are not checked because the core writes nothing back from them
   * - ``unit_benes``
     - the forward and inverse permutation networks at three lane widths, and the permutation slot positions of
       the shifter network with their stage-2 register and check lane activity, against cases written from the
       model (Permutation network testbench)
   * - ``unit_cn_array``
     - ties, equal inputs, zero and saturated Q, normalization for every factor, missing minima, inactive slots and
       lanes, random layers with the stored state

The OSD tests predict every decision without the reference model. Their codes have all priors zero, so the
posteriors stay zero, a nonzero syndrome never converges and every key is 0. The candidates are then the columns
0 to K' - 1, an error on candidate columns is solved at cost 0 with the confidence (127, no logicals loaded) and
correction of the confidence pass, and detector rows that differ on two equal block-rows make OSD fail. Every check
of these codes has at least two columns, because a check of one column converges even from zero priors. In the
sliding tests every candidate lies in a committed block-column, so a solved middle window carries zero rows, and a
final window whose new rows hold the syndrome of two candidate columns that cancel on the carried rows is solved as
well.

The OSD registers are checked by four replays. ``replay_osd_regs`` reads the reset values of CFG_OSD,
CFG_OSD_LIMITS and the OSD statistics, writes every bit of both configuration registers, refuses writes to the
statistics and their unmapped and misaligned neighbours, and commits every setting of rule 9 at its limits (K 0, 1,
K_MAX and K_MAX + 1, 63, L 0, 4, 5 and 7, the enable clear), also together with rule 6. ``replay_osd_shadow`` shows
with OSD frames that shadow writes and refused commits (K 0, K_MAX + 1, L 5 to 7) leave the active bank unchanged
while the shadow keeps the written value, that accepted corner settings act from the next job, and that writes to
both registers are refused while a commit waits for a job of the old bank, with the old bank read back meanwhile.
``replay_osd_stats`` checks that the OSD snapshot holds while new decisions count, that a clear leaves it, and
that a write of snapshot and clear together snapshots first. ``replay_osd_strobes`` writes both configuration
registers with every strobe pattern, and commits a K and a cost limit written with partial strobes. The other registers
are written with every strobe set only.

The erasure-aware priors are replayed bit-exact by sessions of the model: ``replay_erasure_codes`` (bb144, bb90_r2
and hgp16 with erased columns in logical supports, OSD on and off), ``replay_erasure_geometry`` (BPR 1 and BPR 8, FB 1
and ROUNDS x FB = FW_MAX), ``replay_erasure_limit`` (the limit at the median count, counters and histogram against
the model), ``replay_erasure_bins`` (bin shifts 1 and 3), ``replay_erasure_sliding`` (carried flags, OSD on and off),
``replay_erasure_switch`` (a code switch that changes FB), ``replay_erasure_framing`` (frame errors on flag beats),
``replay_erasure_off`` (FB 0 written alone), ``replay_erasure_small`` (the field widths of the reduced build, run on
that build in both simulators), and the sessions of the design review rows: ``replay_erasure_more_close`` (F2),
``replay_erasure_more_copy`` (F3), ``replay_erasure_more_w2`` (F4), ``replay_erasure_more_high_bits`` (F8),
``replay_erasure_more_saturate`` (an attempt of 50 windows whose count passes 65,535, limits 65,534 and 65,535),
``replay_erasure_more_commit`` (a commit with a flagged job in the decoder) and ``replay_erasure_more_flag_rule_a``
(rule a on flag beats). The model does not predict STATUS while a commit waits for a job in the decoder, nor
overruns, so those sessions do not read them (known issue model-status-decoding).

The DEM columns are replayed bit-exact by sessions of the model: ``replay_dem_registers`` and
``replay_dem_registers_small`` (reset values, widths, strobes and unmapped neighbours of the DEM registers, slot
words and table words, writes refused during a commit, commit times with NX > 0 and with NX 0 after a DEM word write,
and rules 11 to 13 alone and together, at full size and in the reduced build), ``replay_dem_commit_errors`` (every
way to fail rules 11 to 13 on a bank with a weight-6 column, a weight-0 column and illegal slots at and above MB,
the rules together with rules 6 and 10, the DEM source in rule 10, and NX 0), ``replay_dem_slots`` (both
permutation slots of a block-row on one DEM column, weight 6 and weight 0, and a key tie between a DEM column and a
circulant column in OSD), ``replay_dem_sliding`` (middle windows that commit the DEM columns of their first C
rounds, a DEM column left out of the commit mask, and erasures with the DEM source on a flag word of its own),
``replay_dem_erasure`` (the DEM source on lanes below and above Z, counted toward the limit, and disabled),
``replay_dem_zero`` (iteration zero with negative DEM priors below NX, ignored ones at and above NX, erased DEM
columns and flags at and above NX), ``replay_dem_code_switch`` (commits between NX 0 and NX 64 with a job of the old
bank decoding or open), ``replay_dem_codes`` (the DEM variants of bb144 and hgp16 in window mode, with OSD and with
erasures), ``replay_dem_small`` (random DEM columns in the reduced build, window and sliding mode, OSD and
erasures), ``replay_dem_full_size`` (64 DEM columns on a full-size code, 48 of them of weight 6, both slots of every
block-row in use, OSD on), and the sessions of the design review rows: ``replay_dem_masked_lane`` (D1),
``replay_dem_lanes_above_z`` (D2), ``replay_dem_stale_rows`` (D4), ``replay_dem_table_copy`` (G1) and
``replay_dem_off`` (G2).

``make header`` compiles the software register header (sw/imb_regs.h) at -std=c11 -Wall -Wextra -pedantic -Werror,
with static checks of the OSD and erasure offsets, fields and reset values against the register map. The header needs C99 or
later for the 64-bit masks of the decision beat. The target also builds the permutation slot router
(sw/imb_dem_route.c) with its test program, runs it on route and split cases that the model writes (random rows
and the slot rows of the DEM variants of the test codes), and checks every setting, mask and split against the
model's network and router, and that illegal lists are refused.

Every test above runs in the event-driven simulator, and ``make test`` also runs the reduced-build tests in
Verilator. ``make coverage`` runs them all again in Verilator, the full-size tests and replays on the full build and
the others on the reduced build, together with the random regression below.

Permutation network testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``unit_benes`` (dv/unit/benes) checks ``imb_benes`` and the permutation slot positions of ``imb_shifter_net``
against the network of the model (dv/model/benes.py). It instantiates the forward and the inverse network at the
posterior width, the delta width and one bit, and compares every output with the model's result for each case. It
then drives the shifter network with the case's setting on slot position SLOTS - 2, and on SLOTS - 1 in every
other case, and checks the forward word in the stage-2 register and its hold without a valid, the inverse word with
the case's check lane mask as the activity, and that the other slot positions pass their words unshifted. The
shifter network's bound checker is bound in. ``make test`` runs the testbench at full size in the event-driven
simulator and in the reduced build in Verilator.

The case files cases_z64.hex, cases_z16.hex and cases_z4.hex hold the cases for Z_MAX 64, 16 and 4, and the
testbench reads the file of its build unless ``+CASES`` names another. A file starts with its case count, and a case
holds, in 32-bit words, a setting, random lane data, the model's forward and inverse outputs, a check lane mask and
the model's inverse output of the masked data. A missing, empty or short file fails the test.
dv/unit/benes/benes_cases.py writes the files from the model at seed 1 with these settings:

- all clear and all set,
- each stage with every switch set, and each stage with one switch alone,
- every setting of the 6-bit network at Z_MAX 4, 120 random settings at Z_MAX 16 and 60 at Z_MAX 64,
- the settings that the model's router gives for two whole permutations, a half and a single pair.

The files hold 76, 140 and 88 cases. A quarter of the cases have no lane active in the mask and a quarter every
lane. With ``--check`` the script compares the files with the model instead and fails on a file that is out of
date.

Random-geometry regression
--------------------------

The random regression replays model-written sessions on random quasi-cyclic codes through the vector player, on the
full build in Verilator. The model (dv/model/random_vectors.py) writes one vector file per seed and stops when the
session holds the requested number of decided jobs. Each code is drawn as follows.

.. list-table:: Random draws per code
   :header-rows: 1

   * - Quantity
     - Drawn from
   * - Z
     - 2 to 64, with 64 in one draw of seven and a list of odd, prime and power-of-two values in two of five
   * - MB, ROUNDS and BPR
     - MB 1 to 8, ROUNDS any divisor of MB, BPR = MB / ROUNDS
   * - NB
     - 1 to 24 (24 in one draw of five), at least MB / 6
   * - slots
     - 1 to 12 per block-row on distinct block-columns, at random slot positions, with a column weight of at most a
       drawn limit of 1 to 6. Unused slots hold random fields with the valid bit clear, and block-rows at and above MB
       are cleared.
   * - priors
     - a channel value of 4 to 40 with a jitter of 3, uniform over -128 to 127, mostly large with some 127 and -128, or
       0 to 8. Three codes in ten also get a single -128 or 127, and three in ten a -128 in a lane of a block-column
       that a slot names, and a session fails if no decided job loads one.
   * - sliding-window mode
     - about two codes in five (always the first code of a session): the enable, C from 1 to ROUNDS - 1, a commit
       mask that holds every block-column of the committed rows and random other bits, attempts of k = 0 to 6 later
       windows, and refused copies that break rule 8 (ROUNDS of 1, C of 0 or ROUNDS, a committed column missing)
   * - post-processor
     - about half of the codes, window and sliding alike: the enable, the accept enable in three codes of four, K
       from 1, 2, 8, 16, 24, 31 and 32 or from 1 to 32, and L from 0 to 4. The OSD threshold is the confidence of
       an OSD frame of the code plus -1, 0 or +1, or 0, or a random value, and the cost limit the cost of such a
       frame plus -1, 0 or +1, or 8,191, or a random value below 400. The other codes keep the enable clear with
       random fields, K 0 and L above 4 included. Refused copies break rule 9 (K 0, K above K_MAX, L above 4, or
       the enable with K 0).
   * - normalization, iteration cap
     - 1 to 16, or one of 10, 12, 13, 14 and 16; cap 1 to 32, weighted toward 1 to 4, 31 and 32
   * - logicals and supports
     - 0 to 16 logicals, support density 0.02, 0.1 or 0.3
   * - outcome map, check mask
     - random rows or the identity, and a mask of 0, 0xFFFF or a random value
   * - threshold
     - a confidence value that the model gives for a converged job of the code, plus -1, 0 or +1, and in some codes 0
       or a random value
   * - errors per job
     - independent column errors with 0 to 6 expected errors, or at a physical error rate of 0.05 or 0.2 in one job of
       ten. The raw outcome is the clean outcome of the predicted correction, that word with one bit flipped, or a
       random word.
   * - flag beats and erasure sources
     - FB 0 in two draws of five (half of them with junk in the sources, prior and limit), else FB from 1 to
       FW_MAX / ROUNDS with enabled sources below NB naming words below ROUNDS x FB and junk in the others. The first
       code of a session has FB 0 and the second, a sliding code, has flag beats. Some flag words carry bits at and
       above Z
   * - erasure prior and limit
     - prior 0 to 127; limit near a planned job's erased count, 0, 65,535 or a random value. An erased column is in
       error with probability one half

A prior of -128 had reached the decoder in every CI seed before, but the branch of the posterior unit that loads it
as -127 was never hit, because the decoder core clamped the prior on its way to that unit as well. The clamp in the
core was removed, so the posterior unit's clamp is the only one.

Every drawn code is checked against the commit rules of the interface specification by a function written from the
rule table and by the model's own check, and both must find it legal. In one code of four the session then writes a
copy of the code that breaks one rule (Z of 1 or 65, NB of 0 or 25, ROUNDS x BPR other than MB, BPR 0, a slot
column at or above NB, a shift at or above Z, a repeated block-column, a column weight of seven, cap 0 or 33,
normalization 0 or 17, 17 logicals), commits it and expects COMMIT_ERROR to hold the failed rules and the active bank
to be kept. ``make model-test`` checks the draws over 150 codes.

A session mixes the following at random: code switches by a commit between jobs while earlier jobs are still queued or
decoding, commits with a job of the old bank half received (then a configuration write and a second commit, both
refused), tag gaps, gaps of up to 600 cycles before a job, and register reads during traffic. The testbench adds up to
two idle cycles before each beat, holds ``m_axis_tready_i`` high in three cycles of four, and stalls the decision
stream (dv/tb/tb_stall_driver.sv) for 1 to 40 cycles or, in one stall of eight, for 200 to 3,000 cycles.

Every decision beat is compared in full and in order with the model. After a drain, which happens at random and at
the end of a session, the statistics are snapshot and all 22 snapshot registers, IRQ_STATUS and STATUS are compared.
Some values depend on cycle timing, which the model does not describe, and are not compared:

- While jobs are in flight only timing-free registers are read: STATUS bits 2:0 (bits 3:0 with a job known to be open,
  and bits 0 and 2 while a commit may still be copying), the snapshot registers, the commit bits of IRQ_STATUS,
  COMMIT_ERROR, the shadow configuration and LLR table, ID, CTRL and IRQ_ENABLE. The job-open and decoder-busy bits,
  the frame-error and tag-gap interrupt bits and the live counters change at cycles that the ports do not show, so no
  snapshot is taken in traffic.
- A job binds to a bank when ingest takes its first beat from the input slice, which the port does not show. A commit
  is therefore issued only when a later accepted beat proves that every job sent so far has been taken: the third
  beat of an open job (so mid-job commits need MB of at least 4), the third beat of the last job for a commit between
  jobs, or a drain when the code has fewer than three block-rows.
- DEADLINE is 4,095, so no job times out, and the session has no framing error or flush. Timeouts, deadlines,
  framing and flush are covered by their own tests.

.. list-table:: Random regression in CI (``make coverage``, ``RANDOM_SEEDS`` 1 to 8, ``RANDOM_JOBS`` 250)
   :header-rows: 1

   * - Seeds
     - Decided jobs
     - Iteration zero
     - Converged before the cap
     - Converged at the cap
     - Not converged
     - Accepted
     - Codes
   * - 1 to 8
     - 2,002
     - 456
     - 230
     - 80
     - 1,236
     - 448
     - 104

The CI seeds hold 26 commits with a job of the old bank open, 22 commits with old-bank jobs queued and new-bank jobs
sent at once, and 15 refused commits. 42 of the codes are sliding-window codes (741 attempts, 2,179 middle windows),
and 48 have OSD enabled, 25 of them sliding, which give 150 decisions through OSD, 21 of them accepted by the OSD
rule. ``make random-vectors`` prints these counts for every seed. Every decision of
the eight seeds matched in Verilator on the design with the input slice. After the registered APB read data and the
decoder core timing changes were merged, seeds 1 to 20 of 250 jobs and seeds 21 to 24 of 500 jobs (7,004 decided jobs)
were replayed in the event-driven simulator and every decision matched. On the merged design all eight seeds then
matched in Verilator as well (``make random``). Seed 1 ran 58,400 cycles in 312 s of CPU time.

.. list-table:: Run times on the 8-core CI machine while other jobs loaded it (load average 30 to 100)
   :header-rows: 1

   * - Step
     - Time
   * - ``make random-vectors``, 8 seeds of 250 jobs
     - 54 s
   * - the random-code checks added to ``make model-test``
     - 3.5 s
   * - full-size Verilator build with coverage, in ``make coverage``
     - 563 s (440 s in an earlier run at load average 40)
   * - one random seed in Verilator, in ``make coverage``
     - 1,364 to 1,832 s, eight seeds in parallel with other runs
   * - ``make coverage``
     - 3,336 s
   * - ``make random``, seed 1, merged design, full-size build included
     - 758 s (build 415 s)
   * - ``make random``, seeds 2 to 8 in parallel, build reused
     - 546 s

The times above were measured with the full-size model at -O0. At -O1, where it is compiled now, the seeds run about
five times as fast (Coverage run time, under CI run time).

``make random RANDOM_SEEDS="9 10 11" RANDOM_JOBS=1000`` runs a longer regression outside CI in the same build folder
as ``make coverage``, so the full-size model is not built twice. ``RANDOM_TIMEOUT`` (3,600 s by default) bounds each
seed's run. A seed that fails is listed in dv/known_issues.txt under its test name (``random_<seed>``), with the job,
and stays in the seed list.

CI run time
-----------

``.ci/run`` runs lint, elab and the proofs at once, writes the model and random vectors once, and then runs the tests,
coverage and the planted faults side by side, with the parallel jobs of each set from the number of cores. ``make
formal`` has one target per proof task and starts the longest tasks first. The script records the wall and CPU time
of each target, the load at its start and the total in build/times.txt.

Each Verilator model (reduced, full size and the two unit testbenches) is built once in a CI run, with coverage, by
``make coverage``. The Verilator runs happen there only, and a run that fails there fails that target as it fails
``make test``. The script runs ``make test
TEST_SIM=sim``, which runs the model checks and every top-level and unit test in the event-driven simulator only
(``make ci`` does the same). Outside CI a plain ``make test`` still runs the reduced-build tests in Verilator as well.
The event-driven simulator compiles each design once per target and loads it for every further run of that design.

The proofs and coverage each get as many parallel jobs as the machine has cores, and the tests and the planted faults
half as many, at least one. On 2 cores the four targets thus start six jobs, and the proofs and coverage keep both
cores busy after the tests and the planted faults end.

The last complete run before the post-processor took 2,623 s on a loaded 8-core machine, and its CI run took 6,024 s.
A CI run of the design with the post-processor passed lint, elab, the tests, coverage and the planted faults but
failed ``make formal`` with no proof failing. Each proof task ran with the shared prefix of its ``.sby`` file, so the
tasks of one file shared a working folder and its status database, and two of them started together by ``make -j``
could end on a database error (no such table). Locally the error came in 3 of 6 runs of the same pair of tasks. Each
task now runs in a folder of its own with its own database, and 6 of 6 runs of the pair passed. The script also runs
``make -k formal``, so every task runs after a failure, and ends with every task's status and the last lines of the
log of each task that did not pass.

The script was run three times on clean clones of the final design with an empty home folder, on the 8-core machine.
The 2-core run was bound to cores 0 and 1 with ``taskset -c 0,1``, so that ``nproc`` reported 2, and a 6-core run
was bound to the other six cores at the same time. The 8-core run came after both, alone on the machine. Every target
passed in each run: 105 of 105 test runs, 62 planted faults killed, 6 equivalent and 2 waived, all 46 proof tasks,
113 of 113 coverage runs with 100% of lines (1,668) and branches (987) merged and all 86 cover properties hit.

.. list-table:: Wall and CPU time of the CI targets (``.ci/run``, build/times.txt)
   :header-rows: 1

   * - Target
     - 8 cores, wall
     - 8 cores, CPU
     - 6 cores, wall
     - 6 cores, CPU
     - 2 cores, wall
     - 2 cores, CPU
   * - ``make header``
     - 0 s
     - 0 s
     - 0 s
     - 0 s
     - 0 s
     - 0 s
   * - ``make lint``
     - 83 s
     - 60 s
     - 87 s
     - 56 s
     - 127 s
     - 61 s
   * - ``make elab``
     - 2 s
     - 1 s
     - 1 s
     - 1 s
     - 1 s
     - 1 s
   * - vectors and random vectors
     - 117 s
     - 142 s
     - 130 s
     - 141 s
     - 232 s
     - 153 s
   * - ``make test TEST_SIM=sim``
     - 289 s
     - 1,000 s
     - 283 s
     - 520 s
     - 836 s
     - 329 s
   * - ``make mutants``
     - 368 s
     - 706 s
     - 398 s
     - 685 s
     - 1,387 s
     - 636 s
   * - ``make formal``
     - 823 s
     - 3,110 s
     - 1,568 s
     - 3,712 s
     - 3,538 s
     - 3,109 s
   * - ``make coverage``
     - 1,129 s
     - 4,256 s
     - 1,531 s
     - 4,756 s
     - 4,390 s
     - 4,931 s
   * - total
     - 1,246 s
     -
     - 1,661 s
     -
     - 4,622 s
     -

The targets are 45 minutes at 8 cores and 100 minutes at 2 cores, with the half hour of the requirements as the aim
at 8 cores. The 8-core run took 21 minutes and the 2-core run 77 minutes. In the 8-core run the longest proof task
took 433 s of process time (``core_order`` task ``order``) and ``prove_z2`` of ``latency_osd`` 404 s. Coverage sets its end: the full-size Verilator build with coverage took
1,836 s of wall time there, beside the proofs, and the eight random seeds 292 to 953 s each. The proofs took 3,109 s of
CPU time in all, and the longest task 262 s of process time. In the 6-core run, which shared the machine with the
2-core run, the task ``prove_z2`` of ``latency_osd`` took 1,090 s of process time, against 246 s on the same inputs in
the 2-core run, so process times still spread widely with the load (known issue ``formal-time``). The CPU time of
``make test`` is lower at 2 cores, because the event-driven simulator spreads one run over several threads where the
cores are free.

The previous complete run, before the work described in this section, took 4,374 s on 8 cores with 30,530 s of CPU
time in all: 11,515 s for the proofs, 9,957 s for coverage, 5,575 s for the planted faults and 3,087 s for the tests.
Its five proof tasks over the limit of 8 minutes and what was done about each are listed in Formal proofs (Run time).
The full convergence proof at Z 3 and the order proof with OSD for any bank now run in ``make formal-extra``, with
bounded tasks in ``make formal``. The test program of the Verilator builds was one coroutine of 404,000 lines of
C++ at full size, compiled at -O0 on one core. The tests are now static tasks of package classes (Testbenches), and
every model is built at -O1 (Coverage run time). The planted faults run only their catching test in the event-driven
simulator, after an elaboration check of the mutated design (Planted faults). Each Verilator model is built once per
run, by ``make coverage``.

With the erasure-aware priors the script was run on clean clones of the final design with an empty home folder, first
on 8 cores alone on the machine and then bound to cores 0 and 1 (``taskset -c 0,1``), while proofs of ``make
formal-extra`` ran bound to the other six cores. Both runs passed every target: 133 of 133 test runs, 78 planted faults
killed, 8 equivalent and 2 waived, all 52 proof tasks, and 141 of 141 coverage runs with 100% of lines (1,810) and
branches (1,049) merged and all 106 cover properties hit. The 8-core run took 1,024 s (17 minutes) and the 2-core run
3,656 s (61 minutes). The longest proof task was ``core_order`` task ``order`` in both, at 301 s and 290 s of process
time.

.. list-table:: Wall and CPU time of the CI targets with the erasure-aware priors (``.ci/run``, build/times.txt)
   :header-rows: 1

   * - Target
     - 8 cores, wall
     - 8 cores, CPU
     - 2 cores, wall
     - 2 cores, CPU
   * - ``make header``
     - 0 s
     - 0 s
     - 0 s
     - 0 s
   * - ``make lint``
     - 49 s
     - 34 s
     - 95 s
     - 34 s
   * - ``make elab``
     - 1 s
     - 1 s
     - 2 s
     - 1 s
   * - vectors and random vectors
     - 87 s
     - 114 s
     - 166 s
     - 110 s
   * - ``make test TEST_SIM=sim``
     - 250 s
     - 849 s
     - 710 s
     - 273 s
   * - ``make mutants``
     - 370 s
     - 683 s
     - 1,261 s
     - 609 s
   * - ``make formal``
     - 711 s
     - 2,474 s
     - 2,993 s
     - 2,615 s
   * - ``make coverage``
     - 937 s
     - 3,665 s
     - 3,490 s
     - 3,647 s
   * - total
     - 1,024 s
     -
     - 3,656 s
     -

The runs are shorter than those of the design before the feature although the suite grew, because the proofs took
less CPU time (the full latency proof with OSD at Z 2 moved to ``make formal-extra``) and the machine was less loaded.

With the full latency proofs with OSD back in ``make formal``, the split code store and the sixth planted-fault draw,
the script was run on clean clones of the final design with an empty home folder, first on 8 cores and then bound to
cores 0 and 1 (``taskset -c 0,1``). During the 8-core run one proof of ``make formal-extra`` (the convergence proof
with OSD at Z 2) ran bound to one of the eight cores, and during the 2-core run that proof and one more run of the
``order`` task of ``core_order`` ran on other cores. Both runs passed every target: 134 of 134 test runs, 85 planted
faults killed, 9 equivalent and 2 waived, all 54 proof tasks, and 142 of 142 coverage runs with 100% of lines (1,811)
and branches (1,049) merged and all 106 cover properties hit. The 8-core run took 1,406 s (23 minutes) and the 2-core
run 4,797 s (80 minutes). The longest proof task was ``core_order`` task ``order`` in both, at 526 s and 414 s of process time, so
in the 8-core run it was over the limit of 8 minutes for a task (known issue ``formal-time``). The two full latency
proofs with OSD took 310 s (Z 2) and 187 s (Z 3) in the 8-core run and 160 s and 364 s in the 2-core run.

.. list-table:: Wall and CPU time of the CI targets with the latency proofs with OSD in ``make formal`` (``.ci/run``, build/times.txt)
   :header-rows: 1

   * - Target
     - 8 cores, wall
     - 8 cores, CPU
     - 2 cores, wall
     - 2 cores, CPU
   * - ``make header``
     - 0 s
     - 0 s
     - 0 s
     - 0 s
   * - ``make lint``
     - 94 s
     - 61 s
     - 144 s
     - 64 s
   * - ``make elab``
     - 1 s
     - 1 s
     - 2 s
     - 1 s
   * - vectors and random vectors
     - 132 s
     - 148 s
     - 232 s
     - 147 s
   * - ``make test TEST_SIM=sim``
     - 295 s
     - 812 s
     - 832 s
     - 338 s
   * - ``make mutants``
     - 517 s
     - 987 s
     - 1,785 s
     - 843 s
   * - ``make formal``
     - 1,034 s
     - 3,720 s
     - 4,336 s
     - 3,656 s
   * - ``make coverage``
     - 1,274 s
     - 4,541 s
     - 4,565 s
     - 4,526 s
   * - total
     - 1,406 s
     -
     - 4,797 s
     -

The proofs took more CPU time than in the runs before (3,720 s against 2,474 s at 8 cores), because the two full
latency proofs with OSD came back and the order task of ``core_order`` took longer. Its model has the same numbers of
inputs, flops and gates as before, and the harness changes are inactive in that task, but the gate numbering of the
model changed, and the run time of pdr on it spreads with that and with the load (296 s to 526 s in this session's
runs).

Coverage run time
~~~~~~~~~~~~~~~~~

The test runner treats each model build and each run as a job on its ``--jobs`` slots. The builds come first, the
full-size model ahead of the reduced one and the unit testbenches, and the runs follow with the longest expected
first: the random regression, then the full-size tests and replays, then the reduced-build runs and the unit
testbenches. In each group the directed tests start before the replays, and the replays go by the size of their
vector file. A free slot takes the first job whose model is built, so the reduced-build runs and the unit
testbenches start as soon as their models are built, while the full-size model still compiles. Each run is
reported when it ends, and the results are listed in the order of the run list at the end. In the CI script
runs (CI run time) the reduced-build runs and both unit testbenches ended while the full-size model still compiled:
at 2 cores the first 61 runs ended within 859 s, and the full-size build took 1,836 s; at 6 cores 812 s.

Every Verilator model (the reduced and full-size designs and the unit testbenches) is compiled at -O1, its
evaluation and its construction code alike. The largest coroutine of the generated C++ is now one test of about 800
lines (181 coroutines at full size), and the longest functions are the design's own evaluation functions (148,000
lines at full size, 11,000 at the reduced build). -O2 is not used, for the reason given below the tables. The
figures of the table were measured on the shared 8-core machine, with one compile job and one output group, by the
test runner with ``--tests smoke,latency``, the builds of ``make coverage`` with ``--coverage``. The full-size build
takes 780 s of CPU time, and 1,007 s with coverage, nearly all of it in the design's own evaluation and construction
code (2.1 million lines of C++ in 488 files), so splitting the test program saves little CPU time. What it changes is
that no single file holds the compile back, so that it can spread over the runner's jobs, which was not measured with
more than one job. A cycle is one period of the testbench clock, which is 10 units of the time stamps in the logs.

.. list-table:: Verilator builds at -O1, tests as class tasks
   :header-rows: 1

   * - Build
     - Verilation, CPU time
     - C++ compile, CPU time
     - Wall time
     - Load average
   * - reduced build, as in ``make test``
     - 9.3 s
     - 103 s
     - 176 s
     - 17 to 20
   * - reduced build, as in ``make coverage``
     - 9.2 s
     - 144 s
     - 155 s
     - about 10
   * - full size, without coverage
     - 144 s
     - 636 s
     - 2,467 s
     - 70 to 85
   * - full size, as in ``make coverage``
     - 124 s
     - 883 s
     - 1,214 s
     - 16 to 27
   * - unit testbenches, shifter and check-node array
     - not measured apart
     - 25.5 s and 38.4 s
     - 30 s and 53 s
     - about 20

Every reduced-build test and replay (58 runs), every full-size test and replay (44 runs) and both unit testbenches
passed in Verilator on models built this way. The full-size runs gave the same INFO lines as in the event-driven
simulator.

The earlier figures below were measured with the test program as one coroutine, with coverage on, at load 5 to 15.
The reduced and unit models were then built at -O0, and the reduced build of ``make test`` took 1,018 s of wall time in
the final CI run.

.. list-table:: Full-size coverage model of ``make coverage`` by compile level, test program as one coroutine
   :header-rows: 1

   * - Step
     - -O0
     - -O1
   * - verilation (Verilator front end, 8 output groups)
     - 110 s
     - 110 s
   * - C++ compile, CPU time of all files
     - 361 s
     - 593 s
   * - C++ compile, longest file (the test program, at -O0 in both)
     - 90 s
     - 90 s
   * - smoke on the full-size build (3,161 cycles), CPU time
     - 53.2 s
     - 11.7 s
   * - osd_latency (8,264 cycles), CPU time
     - 162.7 s
     - 29.4 s
   * - replay_full_size (8,454 cycles), CPU time
     - 178.5 s
     - 30.0 s
   * - random_4 (87,477 cycles), CPU time
     - 1,484 s (CI run)
     - 174 s
   * - cycles per CPU second
     - 47 to 60
     - 270 to 500

Run side by side, osd_latency took 160.5 s at -O0 and 31.1 s at -O1. -O2 was not pursued, because one evaluation
function of 194,000 lines, which -O1 compiles in 20 s, had not compiled at -O2 after 14 minutes, and the design's
evaluation functions are still of that size. The coverage data of smoke, osd_latency and
replay_full_size are the same at both levels, point for point and count for count (3,745 points). In the CI run of
the table above the eight seeds took 1,484 to 2,308 s of CPU time at -O0 for 81,861 to 135,765 cycles. Seed 4 ran 8.5
times as fast at -O1. If the other seeds gain as much, they take 175 to 270 s at -O1, and at the gain of the directed
tests (4.5 to 6) they take 290 to 500 s.

On an idle 8-core machine ``make coverage`` (vectors already written) should take about 650 s, and 850 s if the seeds
gain no more than the directed tests: the full-size build 220 s, the runs 380 to 580 s, and the merge and report less
than 30 s. The run figures schedule the per-run CPU times of the CI run above on 8 jobs in the runner's start order,
with the seeds divided by 8.3 or 4.5 and the other full-size runs by 4.5, and add the reduced and unit builds (about
110 s of CPU time) spread over the 8 cores. At -O0 the same schedule gives 2,480 s for the runs in the new order and
2,800 s in the old one. In CI the proofs, the planted
faults and the tests share the machine with coverage, so it will take longer there. In the first run of the
table above, with more tests in the test program than when these figures were measured, the full-size build took
2,934 s and the eight seeds 892 to 1,350 s of wall time each, beside the proofs, and in the final run 1,948 s and
907 to 1,385 s.

With the DEM columns the script was run on clean clones with an empty home folder, bound to cores 0 and 1 (``taskset
-c 0,1``) and, started 40 minutes later, to the other six cores (``taskset -c 2-7``), side by side on the 8-core
machine. The 6-core run passed every target: 161 of 161 test runs, 104 planted faults killed, 10 equivalent and 2
waived, all 67 proof tasks, and 169 of 169 coverage runs with 100% of lines (2,029) and branches (1,203) merged and
all 112 cover properties hit. It took 2,110 s (35 minutes). The 2-core run was made on the commit before the coverage
exclusions were moved with their lines. Every target but coverage passed there, and its 169 coverage runs passed too,
but the report stopped on an exclusion whose line had moved. It took 5,576 s (93 minutes), within the 100 minutes set
for 2 cores. The DEM tests and proofs add about 25% of CPU time: 3,730 s for the proofs, 5,301 s for coverage, 1,597 s
for the planted faults and 1,628 s for the tests in the 6-core run. No run was made on all 8 cores.

.. list-table:: Wall and CPU time of the CI targets with the DEM columns (``.ci/run``, build/times.txt)
   :header-rows: 1

   * - Target
     - 6 cores, wall
     - 6 cores, CPU
     - 2 cores, wall
     - 2 cores, CPU
   * - ``make header``
     - 6 s
     - 4 s
     - 9 s
     - 4 s
   * - ``make lint``
     - 68 s
     - 46 s
     - 135 s
     - 51 s
   * - ``make elab``
     - 3 s
     - 1 s
     - 6 s
     - 1 s
   * - vectors and random vectors
     - 124 s
     - 136 s
     - 191 s
     - 147 s
   * - ``make test TEST_SIM=sim``
     - 760 s
     - 1,628 s
     - 1,417 s
     - 566 s
   * - ``make mutants``
     - 975 s
     - 1,597 s
     - 2,813 s
     - 1,484 s
   * - ``make formal``
     - 1,457 s
     - 3,730 s
     - 4,455 s
     - 3,452 s
   * - ``make coverage``
     - 1,986 s
     - 5,301 s
     - 5,385 s
     - 5,417 s
   * - total
     - 2,110 s
     -
     - 5,576 s
     -

Assertions
----------

Every unit has a bound checker in dv/sva (bound by dv/sva/imb_bind.sv), active in every test: APB4 and AXI4-Stream
protocol on the ports, FIFO and RAM wrapper rules, the scheduler's self-hazard rule, no write-back of a squashed
layer, one token per window, converged only when the final hard decision reproduces the syndrome, configuration of a
bank with a job in flight never changing, and the unit invariants listed in each checker.

Planted faults
--------------

``make mutants`` applies each row of dv/mutants/mutants.tsv (116 one-line faults, the first 30 drawn once with shuf,
15 in control logic and 15 in data paths, at least one of each per unit) to a copy of the tree. These are deliberate
test bugs and never part of the design. The rows of the units listed in dv/mutants/enabled_units.txt run in CI, and
every unit is listed. The equivalence proofs of the surviving rows (dv/mutants/equivalence) run first.

Each copy is first elaborated by the event-driven simulator, with the file list and top of every design that the
row's tests compile. A copy that does not elaborate ends as a build error (``no build``), which is no kill and fails
the target. A row is then run with the tests of its test column in order, in the event-driven simulator, until one kills it. The top-level and the unit testbenches print a start line (``test NAME, seed N``) at time 0, after the
simulator has built the design. A row is killed only when the log of its failed test holds that start line, naming
the test, and after it a failure. The failure must be a failed testbench check, the testbench's failed end or its
cycle watchdog (``TEST FAILED``, or ``FAIL`` from a unit testbench), or an error or failed assertion that the
simulator reports during the run. That last form is matched by ``IMB_SIM_ERROR_PATTERN``, which is set with the
simulator command. A failed test without the start line ends as ``no build``, and one that started and ended without
such a failure ends as ``no failure``. Both fail the target, as does a wall-clock time-out (900 s). A row expected
to be killed runs no test after the one that killed it. The rows
proved equivalent or waived run every test of their column, and the target fails when one of them is killed or when
any other row survives.

The elaboration does not catch every build error. A DPI import of a routine that no library holds elaborates, but
the simulator refuses to load the design before the run starts. This was shown with the line
``import "DPI-C" function bit imb_busy_probe(); assign core_regfile_busy_o = imb_busy_probe();`` in place of the busy
flag's assignment in imb_core_control.sv (line 481), applied to a copy in the build folder and run through the
runner's row function (``run_row``) with ``smoke``. Before the start-line check the row ended as killed (2.5 s), and
with it as ``no build`` (2.0 s). The fault is not a row of the table.

Before the post-processor, the CI run of the first 50 rows killed 43, five were proved equivalent and two were waived
(2,012 s). Of the first 30 rows, 26 are killed, and four (M11, M16, M29 and M30) change only the reset value of a
register whose every read is qualified by another register reset to 0, and survive every test. They are proved
equivalent to the design by a SymbiYosys miter with k-induction (dv/mutants/equivalence, rerun by ``make mutants``),
the two core rows at the reduced build only. None of the first 30 rows is waived. Two rows first survived and led to test changes: a
register-read compare that let unknown bits pass (M17), and a deadline expiry that no test reached at the ports
(M20).

A second draw added 20 rows (M31 to M50, 10 in control logic and 10 in data paths) on the lines that the
sliding-window mode and the review fixes added or changed, with the sliding replays and tests as their tests
(``dv/mutants/draw_mutants.py --append --since`` with the release 1.0 commit). Earlier rows kept their text and
follow their lines. 17 of the new rows were killed. M39 and M47 (the commit-mask rule of the commit check) first
survived their drawn tests and are caught by ``replay_sliding_commit``, which was added to their rows. M36 (the
reset value of the per-bank sliding flag in ingest) is proved equivalent by the method below. M32 and M42 are
equivalent at the ports, but that method cannot prove them, so they are the two waived rows, each with its reason
in dv/mutants/waivers.tsv. M32 changes a carry-sweep eligibility bit of block-row 0, which is never a carry row
because rule 8 makes C at least 1. M42 changes the reset value of a confidence pipeline flag that is read only
together with a valid flag reset to 0, but the next stage copies it without an enable, so the registers of the two
copies differ for a cycle.

After the ``timeout`` test moved from a forced expiry to port stimulus, rows M10, M20 and M25 were rerun with the
planted-fault runner and killed, and each row that names ``timeout`` was also run against that test alone. It kills
M10, M20, M24 and M25, and M11 and M30 survive it as equivalent rows.

A third draw added 20 rows (M51 to M70, 10 in control logic and 10 in data paths) on the lines that the
ordered-statistics post-processor added or changed, with its files (rtl/imb_osd*.sv) as the new unit ``osd``
(``dv/mutants/draw_mutants.py --append --count 20 --since`` with the last commit before the post-processor). The
confidence unit gained no line that an operator applies to, so it has no row in this draw. For this draw every unit
runs the OSD replays and tests first, and the core rows run ``replay_osd_sliding``, ``osd_expiry`` and
``replay_osd_solved`` before the core's earlier tests. Earlier rows kept their text and follow their lines.

.. list-table:: Rows of the third draw
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Kind
     - Fault
     - Result
   * - M51
     - core
     - imb_core_attempt.sv:70
     - control
     - an attempt counts as solved by OSD only if every window is
     - killed, ``replay_osd_sliding``
   * - M52
     - core
     - imb_core_osd.sv:46
     - data
     - the sweep writes its parity into every residual row but its own
     - killed, ``replay_osd_sliding``
   * - M53
     - regfile
     - imb_regfile.sv:217
     - data
     - OSD_CONF_HIST is not read-only
     - killed, ``replay_osd_regs``
   * - M54
     - code_store
     - imb_store_fields.sv:315
     - control
     - CFG_SLIDING and CFG_COMMIT_MASK are no longer mapped
     - killed, ``replay_sliding_zero``
   * - M55
     - code_store
     - imb_commit_check.sv:276
     - data
     - rule 9 refuses K equal to K_MAX
     - killed, ``replay_osd_regs``
   * - M56
     - decision
     - imb_decision.sv:99
     - data
     - OSD accept or the confidence threshold, instead of both
     - killed, ``replay_osd_accept``
   * - M57
     - stats
     - imb_stats.sv:100
     - control
     - STAT_OSD_ACCEPTS counts every decision
     - killed, ``replay_osd_hist``
   * - M58
     - stats
     - imb_stats.sv:112
     - data
     - costs of 256 and more leave the last cost bin
     - killed, ``replay_osd_hist``
   * - M59
     - osd
     - imb_osd_select.sv:239
     - control
     - the walk pipeline is cleared only by a start and an abort together
     - killed, ``osd_expiry``
   * - M60
     - osd
     - imb_osd_rank.sv:22
     - data
     - narrower cast of a one-bit term in the list-position adder
     - proved equivalent
   * - M61
     - osd
     - imb_osd_threshold.sv:288
     - control
     - the fine count of the crossing bin loses its top bit
     - killed, ``replay_osd_solved``
   * - M62
     - osd
     - imb_osd_threshold.sv:315
     - control
     - the threshold bin is the first whose count exceeds K
     - killed, ``replay_osd_sliding`` (checker rule below)
   * - M63
     - core
     - imb_core_osd.sv:56
     - control
     - the OSD result registers load whenever the pass is active
     - killed, ``replay_osd_sliding`` (checker rule below)
   * - M64
     - osd
     - imb_osd.sv:174
     - control
     - candidate groups are patched outside the patch state
     - killed, ``replay_osd_fail``
   * - M65
     - osd
     - imb_osd_select.sv:282
     - control
     - the tie budget reloads in every pass cycle but the first
     - killed, ``replay_osd_fail``
   * - M66
     - osd
     - imb_osd_select.sv:422
     - control
     - the record count clears in every pass cycle but the second
     - killed, ``replay_osd_fail``
   * - M67
     - stats
     - imb_stats.sv:189
     - data
     - the OSD cost histogram counts down
     - killed, ``replay_osd_hist``
   * - M68
     - osd
     - imb_osd_select.sv:270
     - data
     - every key equal to the threshold is selected
     - killed, ``replay_osd_fail``
   * - M69
     - osd
     - imb_osd_sweep.sv:164
     - data
     - a sweep solution beaten by another stays a best solution
     - killed, ``replay_osd_sliding``
   * - M70
     - osd
     - imb_osd_threshold.sv:364
     - data
     - the count below the threshold subtracts the fine count
     - killed, ``replay_osd_fail``

M54 first survived its drawn tests, none of which writes the sliding registers, and ``replay_sliding_zero`` was
added to its row. M60 is proved equivalent by the method below. M62 and M63 first survived every test of the block. Both are
equivalent at the block's ports but not at their own unit's ports, so the equivalence method cannot prove them, and
the two waivers are taken by M32 and M42. M62 picks a later coarse bin when the K-th key is the last key of its bin.
The threshold then lies above every listed key with no tie left, which selects the same K keys. M63 loads the
post-processor's result registers in every cycle of a pass, and in the cycle in which a result meets the job's
expiry. The result of the pass overwrites them, and a job start clears them before they are read again. Each is now
caught by a checker rule on the existing tests:

.. list-table:: Checker rules that catch M62 and M63
   :header-rows: 1

   * - Row
     - Checker
     - Rule
     - Tests that fail with the rule
   * - M62
     - imb_osd_select_sva
     - one cycle after a start, a threshold below 2^OSD_KEY_W has at least one tie to take (``threshold_ties``)
     - ``replay_osd_sliding``, ``replay_osd_k``, ``replay_osd_hist``
   * - M63
     - imb_core_sva
     - the OSD done flag (``osd_done``) rises only in the cycle after a result is taken
     - every OSD replay and test

Both rules pass on the design in the OSD replays and tests, and with them both rows are killed by
``replay_osd_sliding``, their first test (run of the two rows alone).

After the third draw, ``make mutants`` was run on the whole table with two parallel jobs on the shared machine (load
average 15 to 18). Rows M01 to M61 gave the results above, with every row of the first two draws killed, proved
equivalent or waived as before, and the run reached M61 after about 48 minutes, proofs and vectors included. It was
stopped there. The 20 rows of the third draw took 17 minutes with three jobs in their own run, and the nine rows after
M61 include the two survivors, which run all their tests, so the whole table takes about 55 to 60 minutes with two
jobs.

The catching tests were then chosen by running each row against the first test of its column alone, with the method
above, on the shared machine at load average 55 to 85. Twelve rows survived their first test (M07, M13, M19, M26,
M39, M46, M47, M54, M59, M61, M62 and M69), and five took 16 to 63 s to be killed by ``replay_random_bb`` (M02, M03,
M18, M24 and M25), against 5 to 11 s for most rows. Each of these rows was run against other tests of its column, and
some against ``smoke``, and the test that killed it soonest was moved to the front of the column. Two rows name a
test that their column did not list before: ``smoke`` for M13 and ``replay_sliding_errors`` for M46. M10 stays with
``replay_random_bb``, which killed it in 8 s once the simulator ended a run at its first error (Team tools). Before
that an assertion failed in every cycle of its run, which took 403 s. The three tests that killed M46 did so at the
watchdog, 181 to 315 s into the run, although a checker assertion had failed within 130 cycles. The run now ends at
that assertion.

With these columns ``make mutants`` (``SIM_JOBS=2``, vectors already written) took 673 s of wall time and 938 s of
CPU time on the shared machine at load average 20 to 33, and every row ended as before: 62 killed, 6 equivalent and
2 waived. The equivalence proofs, which run first, took 74 s of wall time in that run, and 323 s of wall time and
79 s of CPU time when run alone at load average about 70. The catching test of a killed row took 10 s on average,
compile included. The longest was M35, which ``replay_sliding_errors`` killed only at the watchdog (196 s). Run
side by side afterwards, its four tests killed it in 82 to 185 s, ``sliding_overrun`` first, which now leads its
column. The eight rows that are expected to survive make 28 test runs of 4 to 63 s each (499 s in all).

A fourth draw added 16 rows (M71 to M86, 8 in control logic and 8 in data paths) on the lines that the
erasure-aware priors added or changed (``dv/mutants/draw_mutants.py --append --count 16 --since`` with the last
commit before the erasure-aware priors). Before the draw, rows M17, M20, M21, M54 and M56 were moved to the lines
that their text had moved to, and ``dv/mutants/run_mutants.py --check-lines`` now reports every row whose line does
not hold its text (86 of 86 rows at their lines after the draw). For this draw each unit runs the erasure tests and
replays, a reduced-build test first: ``erasure_latency_match`` for the core, ``erasure_frame_errors`` for ingest,
``erasure_off`` for the code store and the register file, and ``erasure_limit`` for the decision unit and the
statistics. The draw fell on no line of imb_code_store.sv, imb_core_attempt.sv or imb_core_control.sv, so a fifth
draw was made on the new and changed lines of those three files alone (``--files``, two rows, M87 and M88).

.. list-table:: Rows of the fourth draw
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Kind
     - Fault
     - Result
   * - M71
     - core
     - imb_core_init.sv:199
     - control
     - a window with no negative initial posterior takes the iteration-zero decision even with a nonzero
       syndrome
     - killed, ``erasure_latency_match``
   * - M72
     - core
     - imb_core_init.sv:156
     - data
     - the erased-column count subtracts each erased lane
     - killed, ``erasure_latency_match``
   * - M73
     - ingest
     - imb_ingest.sv:571
     - control
     - every beat taken, detector beats included, is written as a flag word
     - killed, ``erasure_frame_errors``
   * - M74
     - ingest
     - imb_ingest.sv:80
     - data
     - the framing count of a job starts in the flag phase
     - killed, ``erasure_frame_errors``
   * - M75
     - regfile
     - imb_regfile.sv:213
     - control
     - bin 0 of ERASED_HIST is no longer mapped
     - killed, ``erasure_off``
   * - M76
     - regfile
     - imb_regfile.sv:60
     - data
     - the last ERASED_HIST address lies below the base, so no bin is mapped
     - killed, ``erasure_off``
   * - M77
     - code_store
     - imb_commit_check.sv:222
     - control
     - ROUNDS x FB and the rule 10 enable load in the idle state instead of the first walk step
     - killed, ``erasure_off``
   * - M78
     - code_store
     - imb_commit_check.sv:221
     - control
     - the rule 10 enable flag resets to 1
     - proved equivalent
   * - M79
     - decision
     - imb_decision.sv:122
     - control
     - a decision enters the histograms when it converged or passed its checks
     - killed, ``erasure_limit``
   * - M80
     - decision
     - imb_decision.sv:103
     - data
     - the limit rejects an erased count equal to the limit
     - killed, ``erasure_limit``
   * - M81
     - stats
     - imb_stats.sv:104
     - control
     - STAT_ERASED counts every decision
     - killed, ``erasure_limit``
   * - M82
     - stats
     - imb_stats.sv:105
     - data
     - STAT_ERASED_ACCEPTS counts every accept
     - killed, ``erasure_limit``
   * - M83
     - ingest
     - imb_ingest.sv:598
     - control
     - the flag copy runs only when nothing is left to copy
     - killed, ``erasure_frame_errors``
   * - M84
     - ingest
     - imb_ingest.sv:270
     - control
     - the sliding restart word adds the committed words instead of subtracting them
     - killed, ``replay_erasure_sliding``
   * - M85
     - decision
     - imb_decision.sv:106
     - data
     - the erased-count bin saturates only above 15
     - proved equivalent
   * - M86
     - regfile
     - imb_regfile.sv:210
     - data
     - the read decode of STAT_LIMIT_REJECTS matches every other address instead of its own
     - killed, ``erasure_off``

M84 survived its first test, ``erasure_frame_errors``, which runs no sliding bank. Run against every erasure test
and replay, it fails ``replay_erasure_sliding``, ``replay_erasure_small`` and ``erasure_sliding_latency`` and passes
the other 15. ``replay_erasure_sliding`` killed it soonest (1.3 s) and was placed at the front of its row. M78 and M85 passed all 18
erasure tests and replays (the ten ``erasure_*`` tests and the eight ``replay_erasure_*`` replays) and are proved
equivalent to the design by the equivalence method (dv/mutants/equivalence). M78 changes the reset value of the rule
10 enable flag of the commit check, which is loaded at the first step of every walk and read only at its last step.
Its proof needs induction depth 10, because the walk is MB_MAX + 1 steps long. M85 makes the erased-count bin
saturate only above ERASED_HIST_BINS - 1, and at that value the truncated count is the top bin as well. No row of
this draw is waived, so the waived rows stay at two.

Run alone with their first test and two jobs, before M84's column was changed, the 16 rows took 27 s of wall time
and 50 s of CPU time (load average 10 to 16).

After the fourth draw, ``make mutants`` (``SIM_JOBS=2``) was run on the whole table on the shared machine (load
average 9 to 20). It wrote the vectors, ran the 11 equivalence configurations (eight rows and three controls, each
with its expected result) and ran every row. It ended with 76 killed, 8 equivalent and 2 waived rows, and no row
survived, failed to build or timed out. Every row of the first three draws ended as before. The run took 440 s of
wall time and 765 s of CPU time, vectors and proofs included. The test runs of the 16 new rows took 65 s in all
(21 runs, compile included). Each killed row ran its first test only, and M78 and M85 ran every test of their
columns (seven runs, 29 s).

The fifth draw gave no control line, because the changed lines of the three files that the operators can change are
all data lines. M87 narrows the earlier windows' sum of erased columns to 15 bits in imb_core_attempt.sv:73, and
M88 inverts the address decode of CFG_ERASURE in imb_store_fields.sv:158. ``replay_erasure_more_saturate``, the only
test whose count passes 32,767, kills M87 and leads its row. ``erasure_off`` kills M88. No line of
imb_core_control.sv was drawn, so the erased field of the core token has no row of its own (it is checked by the
core checker's token assertion). The table now has 88 rows: 78 killed, 8 equivalent and 2 waived, the last two
rows run alone (``dv/mutants/run_mutants.py --only M87,M88``).

With the start-line check in the runner, ``make mutants`` (``SIM_JOBS=3``) was run on the 88 rows on the shared
machine (load average 16 to 38). Every row ended as before, with 78 killed, 8 equivalent and 2 waived, and no row
ended as ``no build``, ``no failure`` or ``time-out``. The run took 601 s of wall time and 788 s of CPU time, vectors
and proofs included.

A sixth draw added 8 rows (M89 to M96, 4 in control logic and 4 in data paths) on imb_core_control.sv, the core's job
state machine with its verdicts, result token, buffer release and remaining time. Four earlier rows (M10, M24, M25 and
M33) had followed their lines into that file when the core was split, and those lines were not drawn again. The seed
and count were fixed before the draw (``dv/mutants/draw_mutants.py --append --files imb_core_control.sv --count 8
--seed imb-core-control``, where ``--files`` takes the file name). Each row's tests are the core's tests of the first
draw followed by ``replay_osd_sliding``, ``osd_expiry``, ``replay_erasure_limit``, ``erasure_limit`` and
``replay_sliding_basic`` (``--tests``). The table was committed before any of its new rows was run.

.. list-table:: Rows of the sixth draw
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Kind
     - Fault
     - Result
   * - M89
     - core
     - imb_core_control.sv:226
     - control
     - a cap verdict is taken in every state except decoding
     - killed, ``replay_random_bb``
   * - M90
     - core
     - imb_core_control.sv:380
     - data
     - the token load defaults to 1 ahead of the state case
     - proved equivalent
   * - M91
     - core
     - imb_core_control.sv:290
     - control
     - a confidence pass start leaves the pass marked idle
     - killed, ``replay_random_bb``
   * - M92
     - core
     - imb_core_control.sv:458
     - control
     - a buffer is released only when a token handshake and the end of a middle window coincide
     - killed, ``replay_random_bb``
   * - M93
     - core
     - imb_core_control.sv:245
     - control
     - the check-only sweep's verdict leaves the sweep pending
     - killed, ``replay_random_bb``
   * - M94
     - core
     - imb_core_control.sv:472
     - data
     - the remaining time counts up instead of down
     - killed, ``port_admission_release``
   * - M95
     - core
     - imb_core_control.sv:425
     - data
     - the token loads in every cycle of the decoding and token states
     - killed, ``replay_random_bb``
   * - M96
     - core
     - imb_core_control.sv:418
     - data
     - after the post-processor only a middle window loads a token
     - killed, ``replay_osd_sliding``

Each new row was run through the runner's row function against the tests of its column, one at a time and in order,
until one killed it (three rows side by side). M89, M91, M92, M93 and M95 were killed by their first test in 5 to 6 s,
each by a bound checker assertion (the core's latency bound, the release of a buffer with its token, or the release of
a free buffer). M96 survived ``replay_random_bb``, ``replay_converge_1_to_6`` and ``timeout``, and
``replay_osd_sliding`` killed it in 8 s. That test now leads its row.

M90 passed all eight tests of its column (207 s in all). ``token_load`` is set to 0 ahead of the state case, and
every arm of the case, the default arm included, sets it again. It is proved equivalent by the equivalence method
(dv/mutants/equivalence), with ``token_load`` as the held-back net. Its control C4, which loads a token in every idle
cycle, fails the same harness at depth 3.

M94 passed all eight tests as well (207 s). With it the remaining time R grows while a job decodes, so the admission
rule holds a queued last beat until the decoder is idle, which none of those tests waits on. ``port_admission``, which
was not in the row, fails with it (13 beats accepted during the stall instead of 14). A new test,
``port_admission_release``, checks the release point itself. It takes R as the running job's J(b) less the cycles
since that job's last beat was accepted, which is the bound that J(b) gives, and asks that the held beat is taken
within 8 cycles of R + J(b) reaching DEADLINE(b). The margin of 8 cycles is that of ``port_admission``. On the design
the beat behind it was accepted 4 cycles after that point at all three deadlines, in the event-driven simulator and
in Verilator. With M94 it came 22, 52 and 82 cycles after it, and the row is killed (3 s). The new test leads the row,
followed by ``port_admission``.

No draw can fall on the erased field of the core token, because its lines copy the attempt's count and no operator
applies to them. The field is checked by the core checker's token assertion, which kills M87, and by the replays
that read an erased bit or a limit reject.

After the sixth draw, ``make mutants`` (``SIM_JOBS=3``) was run on the whole table of 96 rows on the shared machine
(load average 13 to 31). It ran the 13 equivalence configurations (nine rows and four controls, each with its
expected result) and every row, and ended with 85 killed, 9 equivalent and 2 waived rows. No row survived, and none
ended as ``no build``, ``no failure`` or ``time-out``. The first 88 rows ended exactly as in the run before the draw,
each with the same catching test. The run took 635 s of wall time and 902 s of CPU time, vectors and proofs included.

With the DEM columns the RTL of every unit but ingest, the register file, the decision unit and statistics changed.
The rows kept their faults and moved with their lines (``dv/mutants/draw_mutants.py --relocate`` with the last commit
before the feature, which matches the two versions of each file line by line, so a row never moves to another line
with the same text). Three rows sit on lines whose text changed and were rewritten with the same operator on the new
text: M08 on the convergence parity, now one line over the per-lane activity, M54 on the store's field decode, which
gained the DEM fields, and M72 on the erased-column count, which now counts only lanes that take part. The
equivalence proof of M78 moved to the reduced build at depth 12, because a commit check with NX > 0 walks 2 MB_MAX + 4
cycles.

A seventh draw added 20 rows (M97 to M116, 10 in control logic and 10 in data paths) on the lines that the feature
added or changed (``--append --count 20 --since`` with the same commit, seed ``imb-dem-columns``), with DEM tests as
the catching tests of each unit and a new unit, ``network``, for imb_benes.sv, whose lines the draw skips (parameter
arithmetic and multiplexers without an operator of the list). The draw now also skips every line whose names are
all constants, because such a line is settled at elaboration and no test can reach its fault. A row expected to be
killed now runs its tests in order until one kills it, as the draw script has always described, instead of its first
test alone.

.. list-table:: Rows of the seventh draw
   :header-rows: 1

   * - Rows
     - Unit and file
     - Killed by
   * - M97
     - shifter, imb_shifter_net.sv (the permutation positions of the generate loop)
     - ``unit_benes``
   * - M98, M99, M110, M113, M115
     - posterior, imb_posterior.sv (DEM word initialization, carry read mask, write-back enable, second delta, flip)
     - ``replay_dem_codes``
   * - M100
     - cn_array, imb_cn_array.sv (per-lane activity)
     - ``replay_dem_codes``
   * - M101, M102
     - core, imb_core_init.sv (DEM erasure) and imb_core.sv (row selection of the permutation slots)
     - ``replay_dem_codes``
   * - M103, M104
     - code_store, imb_store_access.sv and imb_store_fields.sv (table read completion, DEM register read data)
     - ``replay_dem_registers`` (second test of the row)
   * - M109, M111, M112, M114
     - code_store, imb_commit_check.sv (rules 13 and 11), imb_store_banks.sv (J(b) with NB + 1) and
       imb_store_fields.sv (permutation slot write)
     - ``replay_dem_commit_errors``
   * - M116
     - code_store, imb_store_access.sv (DEM word access grant)
     - ``replay_dem_table_copy``
   * - M105, M106
     - confidence, imb_confidence.sv (DEM word flag of stage 1, reset value of the walk's DEM flag)
     - M105 ``replay_dem_codes``; M106 proved equivalent
   * - M107, M108
     - osd, imb_osd_select.sv (lanes of the tapped DEM word, lane mask of the second walk)
     - ``replay_dem_lanes_above_z`` (second test of M107), ``replay_dem_stale_rows``

M106 changes the reset value of the walk's DEM flag, which every pass loads at its start. Before the first pass the
value reaches only the last flags of stages 1 and 2, which copy it in every cycle and are read only with their valid
flags, so the fault is equivalent. The equivalence configuration holds those two flags back with the mutated register
(a configuration may now list several), and the proof passes at the reduced build at depth 10. In the first run M97
ended as ``no build`` because the network's unit testbench printed no start line of the standard form; with the start
line it is killed by ``unit_benes``. That run of all 116 rows (``SIM_JOBS=3``) ended with 103 killed, 9 equivalent, 2
waived, M106 survived and M97 as ``no build``, before both were mended as above.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of the reduced build (Z_MAX 4, MB_MAX 3, NB_MAX 6, K_MAX 6). The core
harnesses take the erasure fields of both banks freely within commit rule 10 (FB 0 included) and give each window
flag words that are free when the core takes its descriptor and held while the window is in the core, so every core
proof covers the erasure-aware priors. The same
properties are written as concurrent SVA in dv/sva/imb_formal_mirror_sva.sv and run in every top-level test. The
assumptions of each harness are listed in Formal proofs (Environment).

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Kind
   * - ``decision_order``
     - every token taken yields exactly one decision beat, in token order, with its tag and status
     - full proof (abc pdr)
   * - ``core_order``
     - every window is released once and in order, every descriptor but a middle window yields exactly one token in
       order, a middle window is finished (carry rows written in order into the other buffer, confidence result in)
       before its release and before the next descriptor is taken, and a release follows within the job bound or the
       window time
     - full proof (abc pdr), any valid bank with or without the sliding mode, with the ``core_idle`` rules assumed,
       the progress task on a fixed test code
   * - ``store_hold``
     - while a bank has a job bound and not yet released, none of its fields changes and no table row of it is
       written
     - full proof (abc pdr)
   * - ``core_idle``
     - an idle core holds nothing of its last job or window but data (no carry sweep or carry write either), and the
       posterior is not written from the verdict to a decoded token or to the end of a middle window
     - full proof (abc pdr)
   * - ``converged``
     - a decoded token with converged set is presented only when the hard decision reproduces the syndrome
     - bounded at depth 50 (one whole job) at Z 2, 3 and 4 on a fixed test code. The full proofs (abc pdr) at Z 2, 3
       and 4 run in ``make formal-extra``, outside CI.
   * - ``latency``
     - with no output backpressure the token of a job or final window follows within J(b), and a middle window is
       released within T(b) - 2 cycles, of the later of its hand-off and the previous release
     - full proof (abc pdr) on a fixed sliding test code at Z 2, 3 and 4 with an iteration cap of 2
   * - ``latency_osd``
     - as ``latency`` with OSD enabled, within J(b) + O(b) for a job or final window and T(b) + O(b) - 2 for a middle
       window, with the post-processor replaced by a model that answers O(b) cycles after each start
     - full proof (abc pdr after the constant sweep) at Z 2 and 3 on the fixed sliding test code with OSD and the
       erasure fields free, with the erased mask of the initialization, the syndrome row of stage 2 and the converged
       output of the convergence unit cut, and bounded at depth 90 (the first window after reset) at Z 2, 3 and 4.
       The same full proof at Z 4, and the full proofs at Z 2, 3 and 4 without the cuts, run in ``make
       formal-extra``.
   * - ``core_order_osd``
     - the order property of ``core_order`` with OSD frames, and a release within J(b) + O(b) or the window time plus
       O(b), post-processor as in ``latency_osd``
     - bounded at depth 30 (jobs that end within 29 cycles of reset, no OSD pass) for any valid bank with or
       without OSD and the sliding mode, full proof (abc pdr) of the progress task on the fixed test code at Z 3. The
       full proof for any valid bank runs in ``make formal-extra``.
   * - ``core_idle_osd``
     - the idle rules of ``core_idle`` with OSD frames, no OSD pass in flight in an idle core, and the conditions on
       starts and aborts that the ``osd`` proofs assume of the core
     - full proof (abc pdr) in two tasks, any valid bank with or without OSD and the sliding mode
   * - ``converged_osd``
     - the property of ``converged`` with OSD enabled in both banks
     - bounded at depth 50 at Z 2, 3 and 4 on the fixed test code. The full proofs run in ``make formal-extra``,
       where the one at Z 3 passed.
   * - ``osd``
     - ``imb_osd`` presents a result exactly O(b) cycles after every start that is not aborted and no other result,
       and the winner of a solved result reproduces the residual (H_S x* = r over the candidates it selected)
     - full proof (abc pdr) of the time, bounded at depth 27 for the solved result (the first pass after reset with
       NB 1 and K up to 3 or NB 2 and K 1, any MB, Z, L and slot table)
   * - ``ingest_handoff``
     - descriptors alternate windows, a middle window and a window that follows one are presented only when the
       decoder holds no window, a middle descriptor is no frame error and has outcome 0, the zero-syndrome flag matches
       the window, and a window held by the decoder does not change
     - full proof (abc pdr) on ingest, any valid framing with or without the sliding mode and with FB 0. With flag
       beats the same rules and the flag rules (flag words of a held window stable, a flag beat in range and leaving
       the syndrome buffer unchanged, the sliding copy ended before hand-off and never writing the word of a flag
       beat) are bounded at depth 16 (task ``bmc_flags``), and proved in full in ``make formal-extra``
   * - ``prior``
     - at every posterior initialization write an erased lane holds the erasure prior, an active lane the table
       value and an inactive lane 0
     - bounded at depth 24 (the first initialization pass after reset) at Z 2, 3 and 4, any valid bank with any
       flag words

Every task passed in the final run of ``.ci/run`` on the design with OSD (46 tasks, 11,515 s of CPU time), five of
them over the limit of 8 minutes of process time for a task of ``make formal``. After the changes listed in Formal
proofs (Run time), the full convergence proof at Z 3 and the order proof with OSD for any bank run in ``make
formal-extra``, with bounded forms in ``make formal``. In a measurement of every task from the command line, at most
two at a time on the shared 8-core machine, all 46 tasks passed in 3,009 s of process time in all, the longest in 321
s (``core_order`` task ``order``). In the CI script runs on the merged design (CI run time) all 46 tasks passed
with 3,110 s of CPU time at 8 cores and 3,109 s at 2 cores, the longest in 433 s and 262 s. With the erasure-aware
priors, ``make formal`` has 52 tasks, which passed in 2,048 s of process time at most three at a time on the shared
machine, the longest in 379 s (``core_order`` task ``order``). The full latency proof with OSD at Z 2 took 839 s
with the erasure fields free and moved to ``make formal-extra``. It came back into ``make formal`` at Z 2 and 3 with
three more cut points (Formal proofs, Abstraction). With every task of ``make formal`` run by its make target, two and
three at once on the shared machine under a load average of 9 to 42, all 54 tasks passed in 2,695 s of process time,
the full latency proofs with OSD in 80 s at Z 2 and 309 s at Z 3, and the longest task was ``latency_osd`` task
``prove_z3``. At Z 4 the same proof took 197 s in one run and was stopped after 553 s in another on the same model,
so it runs in ``make formal-extra``.

Coverage
--------

``make coverage`` builds the reduced and the full-size design in Verilator with line and branch coverage, runs every
test on the build it needs (the full-size tests, the full-size replays and the random regression on the full build,
the rest on the reduced build), runs the unit testbenches, merges the results, scores the RTL files only, applies
the exclusions of dv/coverage_waivers.txt (each with its reason) and fails when the merged figure is below 90% of
lines or of branches. The report gives the figure of the full-size build alone on a line of its own.

Every cover property of the bound checkers (dv/sva) must be hit. The target fails on a cover property with no hit,
and on one that the merged data holds no record of, and prints a line naming the checker file, the line and the
label of each. It also fails when it finds no cover property in the checkers at all. With ``--no-run`` the report
is made again from the data already in the build folder, without running the tests.

.. list-table:: Coverage of the design with the erasure-aware priors (``make coverage`` in the CI script runs, seed 1, random seeds 1 to 8)
   :header-rows: 1

   * - Runs
     - Lines
     - Branches
   * - merged: reduced build, full-size build and unit testbenches
     - 100% (1,810 of 1,810)
     - 100% (1,049 of 1,049)
   * - full-size build alone
     - 99.8% (1,806 of 1,810)
     - 99.6% (1,045 of 1,049)

All 141 runs passed in both CI script runs (CI run time), with all 106 cover properties hit. An earlier run of 132
runs, before ``replay_erasure_more_saturate`` was added, missed one branch, the saturation of an attempt's
erased-column count at 65,535 in rtl/imb_core_attempt.sv, which that replay now takes. The figures of that run were measured with ``--jobs 3`` on the shared 8-core machine at a load of
5 to 28. The register-file checker then selected the erased-count histogram word inside ``$past``, on which Verilator
5.052 stops, so the run took the word through a signal of its own, as the checker now does. ``make coverage`` then
took 1,494 s of wall time and 3,672 s of CPU time. Without the model and random vectors (122 s of CPU time when run
alone) the coverage step took about 3,550 s of CPU time, against 4,931 s in the 2-core CI run (CI run time). The
full-size Verilator build took 482 s of wall time and each random seed 200 to 342 s. The run stopped at the report, on
an exclusion that no longer named a coverage point, and the report was made again from the same data (``--no-run``)
after the exclusions were moved to their lines. The run on two cores was not repeated.

.. list-table:: Coverage of the design with the post-processor (``make coverage`` in ``.ci/run``, seed 1, random seeds 1 to 8)
   :header-rows: 1

   * - Runs
     - Lines
     - Branches
   * - merged: reduced build, full-size build and unit testbenches
     - 100% (1,668 of 1,668)
     - 100% (987 of 987)
   * - full-size build alone (52 runs)
     - 99.8% (1,664 of 1,668)
     - 99.6% (983 of 987)

All 113 runs of each of the three ``.ci/run`` runs of CI run time passed and gave the figures above. The design
now has more scored lines than before (1,597 lines and 955 branches), because the decoder core is split into three
modules and the selection has new stages and enables. The 2-core run took 4,390 s of wall time for coverage, 1,836 s
of it for the full-size Verilator build beside the proofs.

dv/coverage_waivers.txt holds nine exclusions, none of them for the erasure-aware priors. With the new fields of
the code store and the decoder core, the constant reset function, the default arm of the commit state, the recovery
arm of the core state and the remaining-time saturation moved down by one to six lines, and their exclusions follow
them.

The exclusions of the design with the post-processor were as follows. The seven of the sliding-window release name the
same statements as before at their lines in the design with the post-processor. The recovery arm of the decoder core's
state register now stands for code 7 alone, because the OSD state is the seventh named state, and the bound of the
remaining-time sum includes O(b) at the largest field values (1,176 cycles a term). The two new exclusions are the
odd-width fold of the lane adder trees in the OSD selection and threshold units, which is never taken because Z_MAX is
a power of two in both builds. The two exclusions of the decoder core follow its state register and remaining-time sum
into rtl/imb_core_control.sv.

The abort paths of OSD and most expiry arms of the decoder core are now also taken on the full-size build, by
``osd_flush_full``, ``osd_reset_full`` and ``osd_expiry_full``. The full-size build alone still misses an expiry in
the core's initialization and finish states (two lines and one branch each), which the reduced-build tests take, and
the odd-width fold of the rank unit's adder tree and the range test of the sweep's last group, which K_MAX 6 of the
reduced build takes and K_MAX 32 does not.

All 86 cover properties of the checkers were hit, every OSD cover point of the plan among them, and the cover of a
carry written in the cycle in which ingest takes a beat into the same window buffer (imb_ingest_sva), which
``sliding_carry_beat`` aims at. The cover properties of the post-processor are listed below with their hits in the
merged data.

.. list-table:: OSD cover properties
   :header-rows: 1

   * - Cover property
     - Event
     - Hits
   * - ``c_residual_outside_span``
     - a pass ends with the residual outside the span of the candidates (OSD fails)
     - 1,443
   * - ``c_winner_not_x0``
     - a solved pass is won by a flipped solution rather than x0
     - 34
   * - ``c_winner_x0``
     - a solved pass is won by x0
     - 727
   * - ``c_nonpivot_in_list``
     - an elimination step finds no new pivot
     - 4,813
   * - ``c_tie_refused``
     - a lane with the threshold key is refused in the second walk, so t* is admitted only in part
     - 5,904
   * - ``c_tie_split_in_word``
     - lanes with the threshold key are admitted and refused in the same posterior word
     - 909
   * - ``c_osd_middle_window``
     - OSD starts on a middle window of a sliding attempt
     - 1,055
   * - ``c_osd_middle_failed``
     - a failed OSD result is taken in a middle window
     - 872
   * - ``c_osd_final_window``
     - an OSD result is taken in the final window of an attempt that had middle windows
     - 332
   * - ``c_abort_in_load``
     - expiry while candidate groups are issued and built
     - 2
   * - ``c_abort_in_elimination``
     - expiry during the elimination steps
     - 8
   * - ``c_abort_after_elimination``
     - expiry after the elimination result, in the sweep, the patch or the result hold
     - 40

The tie covers are in the select checker (imb_osd_select_sva), the window covers in the decoder core checker
(imb_core_sva) and the others in the post-processor checker (imb_osd_sva). The OSD tests never reach ``c_winner_not_x0``, because all their keys are 0 and every solution
costs 0, so x0 wins each tie. It is reached by the OSD model replays (``replay_osd_dependent``,
``replay_osd_order`` and others) and by the random regression.

The cover of a check-node clear with layers in flight was replaced by an assertion that no clear meets a layer in
flight, because the core starts a job only with an empty pipeline (the ``core_idle`` proof).

All 106 cover properties of the checkers were hit in the run of the erasure-aware priors (``make coverage``, the
first table above), 20 of them new with the feature. They are listed below with their hits in the merged data and the
runs that reach them. The four unnamed ones are given by their event and checker.

.. list-table:: Cover properties of the erasure-aware priors
   :header-rows: 1

   * - Cover property
     - Event
     - Hits
     - Reached by
   * - ``c_erased_middle_window``
     - a middle window ends with an erased column counted
     - 994
     - random seeds 1 to 8, ``erasure_sliding_latency``, ``replay_erasure_sliding``, ``replay_erasure_small``
   * - ``c_erased_final_window``
     - the final window of an attempt with middle windows is decoded with an erased column counted
     - 320
     - the same runs as ``c_erased_middle_window``
   * - ``c_erased_zero_syndrome``
     - initialization ends on a zero-syndrome window that has an erased column
     - 116
     - ``erasure_first_cycle``, ``erasure_limit``, random seeds and others
   * - ``c_erased_zero_syndrome_run``
     - such a window is decided as decoded after iteration 1
     - 56
     - ``erasure_first_cycle``, ``erasure_limit``, ``erasure_code_switch``, ``replay_erasure_geometry`` and others
   * - ``c_limit_reject``
     - a decoded result is rejected by the limit
     - 307
     - random seeds 1 to 8, ``erasure_limit``, ``replay_erasure_limit``, ``replay_erasure_off``
   * - ``c_limit_reject_of_accept``
     - a result that the other rules accept is rejected by the limit
     - 33
     - ``erasure_limit``, ``replay_erasure_limit``, ``replay_erasure_off``, random seeds 2, 3 and 8
   * - ``c_erased_accept``
     - an accepted decision beat has the erased bit
     - 202
     - ``replay_erasure_bins``, ``replay_erasure_codes`` and others
   * - full flag window (imb_ingest_sva)
     - a window of ROUNDS x FB = FW_MAX flag words closes without a frame error
     - 284
     - ``erasure_latency``, ``erasure_sliding_latency``, ``replay_erasure_geometry``, ``replay_erasure_sliding``,
       ``replay_erasure_small``, six random seeds
   * - carried flag word (imb_ingest_sva)
     - a non-zero flag word is copied into the next window of an attempt
     - 7,228
     - random seeds 1 to 8, ``replay_erasure_sliding``, ``replay_erasure_small``
   * - ``c_erasure_accepted``
     - a commit with FB above 0 is accepted
     - 121
     - ``erasure_first_cycle`` and others
   * - ``c_erasure_refused_alone``
     - a commit is refused by rule 10 alone
     - 10
     - ``erasure_off``, ``replay_erasure_framing``, ``replay_erasure_off``, random seeds 1, 4, 5 and 7
   * - ``c_erasure_off_accepted``
     - a commit with FB 0 is accepted although an enabled source names a word out of range
     - 27
     - ``erasure_off``, ``erasure_code_switch``, random seeds
   * - ``c_erasure_written``
     - CFG_ERASURE is written with every byte strobe
     - 169
     - ``erasure_first_cycle`` and others
   * - ``c_erasure_source_written``
     - the source entry of block-column NB_MAX - 1 is written in its two low bytes
     - 141
     - ``erasure_first_cycle`` and others
   * - ``c_erasure_source_ignored``
     - a source entry at or above NB_MAX is written and ignored
     - 2
     - ``erasure_off``, ``replay_erasure_small``
   * - ``c_limit_reject_counted``
     - STAT_LIMIT_REJECTS counts a decision
     - 307
     - as ``c_limit_reject``
   * - ``c_erased_accept_counted``
     - STAT_ERASED_ACCEPTS counts a decision
     - 202
     - as ``c_erased_accept``
   * - ``c_erased_last_bin``
     - the last bin of the erased-count histogram counts a decision
     - 368
     - random seeds 1 to 8, ``erasure_latency``, ``replay_erasure_codes`` and four other replays
   * - histogram read (imb_regfile_sva)
     - a bin of the erased-count histogram is read
     - 1,017
     - ``erasure_first_cycle`` and others
   * - limit-reject read (imb_regfile_sva)
     - STAT_LIMIT_REJECTS is read
     - 66
     - ``erasure_first_cycle`` and others

Sign-off
--------

``make pnr`` (outside CI) takes the layout build (``rtl/imb_layout.f``, Z_MAX = 16 and K_MAX = 16 with every unit and
the full datapath structure) from synthesis to a routed layout on IHP SG13G2 at 64 MHz. The full build, at about
1.72 million cells, is synthesized and timed by ``make synth`` only. In the layout build the LLR table (64 x 128 bits)
maps to two and the support table (64 x 256 bits) to four single-port 64 x 64 SRAM macros, through the RAM wrapper's
own mapping of arrays over 4,096 bits. The target runs these steps in order and fails at the first that fails.

#. Synthesis of the layout build with the constraints of syn/imb_top.sdc.
#. Place and route by the stock OpenROAD-flow-scripts flow from that netlist, with the settings of
   syn/layout/config.mk (slow corner 1.08 V and 125 C, fast corner 1.32 V and -40 C, the macros in two rows at the
   bottom and top edges of the core, a macro power grid on Metal5, a hold margin of 0.2 ns).
#. syn/layout/check_reports.py reads the flow's reports and fails on a missing report, an unparsed line, a net with
   an open or broken wire, a router DRC violation, or a negative setup or hold slack at either corner. It also
   fails if recovery and removal checks were off at the final timing (they are off only up to global placement,
   because the reset net is buffered after it).
#. The equivalence checker proves the routed netlist equal to the RTL of the layout build, with the six macros
   compared at their pins. Only a proof passes. An x of the RTL must be matched by the netlist for every value it
   can take, so no unknown value of the RTL counts as a match.
#. Six top-level replays run in the event-driven simulator on the synthesized and on the routed netlist, with the
   kit's cell and SRAM models, from an unknown state. Two use the hgp16 code (MB = 8, NB = 24, Z = 16).
   ``replay_random_hgp`` has 50 decisions with real decoding and the post-processor disabled. ``replay_osd_layout``
   has 15 decisions at cap 4 with OSD enabled at K 16 (the K_MAX of the layout build) and L 4. Its frames are solved
   by a sweep winner other than x0, solved by x0, failed or converged, and solved frames are accepted or rejected by
   the check mask, the OSD threshold and the cost limit. The OSD counters and both OSD histograms are read back
   twice. ``replay_osd_sliding`` runs sliding-window attempts whose middle windows are solved or failed by OSD,
   with the carry patch, and ``replay_osd_fail`` has OSD failures on unsatisfiable residuals.
   ``replay_erasure_codes`` decodes bb144 and bb90_r2 jobs with flag beats, and ``replay_erasure_bins`` reads back
   the erased-count histogram. None of the six enables DEM columns. The port checker of the testbench fails a test
   if any control output (``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o``, ``pslverr_o``, ``irq_o``,
   ``m_axis_tlast_o``) is x or z in any cycle after reset.

Every step passed in the last run, on the current RTL, against 1.5 ns of setup uncertainty (38 minutes on the shared
8-core machine while synthesis, proofs and simulations ran beside it), and its figures are given in the results table
of the README. The six replays took 42 s on the synthesized and 71 s on the routed netlist in all. Their testbench
reads no checker of the design, because none is bound to a netlist (``IMB_NETLIST``). The layout is timed with the
kit's standard-cell Liberty files (``SLOW_LIB_FILES`` and ``FAST_LIB_FILES`` in syn/layout/config.mk), the same files
that synthesis and the equivalence checker read. KLayout DRC and LVS of the GDS, IR-drop limits and gate-level
simulation with SDF timing were not run. The gate-level replays have no timeout, flush or reset.
Open points are kept in dv/known_issues.txt.
