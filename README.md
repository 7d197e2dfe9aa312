# Imandra-BPD

Imandra-BPD is a bounded-latency syndrome decoder and magic-state acceptance controller for one distillation factory.
It runs layered normalized min-sum belief propagation on run-time loaded quasi-cyclic codes of up to 512 checks and
1,536 columns for up to 32 iterations, and for every distillation attempt it issues an accept or reject decision with
a logical Pauli-frame correction, a convergence flag, an iteration count and a confidence metric. An attempt is
decoded as one syndrome window or, in sliding-window mode, as a chain of overlapping windows with one decision. A
frame that reaches the iteration cap unconverged can be solved by an ordered-statistics post-processor.

```
 s_axis --> input slice --> ingest --> window 0/1 -----+            +--> decision --> out FIFO --> m_axis
                              |  framing, tag and      |            |       ^
                              |  round checks, XOR     v            |       |
                              |                 decoder core -------+   statistics
  APB --> register file <--> code store (2 banks)      |
                              geometry, slots,         |
                              permutation slots,       |
                              LLR and support tables   |
                                                       v
               layer scheduler --> posteriors --> 12 forward shifters --> 64 check processors
                                   DEM word       2 forward networks       + check state
                                      ^                                    |
                                      +---------- 12 inverse shifters <----+
                                      |           2 inverse networks
                                      +--> convergence, confidence pass
```

## Features

- Quasi-cyclic codes of 1 to 8 block-rows, 1 to 24 block-columns and lifting size 2 to 64, up to 12 circulants per
  block-row and 6 per block-column, loaded over APB into one of two configuration banks and switched between jobs
  without disturbing a job in flight.
- 64-bit AXI4-Stream syndrome input with tag and round checks, detector formation by XOR of consecutive rounds, two
  window buffers so that ingest overlaps decoding, and frame-error recovery that never loses the next good job.
- Layered min-sum with a four-stage pipeline (one layer per cycle, 12 slots in parallel), 8-bit saturating posteriors,
  6-bit messages with a programmable normalization factor and a per-column prior table.
- Exact convergence detection, iteration-zero decisions for clean windows, a check-only sweep after the iteration
  cap, and a confidence pass over up to 16 logical supports.
- Accept rule on the corrected distillation outcomes, convergence and a confidence threshold, in-order decisions
  with a per-window deadline, and an admission rule that keeps the latency bound after output backpressure.
- Sliding-window mode, per configuration bank: an attempt of W + k C rounds is decoded as k + 1 windows of the loaded
  code of W rounds that step by C rounds. The decoder carries the committed part of each middle window's correction
  into the retained detector rows of the next window while its new rounds arrive, and one decision combines the
  windows (correction XOR, least confidence, converged AND, largest iteration count). Commit checks for W, C and the
  commit column mask, a round-index rule that never repeats index 0 within an attempt, and an overrun flag, counter
  and interrupt for windows that arrive faster than the decoder.
- Ordered-statistics post-processor, per configuration bank: a frame (a job or any window of a sliding attempt)
  that reaches the iteration cap unconverged is given an order-0 GF(2) solve of its residual syndrome on its K least
  reliable columns (K up to 32 at full size) with a combination sweep of order up to 4, in a fixed time
  O(b) = 16 + NB + K + 2 ceil(K / 8) cycles. A solved frame reports an OSD bit and is accepted under its own
  accept enable, confidence threshold and cost limit. A solved middle window patches its carry.
- Erasure-aware priors from leakage flags, per configuration bank: each round of a job may carry up to FB flag beats
  after its detector beats, and every column whose block-column source names a set flag bit takes a programmable
  erasure prior in place of its table prior for that job. A window with an erased column is never decided at
  iteration zero, the erased columns of an attempt are counted, and a programmable limit on that count rejects the
  attempt. The decision beat carries an erased bit, and three counters and a 16-bin histogram of the count make the
  limit tunable. Initialization keeps its length, so every cycle count is the same with the feature on or off.
- Detector-error-model columns, per configuration bank: up to 64 columns (NX) after the circulant block-columns for
  error mechanisms that do not follow the quasi-cyclic structure. A DEM column has up to 6 checks, which it reaches
  through the two permutation slots in the last two slot positions of each block-row. A permutation slot connects a
  lane mask of checks to DEM columns through the setting of a Benes network, and a C routine (sw/imb_dem_route.h)
  computes settings and masks from a list of edges. The DEM columns have priors and logical supports of their own,
  a commit mask and an erasure source, and take part in convergence, the confidence pass, the post-processor, the
  sliding-window mode and the erasure-aware priors. With NX > 0 every time bound takes NB + 1 in place of NB.
