Design review
=============

The plan of the block was reviewed twice by reviewers who had only the requirements and the plan, and the port change
(the input slice in front of ingest, registered APB read data and the decoder pipeline restructure) was reviewed once
more in the same way. The sliding-window mode was reviewed twice: its plan (rows W1 to W3), and then its plan and
interface specification before the RTL was written (rows S1 to S5). The ordered-statistics post-processor was reviewed twice in
the same way: its plan (rows P1 to P5), and then its plan and interface specification before the RTL was written
(rows Q1 onwards). The erasure-aware priors were reviewed on their plan (rows E1 to E4) and then on their plan and
interface specification before the RTL was written (rows F1 onwards). The detector-error-model columns were reviewed
on their plan (rows D1 to D4) and then on their plan and interface specification before the RTL was written (rows G1
onwards). Each finding below gives the
failing case, its severity, the fix and the test or run that covers it. Test names are those of the top-level
testbench (``make test``) unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A deadline expiring in the cycle a job's token leaves the decoder is sampled after the next job has started,
       which squashes the wrong job or leaves an orphan abort.
     - high
     - Each window drives an expired level into the decoder, which alone ends jobs. Only the job of an expired window
       is squashed, a token completed in the expiry cycle is a normal result, and every window yields one token.
     - ``timeout`` (expiry while queued, while decoding and swept across completion), ``deadline``, one-token
       assertion in the decoder checker
   * - L2
     - A job that loses its last beat upstream makes ingest discard the next good job as well, so the sequencer pairs
       later verdicts with the wrong attempts.
     - high
     - A beat with round index 0 and a new tag always starts a new job, and the broken job is closed at once as a
       frame error.
     - ``framing``, ``replay_framing`` (lost last beat, lost middle beat, tag change, early TLAST, at one and eight
       rounds)
   * - L3
     - Clearing enable in mid-job stops the stream, the job never ends, the old bank never drains and the commit stays
       busy for ever.
     - high
     - Enable acts at job boundaries, control registers are unbanked and never locked, and a flush closes a partial
       job as a frame error.
     - ``flush``, ``disable_commit``, ``commit_stall``
   * - L4
     - A long decision-stream stall turns queued jobs into timeout rejects.
     - medium
     - Deadline counters hold while the output FIFO is full, and the latency target is stated without output
       backpressure.
     - ``backpressure``
   * - L5
     - Commit busy ends before the table re-sync copy, so a shadow write is overwritten by the copy or a second commit
       activates a half-copied bank.
     - medium
     - Busy and the commit-done interrupt cover the drain and the whole copy, whose bound is specified.
     - ``resync``, code store checker
   * - B1
     - A deep pipeline turns layered decoding into flooding and loses about a third of the converged frames.
     - high
     - D = 4, the smallest depth that fits the clock.
     - ``make compare`` (converged frames and mean iterations at D = 4 and D = 1)
   * - B2
     - Jobs whose last beats arrive closer than the decoder's busy time cannot all meet 448 cycles.
     - high
     - The interface specification states the arrival rule and what happens to early arrivals (queued in order,
       counted when they time out), and the admission rule holds the last beat of a job that could not meet its
       deadline.
     - ``latency``, ``deadline``
   * - B3
     - The area and flop estimates were half the real size.
     - medium
     - The architecture states the full figures. The area budget comes from synthesis of the full-size design.
     - ``make synth``: 1,086,651 cells, 13.79 mm2 (architecture manual, area budget)
   * - B4
     - Clipping the magnitude to 31 before normalizing wastes a quarter of the message range and fails the
       floating-point comparison at realistic prior scales.
     - medium
     - The search runs on 7-bit magnitudes, then normalizes, then saturates to 31. The prior scale of the test codes
       is fixed and swept.
     - ``make compare``, check-node unit testbench (normalization for every factor)
   * - O1
     - With D = 8 every layer of an 8-layer code reads only the previous iteration, so the least-overlap pick has no
       effect and mean iterations rise from 5.4 to 13.9.
     - high
     - As B1.
     - ``make compare``
   * - O2
     - A zero-syndrome job decided from its priors reports the prior magnitude as confidence, so a threshold taken
       from
       the histogram rejects the cleanest jobs.
     - high
     - An iteration-zero decision reports confidence 127 and no correction.
     - ``replay_zero_syndrome`` (threshold above every prior, accepted, counted in bin 15)
   * - O3
     - The first speculative write-back can land before the verdict on the previous iteration, so the final
       posteriors hold part of a squashed iteration.
     - medium
     - The verdict is registered in the cycle of the last write-back of the iteration and gates every later
       write-back.
     - ``replay_converge_1_to_6``, squash assertion in the decoder checker
   * - O4
     - Flop count, as B3.
     - medium
     - As B3.
     - as B3
   * - S1
     - After a long output stall, job B starts late and job C, which arrived within the arrival rule, times out behind
       it through the block's own backlog.
     - high
     - Admission rule: the last beat of a job is accepted only when the decoder's remaining work plus the job's own
       bound fits its deadline.
     - ``backpressure`` (job C after the stall decoded, not timed out), ``deadline``
   * - S2
     - A hard decision that becomes correct in the last iteration is reported as unconverged, and with a cap of 1 no
       job with a nonzero syndrome can converge.
     - high
     - After an unconverged capped iteration the decoder runs a check-only sweep with write-backs suppressed and
       takes the converged flag from it.
     - ``replay_cap_sweep`` (converged at caps 1 and 2 only through the sweep)
   * - S3
     - A beat that closes a broken job and starts the next is accepted while both windows are taken, so its data is
       lost.
     - high
     - The broken job is closed without taking the beat, and the beat is accepted only when a window is free.
     - ``late_arrival``
   * - R1
     - Full size, cap 32, DEADLINE 432, no output backpressure. Job A's last beat is taken in cycle 1 and job B
       follows at once into the free window, so B's last beat is accepted at the port in cycle 8. With R + J near 670
       the admission rule holds that beat at the head of the input slice until about cycle 250, and B is decided
       near cycle 590, about 580 cycles after its last beat. The interface specification still says that DEADLINE 432
       keeps every decision within 448 cycles when no output backpressure occurs, and the architecture still says
       the bound holds for jobs that arrive after a decision-stream stall, where the same hold occurs.
     - medium
     - The specification now defines the arrival rule (last beats at least 512 cycles apart) and limits the
       448-cycle promise of the DEADLINE reset value to it, as the latency target does. A job that arrives sooner
       waits at the slice head or in its window and its latency is that wait plus its own decision time. Holding
       TREADY against the admission rule a cycle ahead was not done, because the decision leaves at the same cycle
       either way and only the point at which the wait is counted moves.
     - ``latency`` (arrival rule), ``deadline`` (bursts, measured from the close of each job)
   * - R2
     - bb144 geometry, one round, so every beat has round index 0. After a long decision-stream stall the last beat
       of job 7 waits at the slice head on the admission rule and ``STATUS.job_open`` stays set, so software flushes.
       Job 7 is closed as a frame error, then the held beat is taken from idle and starts a second job with tag 7,
       which the next job's first beat closes by rule a. One job yields two decisions and sets ``tag_gap``. With
       BPR of 2 or more the same happens to any round-0 beat of the flushed job at the head.
     - high
     - A flush leaves ingest in discard with the flushed job as the last job started. Held beats of that job are
       dropped up to its TLAST, and a round-0 beat with a new tag still starts its job.
     - ``port_flush`` (a held last beat of the flushed job at one and at two rounds, then a good job)
   * - R3
     - Full size, decision stream stalled, both windows taken. Beats 0 and 1 of job 20 are accepted into the slice
       and TREADY falls. Software then commits a code with the same geometry and new slots. When a window frees,
       beat 0 is taken and binds job 20 to the new bank, so a job whose transfer began before the commit is decoded
       silently with the new code. No port or register shows that the beat was still unbound. With MB 2 the whole
       job is accepted before the commit.
     - medium
     - None. A job binds when ingest takes its first beat, as the specification states, and it is framed, decoded
       and decided with exactly one bank. Software and the aggregator cannot order a commit against a beat to the
       cycle in either case, so moving the binding point to the port would change no guarantee that a user can use.
     - ``replay_code_switch``; the store-hold proof and assertion
   * - R4
     - CMD.commit is written (setup T0, access T1) and a write to CFG_SLOT_0_7 follows back to back (setup T2,
       access T3). The commit acts in T2, and the specification itself relies on a command's effect being visible
       only to data registered in the access phase. The write has no wait state and ``pslverr_o`` is a flop, so its
       response is fixed at the end of T2, when ``STATUS.busy`` still reads 0. The write completes without an error
       and changes the shadow during the check, so the bank that becomes active can hold a slot that was never
       checked. A second CMD.commit in the same place is not refused either.
     - medium
     - None in the design. The register file counts the commit pulse as busy from the setup phase of the next
       access and refuses the write there without a wait state. The Registers section now states this.
     - register file assertion on refused writes, ``apb_errors`` (a configuration write, a table write and a second
       commit right behind a commit)
   * - W1
     - BPR 1, W = C = 2, one measurement error on lane i in round 1. Window 0 commits it, the carry is empty because
       no
       block-row is retained, and window 1 sees the round-2 detector with no column that can absorb it, so a clean
       attempt is rejected or converges on a wrong pair.
     - high
     - With the sliding enable set the commit check asks for W >= 2, 1 <= C < W, and every block-column with a slot
       in a block-row below C x BPR in the commit mask (COMMIT_ERROR bit 8).
     - ``replay_sliding_commit`` (each illegal setting refused, exact error bits), ``replay_sliding_w1`` (measurement
       error in the last committed round of every middle window, corrected bit-exactly)
   * - W2
     - The window time is about 2 NB + 8 cap + 29 cycles. With BPR 2 (W 4, C at most 3) the window period is 192
       cycles, so a cap above 14 cannot keep up, an aggregator sending at the round rate stalls and the decision
       comes about 570 cycles after the last beat.
     - high
     - The specification gives the window time T(b) = J(b) + MB + D, the arrival rule of the mode, the largest cap for
       each C at full size and the 448-cycle bound under that rule. A window that completes while the decoder is
       still on the window before it sets a sticky overrun bit with a counter and an interrupt, and nothing is
       dropped.
     - ``sliding_latency``, ``sliding_period`` (full size, BPR 1, W 8, C 6, cap 32), ``sliding_overrun``
   * - W3
     - W 8, C 4, 16 rounds, tag 5. A reset between rounds 7 and 8, then round 8 arrives with index 0 and tag 5 and
       starts an attempt whose round-0 detectors are round 8's raw bits, so half an attempt is decided.
     - high
     - Index 0 marks an attempt's first round only, and round n >= 1 carries ((n - 1) mod 7) + 1, which is n for the
       rounds of a job.
     - ``sliding_flush``, ``sliding_reset`` (at round 8, which carries index 1), ``replay_sliding_wrap``
   * - S1
     - W 8, C 6, DEADLINE 8. The decoder releases window 0's buffer X with its last carry write while its confidence
       pass still runs. A job of the next tag takes X and is closed at once as a frame error, X expires, and the
       decoder ends window 0 with a timeout token, so the attempt gets two decisions and X is released twice.
     - high
     - A middle window's buffer is released only when the window is finished (carry written and result folded), and
       the decoder ignores the expired level of a middle window.
     - ``sliding_expiry`` (the buffer-reuse case at deadlines 0 to 12), decoder checker (no token for a middle
       window)
   * - S2
     - A middle window with a zero syndrome and non-negative priors is decided at iteration zero and has no confidence
       pass, so a fold that waits for its confidence result never happens and the decoder hangs. Running the pass
       instead reports the least prior instead of 127 and rejects a clean attempt.
     - high
     - An iteration-zero middle window runs its carry sweep over the priors and folds correction 0, confidence 127,
       converged 1 and iteration count 0 when the carry is written.
     - ``replay_sliding_zero``
   * - S3
     - At full size T(b) = 96 + 8 cap, so with C = 1 and one round every 64 cycles no cap meets the arrival rule,
       although the commit check accepts the setting.
     - low
     - The specification lists the largest cap for each C and says that C = 1 always overruns at that round rate.
     - ``sliding_overrun``
   * - S4
     - Two sentences changed for window mode as well: commit rules 3 and 4 now look at block-rows below MB only, and a
       decision counts in the statistics one cycle after it leaves on m_axis.
     - low
     - Rules 3 and 4 already looked at block-rows below MB only in release 1.0, which the new vectors now test both
       ways. The statistics lag is a deliberate change that registers the decision event for timing, and the
       specification states it.
     - ``replay_commit_rows``, ``stats_lag``, ``timing_covers``
   * - S5
     - The new registers answer where release 1.0 answered PSLVERR, and the ID register did not change, so software
       cannot tell which version it drives.
     - low
     - The ID register reads 0x494D4202.
     - ``replay_regs``, ``apb_errors``
   * - P1
     - Full size, cap 32, K 64, L 4, reset DEADLINE 432. The cap verdict comes at about cycle 290, the first selection
       walk cannot hide under the check-only sweep, the second walk ends at 344, the elimination at about 423 and the
       sweep at 436, so the deadline expires in the sweep and every OSD frame is a timeout reject.
     - high
     - The first walk taps the confidence pass, loading takes 8 candidates a cycle, the elimination one cycle a
       candidate and the sweep's solutions are evaluated side by side. K_MAX is 32 (see P5) and the specification publishes
       O(b) = 16 + NB + K + 2 ceil(K / 8) with the largest K per cap. Settings past the deadline time out as
       specified.
     - ``osd_latency`` (full size, cap 32, K 32, L 4, every frame through OSD), ``osd_deadline_setting``
   * - P2
     - Full size, BPR 1, W 8, cap 32, K 64: the window time is 352 plus about 105 cycles, more than C = 7 rounds, and
       C = 8 is refused because C < W, so every middle window overruns.
     - high
     - With the cuts of P1, K = 32 gives T(b) + O(b) = 432 cycles, within C = 7 rounds. The specification gives the
       largest K for each C at cap 32.
     - ``osd_sliding_latency`` (full size, BPR 1, W 8, C 7, cap 32, K 32, L 4, OSD in every window)
   * - P3
     - The carry of a middle window is written right after the check-only sweep. When OSD then finds x = {c} and
       column c alone set carried row 0, lane 3, the patched row is zero but the zero-syndrome flag of the next window
       stays clear, so the design decodes a window that the model decides at iteration zero.
     - medium
     - The carry sweep of a middle window on which OSD runs starts after OSD and writes each carried row once with the
       patch merged.
     - ``replay_osd_sliding`` (a middle window whose patched carried rows are all zero)
   * - P4
     - The histogram bins only converged decisions whose checks pass, and OSD frames report converged 0, so the OSD
       threshold and cost limit cannot be tuned from any measurement.
     - medium
     - Two 16-bin histograms of OSD-solved decisions whose checks pass, by confidence and by cost, with three
       counters, under the existing snapshot and clear.
     - ``replay_osd_hist``
   * - P5
     - A plain 512 x 65 elimination matrix, a 64-slot placement network, a 128-bin histogram walk and the gathers come
       to about 400,000 cells, 37% more than the block.
     - medium
     - The unit is synthesized at full size as soon as it exists and reworked if it passes a quarter of the block's
       cells. At K_MAX 48 it came to 355,643 cells, a third of the block, with the elimination at about 39%, so
       K_MAX is 32 at full size, which still covers the target setting K = 32. The elimination is kept in column form over all 512 checks, because the row map of the
       compacted form costs more than the flops it saves (architecture manual).
     - ``make synth SYNTH_TOP=imb_osd`` (cells of the unit), ``make synth``
   * - Q1
     - Reduced build, MB 3, NB 2, cap 2. The confidence pass ends 5 cycles after the cap verdict and the check-only
       sweep 11 cycles after it. Started at the end of the pass, OSD runs on a frame that the sweep may still find
       converged, or on a residual with a block-row missing.
     - medium
     - OSD starts in the first cycle in which both the pass and the sweep have ended, and O(b) counts from there.
       J(b) already charges the sweep and the pass one after the other, so the bound is unchanged.
     - decoder checker (start only after both), ``osd_latency``, the latency proof with OSD
   * - Q2
     - Two logicals loaded, and the support rows of logicals 2 to 15 hold stale ones, because the tables are not
       reset. A frame solved with a candidate whose stale bit of logical 5 is set reports correction bit 5 and is
       rejected by a check mask that covers it.
     - medium
     - The OSD correction counts loaded logicals only, as the confidence pass does.
     - ``replay_osd_solved`` (hgp16 with 2 logicals loaded after bb144 with 12), ``replay_osd_hist`` (no logical
       loaded)
   * - Q3
     - MB 2 with a stale valid slot in block-row 5, which no commit rule checks. The slot gives a candidate a bit in
       an inactive check, so it becomes a pivot and the sweep picks a different, costlier solution.
     - medium
     - The column builder and the carry patch take slots of block-rows below MB only.
     - ``replay_osd_k`` (a code of MB 2 after one of MB 6, whose slots stay in block-rows 2 to 5)
   * - Q4
     - The OSD histograms at 0x400 to 0x47C fall in the range that the specification gave to the shadow bank, so
       their wait states and their response during a commit were undefined.
     - medium
     - They are unbanked statistics registers with the timing and error responses of the registers below 0x100,
       and the configuration ranges are named.
     - ``replay_osd_regs``, ``osd_first_cycle``
   * - Q5
     - At C = 7 and cap 32 the window time allows K = 44, but the final window then needs J(b) + O(b) = 436 cycles,
       above the reset DEADLINE of 432, and can time out during OSD.
     - medium
     - The sliding table lists the smaller of the two limits, K = 40.
     - specification (largest K tables)
   * - Q6
     - The schedule's last step ended four cycles before O(b), which is stated as exact.
     - low
     - The schedule names the four cycles in which the result is held.
     - the OSD time proof, OSD unit checker
   * - Q7
     - An OSD result loaded in the first expired cycle was called normal, while the general rule takes only a result
       presented in the expiry cycle.
     - low
     - The OSD section uses the general rule.
     - ``osd_expiry``, ``osd_deadline_setting``
   * - E1
     - Limit 2, threshold 64. A job with 3 erased columns converges with confidence 100 and is rejected by the
       limit, but it still enters the confidence histogram, which then overstates acceptance. Two counters show
       nothing of how the count is spread.
     - medium
     - A 16-bin histogram of the erased-column count, a limit-reject counter, and limit rejects kept out of the
       confidence and OSD histograms.
     - ``replay_erasure_limit`` (limit at the median count, counters and histogram after a snapshot against the
       model), ``erasure_limit``
   * - E2
     - BPR 1, ROUNDS 8, FB 3, reset after the detector beat of round 0. The first flag beat has round index 0,
       starts a job with flag bits as detector bits, and is closed as a frame error by the next round. The beats of
       round 0 already behave this way at BPR > 1.
     - low
     - No framing change. The specification states the case.
     - ``erasure_reset_flush``
   * - E3
     - Active bank FB 3 with enabled sources. Software writes FB = 0 and commits, every enabled source fails its
       index check, the commit is refused, and an aggregator that has stopped sending flags frames every job as an
       error.
     - low
     - Sources are checked only with FB > 0 and ignored with FB = 0.
     - ``erasure_off``, ``replay_erasure_off``
   * - E4
     - A merge stage that lengthens initialization moves the admission gate, so a job that finished in its expiry
       cycle now times out and passing expiry tests change outcome.
     - low
     - The flag word is selected in the LLR request cycle and merged when the RAM data returns. Initialization and
       J(b) keep their length.
     - ``erasure_latency_match``, and the expiry tests (``timeout``, ``deadline``, ``osd_expiry``, ``sliding_expiry``)
       unchanged
   * - F1
     - Sliding mode with FB 3, W 8, C 4, BPR 1, an attempt of 12 rounds (48 beats). A window still ends on the beat
       that carries block-row MB - 1, which is beat 28, the detector beat of round 7. Window 0 is handed to the
       decoder before flag beats 29 to 31 arrive, they are framed as the start of window 1, and the TLAST on beat 47
       ends no window, so rule d closes every such attempt as a frame error. The window time, the arrival rule and
       the overrun rule count from the same beat.
     - high
     - With FB > 0 the beat that ends a window is the last flag beat of the window's last round. The sliding rules
       (middle, good, rule d, buffer binding, T(b), arrival and overrun) are stated for that beat, and a later window
       receives C (BPR + FB) beats.
     - ``replay_erasure_sliding``, ``erasure_sliding_latency``
   * - F2
     - W 8, C 1, BPR 1, FB 3. The beat that ends window 0 is taken in cycle t and starts the copy of 21 words into the
       other buffer at one word a cycle. The next beat has round index 0 and a new tag, so rule a closes the attempt
       and the new job takes the freed buffer. Its flag beats write words 0 to 2 in cycles t + 3 to t + 5 while the
       copy of the dead attempt is still writing words 0 to 20, so the new job decodes with flags of the old one.
       The same happens after a flush or a rule b or d error.
     - high
     - Closing an attempt (rules a, b, d, flush, reset) stops its copy, so no copy runs into a buffer that a new job
       takes. The ingest checker asserts that a copy runs only while an attempt is open and that the copy and a flag
       beat never write the same word.
     - ``replay_erasure_more_close`` (rule a, a flush and rule b right after the beat that ends window 0), ingest
       checker
   * - F3
     - W 8, C 1, BPR 1, FB 3, NB 3. The copy out of window j reads 21 words of its buffer at one word a cycle, but
       the buffer is freed when the decoder finishes window j. For a window decided at iteration zero that is the
       hand-off, an initialization of NB + 2 cycles and a carry sweep of 7 block-rows, about 20 cycles. The beat
       that ends window j + 1 is then taken, its new flag beats overwrite words 21 to 23 before they are copied, and
       a second copy starts while the first runs. The copy no longer runs inside the carry sweep, so the plan's
       argument that the source is held until release does not apply.
     - medium
     - The source buffer cannot be written while the copy reads it: the beat that hands the next window over waits
       for the copy, a new job needs ingest idle, and a frame-error close stops the copy. The ingest checker asserts
       that no flag beat writes the copy's source buffer. A test decodes middle windows at iteration zero at the
       smallest NB with the largest (W - C) FB.
     - ``replay_erasure_more_copy`` (NB 2 and 3, middle windows decided at iteration zero back to back), ingest
       checker
   * - F4
     - W 2, C 1, BPR 1, FB 1. The only retained flag word of a middle window is word 1, which the beat that ends
       the window writes. A copy that starts in the cycle that beat is taken reads word 1 before the write lands and
       gives window j + 1 the flags of an earlier window, at every window of every such attempt.
     - medium
     - The copy starts in the cycle after the ending beat is taken, when that beat's word is in place. The smallest
       setting (W 2, C 1, FB 1) is replayed.
     - ``replay_erasure_more_w2``
   * - F5
     - bb144 with its measurement columns has 216 columns. With erasure probability 0.05 the mean count is 10.8 and
       about one decision in eight falls in bin 15, so no limit from 15 up can be judged. The histogram also counts
       decisions that fail convergence or the threshold, so with limit 65,535 the sum of bins above a new limit
       overstates what that limit would reject.
     - medium
     - Bin k counts the decisions with min(count / 2^s, 15) = k, for a 3-bit shift s in bits 7:5 of
       ``CFG_ERASURE`` (reset 0). The histogram keeps the decisions of row E1 (decoded, masked checks zero), so it
       also shows the count of decisions that the threshold rejects, and the bins above a limit bound what that limit
       would reject from above.
     - ``replay_erasure_bins`` (bin shifts 1 and 3)
   * - F6
     - BPR 8, ROUNDS 1, FB 24, reset DEADLINE 432. The aggregator sends the 24 flag beats after the last detector
       beat, and a timeout decision comes up to 448 cycles after TLAST, 472 cycles after the last syndrome beat. At
       BPR 1, FB 3 it is 451. The requirement asks for 448 from the last syndrome beat, regardless of convergence.
       The earlier review only checked a converged job.
     - medium
     - The specification counts decision latency and the 448 cycles from the TLAST beat, a flag beat when FB > 0, as
       the plan does, and states it. DEADLINE and J(b) are unchanged.
     - specification (Framing with flag beats), ``erasure_latency``
   * - F7
     - With FB = 0, the register tests of the top-level testbench and of the model still change. They expect ID
       0x494D4203 and probe 0x098, 0x0FC, 0x124, 0x180 and 0x1FC as unmapped, and the first four are now mapped. For
       0x1FC the specification is unclear, because the source row gives no range of c. Read with the sentence that
       sources at or above NB_MAX read 0, 0x1E0 to 0x1FC (c 24 to 31) answer without an error, while the LLR and
       support rows of those block-columns are unmapped.
     - medium
     - The source row covers c from 0 to 23, 0x1E0 to 0x1FC stay unmapped, and sources at or above NB_MAX read 0
       and ignore writes. The probe lists move to addresses that stay unmapped (0x0A4, 0x0BC, 0x128) and the ID
       follows the package. The verification plan lists these tests as changed by the specification.
     - ``apb_errors``, ``replay_regs``, ``replay_osd_regs``, ``erasure_first_cycle``
   * - F8
     - bb144 has Z 12. The aggregator leaves bits 12 to 63 of a flag word set, which the specification ignores. A
       64-lane population count of the source word adds 52 per block-column, sets the erased bit on a job with no
       erased column and makes limit 0 reject it.
     - medium
     - The count, the prior merge and the iteration-zero gate use the source word ANDed with the lane mask of Z and
       block-columns below NB only. A replay sets every bit above Z in every flag word.
     - ``replay_erasure_more_high_bits`` (every bit at and above Z set, limit 0), random-geometry regression
   * - F9
     - W 2, C 1, BPR 1, NB 4, commit mask 0b0011, a zero syndrome and one flag in block-column 2. Window 0 counts
       0 erased columns, because block-column 2 is not committed. A gate on the count would decide it at iteration
       zero, while the specification blocks iteration zero for any erased column of the window.
     - low
     - The iteration-zero gate takes the OR of the erased lanes over all active block-columns, separate from the
       committed count.
     - ``replay_erasure_more_copy`` (erased columns only outside the commit mask), core checker
   * - F10
     - Rule 10 compares 24 source indices with ROUNDS x FB. The commit check is specified at MB_MAX + 3 cycles (11 at
       full size, 6 in the reduced build), so a check of one source a cycle does not fit.
     - low
     - The sources are checked side by side in one stage after the product ROUNDS x FB is registered, inside the
       existing check time.
     - ``replay_commit_errors`` (commit timing unchanged), ``erasure_off``, code store checker
   * - F11
     - The specification says that OSD ranks an erased column first, but the OSD key is the final posterior
       magnitude. At cap 32 an erased column at prior 0 beside six satisfied checks reaches 127 and is ranked last.
     - low
     - The claim is removed. OSD keeps its key, and the model and the specification agree that the prior enters
       only through the posteriors.
     - specification
   * - F12
     - Reduced build, FB written as 8. The field is 3 bits wide there, so FB reads back 0, the commit passes and
       the feature is off while the aggregator sends flag beats. The specification does not give the widths of FB
       and the flag word index per build.
     - low
     - The parameter table gives FB and the index widths of each build (5, 5 and 3 bits for both).
     - specification (Parameters), ``replay_erasure_small``
   * - F13
     - The test given for E4 asks that an erased job's latency equals the same job's without flags. BPR 8, ROUNDS 1,
       FB 1, a zero syndrome and one erased column. Without flags the job is decided at iteration zero after its
       initialization, with the flag it runs iteration 1, the drain and a confidence pass of NB + 3 cycles, so it
       leaves about 40 cycles later. Erased columns also change iteration counts of nonzero syndromes.
     - low
     - The test compares a job with FB > 0 and every flag bit zero against the same job at FB = 0, and an erased job
       that runs to its cap with and without its flags (equal latency from TLAST in both pairs). Erased jobs are
       checked against J(b) and replayed against the model's iteration count.
     - ``erasure_latency_match`` (OSD off and on)
   * - F14
     - Sliding mode, BPR 1, FB 3, reset after the detector beat of round 0. Flag beats 1 to 3 carry round index 0
       and start a job, which ends as one frame-error decision. The reset row of the sliding error table and the
       round index section still say that every later beat of the attempt is dropped and none can start an
       attempt.
     - low
     - Both places name the beats of round 0 as the exception and point to the framing with flag beats.
     - specification, ``erasure_reset_flush``
   * - D1
     - Z 4, NX 2, block-row 0 permutation slot 0 with the identity setting and mask 0010 (check (0,1) to DEM column
       1), block-row 1 with mask 0001, DEM column 1 in error. A carry or convergence parity that uses the slot's valid
       bit alone XORs DEM column 1 into check (1,1), which it does not touch, so the next window sees a false defect or
       the job never converges.
     - high
     - The lane mask is a per-lane activity that gates the check processors, the convergence parity, the check-only
       sweep, its residual and the carry alike.
     - ``replay_dem_masked_lane`` (window and sliding mode)
   * - D2
     - Reduced build, Z 3, NX 4, DEM column 3 connected to check (0,2) and in the support of logical 0. A confidence
       pass that treats the DEM word like a block-column drops lane 3 and reports another correction than the model.
     - medium
     - The active DEM lanes are j < NX in every stage, independent of Z.
     - ``replay_dem_lanes_above_z`` (a DEM column at a lane at or above Z in a support, erased and an OSD candidate)
   * - D3
     - 64 DEM columns of about 4 edges on the 72 checks of bb144 need 3.6 DEM edges a check against the limit of two,
       so the test variants could not be loaded.
     - medium
     - The variants are drawn by rejection under the two-edge limit and within the free slot positions of each row,
       with the count per code fixed before the first run.
     - ``make compare`` (DEM run), the router test of ``make header`` on both variants
   * - D4
     - A bank keeps block-row 2 permutation slot 0 enabled and software sets MB 2. A commit refused for a row outside
       the code, or a column view that keeps the edge at (2,1), makes a DEM column a pivot in the block and not in the
       model.
     - medium
     - The DEM rules and the column view cover block-rows below MB only.
     - ``replay_dem_stale_rows`` (that bank committed, then an OSD replay with the DEM column as a dependent candidate)
   * - G1
     - After reset software writes the DEM words of the LLR and support tables with NX 0 and commits, then writes only
       NX 8 into the shadow and commits. A copy that skips the DEM words at NX 0 leaves the new active bank with
       unwritten DEM priors and supports.
     - high
     - Once a DEM word has been written over APB since reset, every copy includes the DEM words of both tables. Until
       then the copy keeps its length, so software that never uses the feature sees no timing change.
     - ``replay_dem_table_copy``, ``dem_registers``
   * - G2
     - A bank with CFG_SLOT_0_10 valid (block-column 20) enables permutation slot 0 of row 0 with NB 16 and commits,
       then writes NX 0 and commits. If an enabled position turned back into a circulant slot at NX 0, the commit
       would fail rule 2, or with NB 24 the code would silently gain a stale circulant.
     - medium
     - An enabled position is never a circulant slot. With NX 0 it is empty, and rules 2 to 5 and 8 ignore it.
     - ``replay_dem_off`` (NX 0 written alone with the enables and a stale circulant left set)
   * - G3
     - The first walk of the post-processor's selection runs inside the confidence pass, so only the second walk
       grows with the DEM word. A bound of 18 + NB + K + 2 ceil(K / 8) places a cycle that the schedule does not have,
       and an expiry one cycle before it is a normal result in the block and a timeout in a model built from the
       specification.
     - medium
     - With NX > 0 every formula takes NB + 1 in place of NB, so O(b) = 17 + NB + K + 2 ceil(K / 8) and J_OSD(b) =
       423 at full size.
     - ``dem_latency`` (J(b) and O(b) measured against the formulas), ``dem_osd_expiry``
   * - G4
     - Sliding mode with NX > 0, BPR 1, W 8, C 4, cap 20: T(b) = 258 exceeds 256 cycles, so every window overruns by
       2 cycles although the table of largest caps allows cap 20.
     - medium
     - The specification gives the largest caps with NX > 0 (3, 11, 19 and 27 for C = 2 to 5).
     - ``dem_sliding_cap`` (cap 19 without overrun at one round every 64 cycles; T(b) is a bound, so cap 20 is not
       required to overrun and the test accepts either)
   * - G5
     - The table space had no stated extents: the gaps between the tables and the lanes at and above Z_MAX of a table
       word could be unmapped in the block and read 0 in a model.
     - medium
     - The mapped words of both tables, DEM words included, are stated per build, and every other address from 0x1000
       to 0x3FFF is unmapped.
     - ``dem_registers``, ``replay_dem_registers``, ``replay_dem_registers_small``
   * - G6
     - The memory table of the architecture manual left out the DEM posterior word, the settings and masks and the
       column views.
     - low
     - The rows are added.
     - specification