- Statistics counters, window, overrun, OSD and erasure counters, a 16-bin confidence histogram, two 16-bin OSD
  histograms (confidence and cost) and a 16-bin erased-count histogram with atomic snapshot, interrupts, and a C
  register header (sw/imb_regs.h).

The interface is specified in the interface specification and the microarchitecture in the architecture manual,
both in doc/.

## Release 1.0

This release contains the complete block as specified: every unit of the feature list above at full size (Z up to
64, 8 block-rows, 24 block-columns, 12 slots), registered ports (every output comes from flops, and the syndrome
input passes a two-entry input slice), the reference model and test codes, the top-level and unit testbenches with
their bound checkers, a random-geometry regression at full size, the proofs of dv/formal, the planted-fault table,
full-size synthesis with its timing report, and the layout of the layout build (lifting size up to 16) on IHP SG13G2
with its equivalence proof and gate-level replays. The known-issues list (dv/known_issues.txt) holds no known data
corruption, hang or unbuilt feature. What it holds are test gaps, figures measured on loaded machines, the one
register-to-register path of the full build that stays 0.04 ns short of the 1.5 ns aim, and steps that were not run
(layout of the full build, KLayout DRC and LVS, IR drop and SDF-timed gate-level simulation), each with its reason.

## Since release 1.0

The detector-error-model columns are added as specified in the interface specification (Detector-error-model
columns), with their model, tests, proofs and planted faults (rows M97 to M116). With NX = 0 and every permutation enable clear (the reset values) the
block behaves as before, except that the ID register reads 0x494D4205, COMMIT_ERROR has bits 11 to 13 for rules 11
to 13 (never set with NX = 0), and the DEM registers (CFG_DEM, CFG_DEM_SOURCE and CFG_DEM_COMMIT_MASK at 0x12C to
0x138, the permutation slots at 0x800 to 0xBFF) and the DEM words of the LLR and support tables (from 0x1800 and
0x3000) answer where PSLVERR answered before. Once a DEM word has been written over APB since reset, every later
commit also copies the DEM words of both tables, whatever NX holds, so the copy takes 2 NB_MAX + 4 cycles on idle
tables (52 at full size) in place of 2 NB_MAX + 2.

Since the erasure-aware priors landed, the code store is split into modules for its register access, its flop fields,
its banks and commit sequence, and its tables, and the post-processor's column list from builder to elimination is a
packed struct. Both changes were proved equal to the design before them at full size and leave every port and
register as it was. `make coverage` fails on a missed cover property, a planted fault counts as killed only when its
test started and then failed, and the full latency proofs with the post-processor run in `make formal` again at Z 2
and 3.

The erasure-aware priors are added as specified in the interface specification (Erasure-aware priors), with their
model, tests, proofs and planted faults. With FB = 0 (the reset value) the block behaves as before, except that the ID
register reads 0x494D4204, COMMIT_ERROR has rule 10, the decision beat's bit 58 is the erased bit (0 with FB = 0), the
erasure registers (CFG_ERASURE at 0x124, the erasure sources at 0x180 to 0x1DC, the erasure counters at 0x098 to
0x0A0 and the erased-count histogram at 0x0C0 to 0x0FC) answer where PSLVERR answered before, and the erased-count
histogram's bin 0 counts every decoded decision whose masked checks are zero. The flag words of the retained rounds
of a sliding attempt are copied by ingest when the next window's buffer is bound, one word a cycle, not during the
decoder's carry sweep as first planned (architecture manual, Erasure-aware priors).

The ordered-statistics post-processor is added as specified in the interface specification (Ordered-statistics
post-processor), with its model, tests, proofs and planted faults. With its enable clear (the reset value) the block
behaves as before, except that the ID register reads 0x494D4203, COMMIT_ERROR has rule 9, the decision beat's bit 57
is the OSD bit (0 without OSD), and the OSD registers answer where PSLVERR answered before. K_MAX is 32 at full size,
not the 48 of the plan, because at 48 the unit came to a third of the block's cells (Design review, P5).

Since the post-processor landed, CFG_OSD.K resets to the smaller of 32 and K_MAX, so CFG_OSD reads 0x00041000 after
reset in the layout build and 0x00040600 in the reduced build (0x00042000 at full size, as before), and a commit that
sets only the OSD enable is accepted in every build. The register header gives these values per build. COMMIT_ERROR
is specified as cleared when a commit starts, so it reads 0 after a good commit, which is what the design did. The
decoder core is split into three modules, and the post-processor's selection has one more pipeline stage inside the
unchanged OSD time O(b).

The sliding-window mode is added as specified in the interface specification (Sliding-window mode), with its model,
tests, proofs and planted faults. With the sliding enable clear the block behaves as release 1.0, except for the
changes below, which the specification states:

- The ID register read 0x494D4202 with this mode and without the post-processor.
- The statistics register the decision event once, so a decision counts one cycle after it leaves on m_axis.
- Commit rules 3 and 4 are specified for block-rows below MB only, which is what the design already checked.
- The design no longer reads past the end of an array, and the routed-netlist equivalence proof no longer takes an
  unknown value of the RTL as a free match.
- The layout is timed with the kit's standard-cell Liberty files, the same that synthesis reads.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Worst-case decision latency at full size, 32 iterations, jobs every 512 cycles | 448 cycles | 319 cycles | `make test` (test `latency`) |
| Job period with ingest overlapping decode, 8-round jobs | one job every 512 cycles | one job every 512 cycles, no aggregator stall | `make test` (test `throughput`) |
| Iteration length at full size | 12 cycles | 8 cycles | `make test` (test `latency`) |
| Sliding-window mode: worst decision latency from an attempt's last beat, full size, BPR 1, W 8, C 6, 32 iterations, one round every 64 cycles, non-converging attempts | 448 cycles | 319 cycles | `make test` (test `sliding_latency`) |
| Sliding-window mode: window period at that setting | one window every C rounds, no aggregator stall | one window every 384 cycles (C = 6), no aggregator stall, none of the window-ending beats waits | `make test` (test `sliding_period`) |
| Sliding-window mode: iteration length at full size | 8 cycles, unchanged | 8 cycles | `make test` (test `sliding_latency`) |
| Post-processor: worst decision latency at full size, cap 32, K 32, L 4, every frame through OSD, jobs every 512 cycles | 448 cycles | 399 cycles (J(b) + O(b) = 420) | `make test` (test `osd_latency`) |
| Post-processor: job period at that setting | one job every 512 cycles | one job every 512 cycles, no aggregator stall | `make test` (test `osd_period`) |
| Post-processor in sliding-window mode: worst latency from an attempt's last beat, full size, BPR 1, W 8, C 7, cap 32, K 32, L 4, OSD in every window, one round every 64 cycles | 448 cycles, no overrun | 399 cycles, no overrun | `make test` (test `osd_sliding_latency`) |
| Iteration length at full size with the post-processor enabled | 8 cycles, unchanged | 8 cycles | `make test` (test `osd_iteration`) |
| Erasure-aware priors: worst decision latency from TLAST (a flag beat) at full size, cap 32, K 32, L 4, every job erased and through OSD, jobs every 512 cycles, at BPR 1 with FB 3 and at BPR 8 with FB 24 | 448 cycles | 399 cycles at both settings (J(b) + O(b) = 420) | `make test` (test `erasure_latency`) |
| Erasure-aware priors in sliding-window mode: worst latency from TLAST, full size, BPR 1, FB 3, W 8, C 7, cap 32, K 32, OSD in every window, one round every 64 cycles | 448 cycles, no overrun | 399 cycles, no overrun | `make test` (test `erasure_sliding_latency`) |
| Latency of an erased job against the same job without flags (a job that runs to its cap) | equal | equal: 53, 53 and 53 cycles without flags, with clear flags and erased (OSD off), 81, 81 and 81 (OSD on) | `make test` (test `erasure_latency_match`) |
| DEM columns: worst decision latency from TLAST at full size, NX 64, two permutation slots in every block-row, cap 32, every frame through OSD (K 32, L 4), erasures (BPR 1, FB 3), jobs every 512 cycles | 448 cycles | 402 cycles (J(b) = 342 and O(b) = 81, so J(b) + O(b) = 423, as the formulas with NB + 1 give) | `make test` (test `dem_latency`) |
| DEM columns: job period at that setting | one job every 512 cycles | one job every 512 cycles, no aggregator stall | `make test` (test `dem_period`) |
| DEM columns in sliding-window mode: worst latency from TLAST, full size, BPR 1, W 8, C 7, cap 32, NX 64, OSD in every window, one round every 64 cycles | 448 cycles, no overrun | 402 cycles, no overrun | `make test` (test `dem_sliding_latency`) |
| Latency with NX = 0 against the design before the DEM columns | equal | equal: 319 cycles (OSD off) and 399 cycles (OSD on) in both | `make test` (tests `latency`, `osd_latency`) |
| Cells of the post-processor alone at full size (K_MAX 32) | at most a quarter of the 1,093,704 cells of the block without it (273,426) | 306,136 cells, 27,156 registers with the DEM columns, missed (known issue `area-osd`); 256,453 cells and 26,900 registers before them | `make synth SYNTH_TOP=imb_osd` |
| Clock at the slow corner, full size, synthesis estimate, 1.5 ns of setup uncertainty | 64 MHz | met with 0.143 ns to spare (`paddr_i` to the APB read data register; see known issue `timing`) | `make synth` |
| Worst register-to-register path, full size, synthesis estimate, 1.5 ns of setup uncertainty | 64 MHz | 0.458 ns to spare (the post-processor's selection, `u_osd.u_select.select_s2_q` to `late_s3_q`) | `make synth` |
| Worst input-to-register and register-to-output paths, full size, synthesis estimate, 1.5 ns of setup uncertainty | 64 MHz | 0.143 ns (`paddr_i` to the APB read data register) and 3.183 ns (output FIFO to `m_axis_tdata_o`) to spare | `make synth` |
| Worst register-to-register path, full size, at an ideal clock with wire loads by fan-out, 1.5 ns of setup uncertainty | 64 MHz | missed by 3.396 ns (the check-node path, `u_core.layer_s2_q` to the minimum groups `group_s3_q`); see known issue `timing` | `make synth` |
| Paths from an input to an output in the same cycle, full size | none | none | `make synth` |
| Cells and area at full size | none stated | 1,723,383 cells, 116,490 registers, 22.30 mm2 (known issue `area-dem`) | `make synth` |
| Cells of the erasure-aware priors (difference of two full-size runs) | about 20,000 to 25,000 cells, under 2% of the block (plan) | 31,420 cells (2.3%) and 5,045 registers, above the plan's estimate (known issue `area`) | `make synth` |
| Fixed-point against floating-point, accepted-frame failure rate and acceptance | within 10% | within 10% at every gated point (worst -9.9%); on side seeds, not gated, bb144 at p = 0.04 missed on two of four (known issue `compare-seeds`) | `make compare` |
| Sliding-window mode, fixed point against floating point, threshold 8, 100,000 attempts at three error rates with the same error patterns | within 10% | within 10% at every point (worst -5.2%) | `make compare` |
| Post-processor enabled (K 32, L 4, OSD threshold equal to the threshold, cost limit 8191), fixed point against floating point, 20,000 patterns at three error rates | within 10% | missed on bb144: failure rate -16.3% at p = 0.04 and -10.7% at p = 0.05 (known issue `compare-osd`); hgp16 within 10% | `make compare` |
| Erasure-aware priors (every column erased with probability p, an erased column in error with probability one half, exact flags, erasure prior 0, limit off), fixed point against floating point, 20,000 patterns at three error rates | within 10% | bb144 within 10% at every rate (worst -7.6%), at p = 0.04 missed on two of four side seeds, not gated; hgp16 failure rate within 10%, acceptance missed at p = 0.015 (-12.1%) and p = 0.02 (-17.8%), traced to an exact tie of the fixed-point format and left as is (known issue `compare-erasure`) | `make compare` |
| DEM columns (bb144 with 34 and hgp16 with 64 DEM columns, each the sum of two data columns at its own rate, OSD off), fixed point against floating point, 20,000 patterns at three error rates | within 10% | within 10% at every point: acceptance -2.3% to +0.3%, failure rate -6.9% to +5.0%; decoding with the DEM columns against ignoring them on the same patterns halves the failure rate of bb144 at p = 0.05 (5.24e-02 to 2.67e-02 in fixed point) | `make compare` (mode `dem`) |
| Erasure-aware priors against flags ignored, same patterns, fixed point | none stated | acceptance up and accepted-frame failure rate down at every point, for example bb144 at p = 0.05: 2,008 to 6,226 accepted, failure rate 0.159 to 0.069 | `make compare` |
| RTL line and branch coverage, reduced and full-size builds with the unit testbenches | 90% | 100% lines and 100% branches merged (2,029 and 1,203) with the DEM columns, 99.8% and 99.5% on the full-size build alone, 112 of 112 cover properties hit | `make coverage` (in the 6-core CI script run) |
| CI run (`.ci/run`, clean clone, empty home folder), 8 cores | 45 minutes, aiming at 30 | missed: after the discard fix one run on all 8 cores passed every target but coverage, which was still running at 3,550 s when the run was left (known issue `ci-time-dem`, a slower machine that day); with the DEM columns, bound to 6 cores beside the 2-core run, 2,110 s | `.ci/run` (build/times.txt) |
| CPU time of each CI target, 6 cores | none stated | lint 46 s, vectors 136 s, test 1,628 s, mutants 1,597 s, formal 3,730 s, coverage 5,301 s | `.ci/run` (build/times.txt) |
| CI run, 2 cores (`taskset -c 0,1`) | 100 minutes | not measured after the discard fix (known issue `ci-time-dem`); 5,576 s (93 minutes) with the DEM columns, on the commit before the coverage exclusions were moved with their lines: every target passed but `make coverage`, whose 169 runs all passed and whose report stopped on a stale exclusion line; the same report with the moved exclusions passes (6-core run). 4,797 s (80 minutes) before the DEM columns | `.ci/run` (build/times.txt) |
| CPU time of each CI target, 2 cores | none stated | lint 51 s, vectors 147 s, test 566 s, mutants 1,484 s, formal 3,452 s, coverage 5,417 s | `.ci/run` (build/times.txt) |
| Longest task of `make formal`, process time | 8 minutes | 398 s (`latency` task `prove_dem_z3`) in the 6-core run; 296 s for `core_order` task `order` | `.ci/run` (`make formal`) |
| Full-size Verilator build with coverage, CPU time | 5 minutes | 1,007 s before the erasure-aware priors, missed (known issue `verilator-full-size`); not measured apart on the current design | `make coverage` (build step, measured apart) |
| Cells of the layout build, synthesis | none stated | 471,530 cells, 36,497 registers, 6 SRAM macros | `make pnr` |
| Cells, area and utilization of the layout build after routing | none stated | 518,890 standard cells and 6 SRAM macros, 6.49 mm2 of cells in a 12.42 mm2 core, 52.3% utilization | `make pnr` |
| Worst setup slack at 64 MHz after routing, 1.5 ns of setup uncertainty, layout build, slow / fast corner | no negative slack | 0.847 ns / 5.094 ns (the slow figure is the reset recovery check from `rst_ni`, the clock paths have 0.954 ns) | `make pnr` |
| Worst hold slack after routing, layout build, slow / fast corner | no negative slack | 0.374 ns / 0.169 ns | `make pnr` |
| Router DRC violations and open nets, layout build | none | 0 and 0 | `make pnr` |
| Routed netlist against the RTL, layout build | proved equal | proved equal, no unknown value of the RTL taken as a match, six macros compared at their pins | `make pnr` |
| Replays on the synthesized and the routed netlist from an unknown state, control outputs known after reset | passes | passes on both: 50 of 50 decisions matched in `replay_random_hgp` (hgp16, no OSD frame), 15 of 15 in `replay_osd_layout` (hgp16, K 16, L 4, 13 OSD passes, 11 solved, 8 of them by a sweep winner other than x0, 7 accepted through OSD), 20 of 20 in `replay_osd_sliding` (middle windows solved and failed by OSD, the carry patch), 16 of 16 in `replay_osd_fail`, 34 of 34 in `replay_erasure_codes` (bb144 and bb90_r2 with flag beats) and 48 of 48 in `replay_erasure_bins` (the erased-count histogram); no x or z on a control output after reset. None of them enables DEM columns (known issue `pnr-gate-tests`) | `make pnr` (step `make pnr-gates`) |

The comparison figures are given in the verification plan (Number-format comparison). The `make synth` timing figures
are the synthesis estimate of the layout, taken from the timing report that `make synth` writes into its build
folder. The constraints (syn/) give the clock 1.5 ns of setup uncertainty, 0.3 ns of source jitter and 1.2 ns of
margin for what synthesis cannot see before layout. The layout flow reads the same constraints, so `make pnr` also
times the routed paths against 1.5 ns. `make synth SYNTH_TOP=imb_osd` synthesizes the post-processor alone with the
unit constraints of syn/imb_unit.sdc, and any other unit can be named the same way. The timing report of a unit run
gives its cells and area and the same four kinds of path. A kind that the unit does not have is written with the
timing tool's own line that no path is found, and a register-to-register path that the synthesis estimate leaves out
is given at an ideal clock only. A missing section still fails the target.
The longer proofs that stay outside CI run with `make formal-extra`: the full convergence proofs (at Z 2, 3 and 4,
and with the post-processor at Z 2, 3 and 4), the full latency proofs with the post-processor at Z 2, 3 and 4 without
the data cuts and at Z 4 with them (Z 2 and 3 with the cuts run in `make formal`), the order proof with the
post-processor for any valid bank, its progress proof together with the order rules, and the full ingest proof with
flag beats. Every one of their 16 tasks was run to a pass on the current proof inputs, the longest in 4,718 s of
process time (the convergence proof with the post-processor at Z 4), and Formal proofs (Proofs outside CI) lists each
task's time (known issues `formal-extra`, `formal-converged-z` and `formal-osd`). Bounded forms of the convergence and
the order proofs stay in `make formal`.

The layout figures are of the layout build (rtl/imb_layout.f, lifting size up to 16 instead of 64 and K_MAX 16
instead of 32), not of the full build. The full build, at about 1.72 million cells, is only synthesized and timed
(`make synth`), because its layout would take the flow several times as long as the layout build's, whose last run of
`make pnr` took 38 minutes on a shared 8-core machine. The layout build keeps every unit and the whole structure of
the datapath (8 block-rows, 24 block-columns, 12 slots) at about 472,000 cells, and its LLR and support
tables map to six SRAM macros through the RAM wrapper's own mapping. Its timing is a sign-off of that structure at 64
MHz, not of the full-size wire lengths. The steps of `make pnr` are described in the verification plan (Sign-off),
and the tools that run them, with their versions, in tools/.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, file lists (`imb.f` full build, `imb_layout.f` layout build, `imb_small.f` reduced build for proofs and Verilator runs), lint waivers |
| dv/ | reference model and test codes (model/), top-level testbench (tb/), unit testbenches (unit/), bound checkers (sva/), planted faults (mutants/), proofs (formal/) |
| doc/ | interface and architecture specifications, verification plan, design review |
| sw/ | C register header |
| syn/ | timing constraints, and the layout flow's settings, power grid, hooks and report check (layout/) |
| tools/ | commands and versions of the team's synthesis, layout, simulation and equivalence tools |

## Building and testing

The CI entry point is `.ci/run`, which installs the Python packages it needs and runs these targets, the
independent ones side by side (header, lint, elab and the proofs at once, then, once the vectors are written, the tests,
coverage and the planted faults), with the parallel jobs of each shared out over the machine's cores:

```
make header lint elab test coverage
make formal
make mutants
```

The test command is `make test`. In CI it runs as `make test TEST_SIM=sim`, because `make coverage` runs every test
in Verilator in the same run. `make header` compiles the C register header at `-Wall -Wextra -pedantic -Werror`
with static checks of its OSD and erasure fields. `make lint` runs Verilator with `-Wall` and slang on the full, the layout and the
reduced build. `make elab` runs the synthesis tool's structural check (no latch, loop, undriven or multiply driven
net). `make test` runs the model's self-checks, writes the model vectors and runs every top-level and unit test in
the event-driven simulator and the reduced-build tests in Verilator (with `TEST_SIM=sim`, the event-driven simulator
alone). `make coverage` builds the reduced and the
full-size design in Verilator, runs the tests, the full-size replays and the random-geometry regression (8 seeds of
250 decided jobs) with line and branch coverage, and fails when the merged figure is below 90% or a cover
property of the checkers is not hit. `make formal` runs
the SymbiYosys proofs of the reduced build, which Formal proofs (in dv/formal) lists with their depths. `make
mutants` runs the planted faults of the units listed in dv/mutants/enabled_units.txt. The tool commands are defined
in tools/tools.mk.

`make pnr BUILD=DIR` runs outside CI. It synthesizes the layout build, places and routes it with the stock
OpenROAD-flow-scripts flow on IHP SG13G2 (`$FLOW_HOME`, kit in `$PDK_ROOT`), checks the flow's reports, proves the
routed netlist equal to the RTL and replays six tests on the synthesized and the routed netlist. It took 10 to 60
minutes in its runs on a shared 8-core machine, of which the layout takes about half. The commands of every tool that
it calls are in tools/.

A longer random regression runs outside CI with `make random RANDOM_SEEDS="9 10 11" RANDOM_JOBS=1000`, in the
same build folder as `make coverage`.

Known issues, missed targets and features not yet built are listed in dv/known_issues.txt.
