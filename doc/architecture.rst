Imandra-BPD architecture
========================

Imandra-BPD decodes a syndrome window with layered normalized min-sum belief propagation on a quasi-cyclic code and
turns the result into an accept or reject decision for one distillation factory. This manual describes the units,
the decoder pipeline, the number formats and the rules that the bit-exact reference model reproduces. The ports,
registers and stream formats are specified in the interface specification.

Block diagram
-------------

::

   s_axis -> ingest -> window 0/1 ---------------------+            +--> decision -> out FIFO -> m_axis
               |  framing, tag and round checks,        |            |       ^
               |  detector XOR, bank binding            v            |       |
               |                                 decoder core -------+   statistics
   APB -> register file <-> code store (2 banks)        |
                              geometry, slots,          |
                              permutation slots,        |
                              LLR and support tables    |
                                                        v
                layer scheduler -> posteriors -> 12 forward shifters -> 64 check processors
                                   DEM word      2 forward networks       + check state
                                      ^                                   |
                                      +--------- 12 inverse shifters <----+
                                      |          2 inverse networks
                                      +-> convergence, confidence pass

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Function
   * - register file
     - ``imb_regfile``
     - APB4 slave, control, status, interrupts, statistics window, forwarding of configuration accesses
   * - code store
     - ``imb_code_store``, ``imb_store_access``, ``imb_store_fields``, ``imb_store_banks``, ``imb_store_table``,
       ``imb_commit_check``
     - two configuration banks with their permutation slots and column views, commit check, bank drain tracking,
       re-sync copy, LLR and support tables
   * - syndrome ingest
     - ``imb_ingest``, ``imb_ingest_slice``
     - input slice, stream framing and errors, detector formation, two window buffers, bank binding, admission rule
   * - decoder core
     - ``imb_core``, ``imb_core_control``, ``imb_core_init``, ``imb_core_carry``, ``imb_core_attempt``,
       ``imb_core_osd``
     - job intake, posterior initialization, pipeline control, result tokens, timeouts, the carry of a middle window
       and the attempt result (see Decoder core)
   * - layer scheduler
     - ``imb_scheduler``
     - layer issue order, bubbles, iteration count, speculative issue and stop, carry issues
   * - convergence unit
     - ``imb_convergence``
     - per-iteration syndrome check on the hard decision and flip tracking
   * - posterior unit
     - ``imb_posterior``
     - posterior storage with the DEM word, 12-port crossbar read, initialization, delta write-back
   * - shifter network
     - ``imb_shifter_net``, ``imb_shifter``, ``imb_benes``
     - 12 forward and 12 inverse cyclic shifters for any lifting size, and the forward and inverse permutation
       networks of the two permutation slot positions
   * - check-node array
     - ``imb_cn_array``, ``imb_cnp``, ``imb_check_state``
     - 64 check processors and the compressed check state
   * - confidence unit
     - ``imb_confidence``
     - logical correction and minimum posterior magnitude per logical support, over the block-columns of a column
       mask
   * - decision unit
     - ``imb_decision``
     - outcome correction, accept rule, deadline counters, output FIFO, stream master
   * - statistics
     - ``imb_stats``
     - counters and confidence histogram with snapshot and clear

Wrappers hold every RAM (``imb_ram_1p``) and FIFO (``imb_fifo``). The RAM wrapper is a behavioural model in
simulation and maps arrays over 4,096 bits onto the PDK's 64x64 single-port SRAM macros in synthesis. The block has no
clock gates and no synchronizers.

The code store is made of six modules. ``imb_code_store`` connects the others and holds the LLR and support table
RAMs.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``imb_store_access``
     - configuration access from the register file, table address decode, refusal of writes while a commit is busy,
       the registered flop-field write, table access words and the response
   * - ``imb_store_fields``
     - register images and address decode of the flop fields, the read image of the shadow bank and the merge of a
       registered write into it
   * - ``imb_store_banks``
     - both configuration banks, the job time and the jobs in flight of each bank, the commit sequence (check, drain,
       copy) and the status
   * - ``imb_store_table``
     - one table RAM port shared by datapath reads, the re-sync copy and configuration accesses
   * - ``imb_commit_check``
     - the commit rules, checked one block-row per cycle on the shadow bank

The code store answers an access to a flop field in the cycle of its request, from a decode of the address alone. A
write is registered with its address, data and strobes and reaches the shadow bank one cycle later. The next APB
transfer and any commit pulse come later than that, so both see the written value.

Code model
----------

A code has MB block-rows, NB block-columns and lifting size Z. Each block-row holds up to 12 slots, each naming a
block-column and a shift s below Z. Check lane i of block-row r is connected to column lane (i + s) mod Z of the
slot's block-column. Each block-row is one layer. The block-column mask of a layer is the set of block-columns named
by its valid slots. Lanes at and above Z take no part in anything.

Job flow
--------

Beats from the port pass through a two-entry input slice, so that ``s_axis_tready_o`` comes from a flop. Ingest
takes beats from the head of the slice, writes detector bits into the window buffer it owns and, at the close of a job, queues a descriptor (tag,
outcome word, bank, window, frame-error flag, zero-syndrome flag) for the decoder and starts the window's deadline
counter in the decision unit. The decoder takes descriptors in order. It returns frame-error jobs and jobs whose
window has already expired at once, and decodes the others: it initializes the posteriors from the bank's LLR table
one block-column per cycle, runs iterations until convergence or the iteration cap, runs the confidence pass, and
hands one result token to the decision unit. The window is released in the cycle the decision unit takes the token.
The decision unit forms the decision beat and writes it to the output FIFO. The statistics register the decision
event when it leaves on ``m_axis`` and count it in the next cycle, so the output handshake only loads one register.

The slice (``imb_ingest_slice``) registers TREADY from its occupancy after the current cycle and from the code
store's configured flag. TREADY therefore first rises in the cycle after ``STATUS.configured`` is set. The framing
logic of ingest sees only the registered head entry, and its take signal returns to the slice as a ready.

Ingest registers for each bank the lane mask below z, the last beat (MB - 1), the last beat of a round and the room of
the admission rule (DEADLINE less the job time), and a beat selects the copy of its bank. It also registers for each bank the sliding
enable and the block-row MB - C BPR at which the new rounds of a later window start. A bank's fields change only
while it is the shadow bank with no job in flight, and a bank becomes active long after its last write, so the copy of
every bank in use matches its fields.

Decoder core
------------

The decoder core is made of six modules. ``imb_core`` contains the pipeline and instantiates the others together with
the layer scheduler, the posterior unit, the shifter network, the check-node array and the convergence unit.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``imb_core``
     - stage registers and their tags, write-back steering, wrap amounts and write-back suppression, the block-column
       masks of the job, the scheduler's start, stop, sweep and carry requests
   * - ``imb_core_control``
     - job state machine, descriptor intake and the held job (descriptor, bank configuration, lane mask), verdicts,
       starts of the confidence pass and of the post-processor, result token, buffer release, remaining time, busy
       flag and statistics events
   * - ``imb_core_init``
     - prior requests to the LLR table, posterior initialization, the iteration-zero test and the zero fill of the
       block-columns at and above NB
   * - ``imb_core_carry``
     - carry sweep of a middle window and its commit-masked slot rows
   * - ``imb_core_attempt``
     - attempt accumulator
   * - ``imb_core_osd``
     - residual syndrome of the check-only sweep, the post-processor result of the window and the carry patch

The state machine passes the held job to the other modules as one packed structure (``core_job_t``), and its events
and states as another (``core_step_t``): descriptor taken, job start, expiry, abort, the three verdicts, the
post-processor result taken, and the initialization, drain and OSD states. In return it takes the convergence verdict
(``core_verdict_t``), the end of the initialization (``core_init_t``) and the post-processor result of the window
(``core_osd_window_t``).

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - prior (LLR table)
     - 8-bit two's complement
     - -128 is loaded as -127
   * - posterior P
     - 8-bit two's complement, saturating
     - -127 to 127
   * - extrinsic Q = P - R
     - 8-bit, saturating
     - -127 to 127, magnitude 7 bits
   * - message R
     - sign and 5-bit magnitude
     - -31 to 31
   * - message delta
     - 7-bit two's complement
     - -62 to 62
   * - normalization factor alpha
     - unsigned, sixteenths
     - 1 to 16
   * - confidence
     - unsigned
     - 0 to 127

A positive value means that the column is more likely 0. The hard decision of a column is the sign bit of its
posterior, and a zero counts as positive throughout.

Check-node arithmetic
---------------------

For check i of layer r, the edge j is slot j of the block-row. It is active when the slot is valid and i < Z. With
the layer's stored state (normalized min1 and min2, the index of min1 and the 12 message signs), the old message of
edge j is R_old = (sign_j ? -m : m), where m is min2 on the index edge and min1 elsewhere. R_old is 0 on every edge in
a job's first pass over the layer, because a valid bit per layer is cleared when the job starts.

1. Q_j = clamp(P_j - R_old_j, -127, 127).
2. min1 is the least ``|Q_j|`` over active edges and index the lowest j that attains it. min2 is the least ``|Q_j|``
   over the other active edges. A missing minimum is 127.
3. S is the syndrome bit XOR the sign bits of all active Q_j.
4. n1 = min(31, (min1 x alpha) >> 4) and n2 = min(31, (min2 x alpha) >> 4). Normalization truncates first and
   saturates second, so the whole 5-bit range is used.
5. The new message on active edge j has sign S XOR sign(Q_j) and magnitude n2 on the index edge, n1 elsewhere.
6. The delta R_new - R_old is sent back. Inactive edges send 0.
7. The stored state of the layer becomes (n1, n2, index, new signs), and the layer is valid.

The posterior write-back computes P = clamp(P + delta, -127, 127) on the value held at the time of the write, which
may differ from the value that was read. No update is ever lost.

Pipeline
--------

One layer is issued per cycle with all of its slots in parallel. The pipeline has four stages, so D = 4.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - slot row from the issue register, 12-port posterior crossbar read, forward cyclic shift
   * - 2
     - check-state read, old messages, Q, magnitudes and signs, first levels of the minimum search
   * - 3
     - rest of the minimum search, sign product, normalization, new messages and deltas, check-state write
   * - 4
     - inverse cyclic shift, steering to block-columns, saturating add into the posteriors, flip detection

The scheduler picks a layer in the cycle before its issue and registers the layer's slot row (block-columns,
shifts and valid bits) with it. The row then travels with the layer through the stage registers, so the
write-back in stage 4 steers by the row that stage 1 read. The core copies the configuration of the job's bank
when it takes the descriptor. The bank stays bound to the job until the decision unit takes its token, so the
copy equals the bank for the whole job. The inverse shifts take their wrap amounts (z minus the shift of each slot)
from a register that is loaded one cycle ahead from the next stage 4 row, and their mask of the lanes below z from a
register that is loaded with the job.

A layer issued at cycle t reads the posteriors at t and writes them at the end of t + 3. A layer issued at t + 4 or
later sees that write, and a layer issued earlier reads the older value. The check state of a layer is written at
the end of t + 2 and read again no earlier than its next issue.

Layer scheduler
---------------

In each cycle the scheduler considers the layers of the current iteration that have not yet been issued. A layer
whose own previous issue is less than D cycles old is not eligible, because its extrinsic value would otherwise
subtract a message that the posteriors do not yet hold. Among the eligible layers it issues the one whose
block-column mask overlaps least (by population count) with the union of the masks of the layers issued in the
previous D - 1 cycles, taking the lowest index on a tie. Bubbles add nothing to that union, and the union is empty at
the first issue of a job. With no eligible layer a bubble is inserted. An iteration therefore takes max(MB, D) issue
cycles, 8 at full size against the 12-cycle requirement, and only codes with fewer than D layers see bubbles.

When every layer of iteration k has been issued, the scheduler issues iteration k + 1 from the next cycle
speculatively, unless k is the cap.

Convergence
-----------

For every issued layer the convergence unit checks each active check against the hard decisions of the shifted
words as read in stage 1, and every write-back compares the sign of each written lane before and after. Iteration k
has converged when every check of every layer of k was satisfied and no write-back in the cycles from the first
issue of k to the last write-back of k changed a hard decision. The hard decision was then constant during the whole
iteration, so it reproduces the syndrome exactly.

The verdict on iteration k is formed in the cycle of its last write-back and registered. The flip flag of each
write-back is registered before it is used, so the flip of the last write-back joins the registered verdict at the
output of the convergence unit in the next cycle. From the next cycle every write-back of iteration k + 1 is
suppressed when k converged, so the stored posteriors are exactly those at the end of k. With D = 4 the first
speculative write-back comes exactly one cycle after the verdict. The iteration count reported is k.

When the iteration cap ends without convergence, the core issues every layer once more as a check-only sweep, with
all write-backs suppressed and its first issue after the last write-back of the cap. When every check of the sweep is
satisfied the job is converged with the cap as its iteration count, otherwise it is reported unconverged. Without
the sweep, a job whose last wrong column flips in the last iteration would be reported unconverged, and with a cap
of 1 no job with a nonzero syndrome could ever converge.

At the end of initialization, a job whose zero-syndrome flag is set and whose priors in use (interface specification,
Decision stream) are all non-negative is converged with zero iterations. It is decided with no correction and
confidence 127 and skips the iterations and the confidence pass. Reporting the prior magnitudes instead would rank these, the cleanest jobs, below jobs whose
posteriors grew over a few iterations.

Confidence pass
---------------

After the last iteration the confidence unit reads one block-column of posteriors and the matching row of the
support table per cycle. For each loaded logical l it accumulates the XOR of the hard decisions over its support,
which is correction bit l, and the least posterior magnitude over its support, 127 for an empty support. The
confidence is the least of those minima over the loaded logicals, 127 when no logical is loaded.

Ending jobs and timeouts
------------------------

Every window yields exactly one token. Each deadline counter drives an expired level into the core that stays set
until its window is released. The core alone ends jobs: it returns a queued job whose window has expired at once as a
timeout, and when the window of the job it is decoding expires it stops issuing, suppresses every later write-back,
drains the pipeline and returns the token marked timeout. A token presented before the expiry is never changed.

Sliding-window mode
-------------------

In sliding-window mode an attempt is decoded as a chain of windows of the loaded code. The datapath is the one of
window mode. What is added is the window position in ingest, the carry from the decoder back into the other window
buffer, the commit mask in the confidence pass and an accumulator of the attempt's result in the decoder.

Window buffers
~~~~~~~~~~~~~~

Window 0 of an attempt takes a window buffer when its first beat is taken, as a job does. The beat that ends a middle
window is taken only when the other buffer is free. It queues the middle window's descriptor for the decoder and
binds the other buffer to the attempt's next window, whose new rounds then fill block-rows (W - C) BPR to MB - 1 of
it. The beat counter restarts at (W - C) BPR, while the position in the round, the round index and the previous raw
round run on, so detector formation does not see the window boundary. The two buffers therefore alternate between
the windows of an attempt, and an attempt never holds more than the buffer of the window being received and the
buffer of the window before it, which the decoder may still be working on.

A middle window's buffer is released by the decoder when it has finished the window, that is, when its carry is
written and its result is folded into the attempt result, and a final window's buffer by the token handshake, as a
job's is. Releasing it at the last carry write instead would let a new job take the buffer while the confidence pass
of the middle window still runs, and an expiry of that job's deadline would then end the middle window. The decoder
also ignores the expired level of a middle window's buffer. The beat that ends a window other than window 0 waits for
the release of the other buffer, so a window is never handed to the decoder before its carry is complete. When it has
to wait, ingest flags an overrun.

Carry
~~~~~

After the last verdict of a middle window (convergence, the check-only sweep after the cap, or the iteration-zero
decision), the scheduler issues the retained block-rows C BPR to MB - 1 once each in a carry state. After a
convergence the carry starts at once, after the cap it follows the check-only sweep, and at iteration zero it
follows the initialization. The carry logic sits in ``imb_core_carry`` and the accumulator in
``imb_core_attempt``. Their slot rows
come from a second set of rows that the decoder registers with the job, whose valid bits are ANDed with the commit
mask, so the crossbar select path is the same as for an iteration. A carry issue reads the final posteriors through
the crossbar and the forward shifters like any layer, and the convergence unit's parity path forms the detector bits
of the row XOR the hard decisions of the committed slots. The check nodes, the write-back and the verdict ignore
carry issues. The parity is registered and written as block-row r - C BPR into the other buffer. Ingest writes the
other block-rows of that buffer at the same time, so the two never meet on a row.

Attempt result
~~~~~~~~~~~~~~

The confidence pass of a middle window runs in parallel with the carry and ignores the block-columns outside the
commit mask. A middle window decided at iteration zero has no confidence pass. Its carry sweep runs over the priors,
and it folds correction 0, confidence 127, converged 1 and iteration count 0 when the carry is written. The accumulator in the decoder holds the XOR of the window corrections, the least confidence, the AND of
the converged flags and the largest iteration count. It is at its identity after reset and after every token. A
middle window folds its result into it and produces no token, and the final window's token carries the combination
of the accumulator with the final window's own result. Frame-error and timeout tokens ignore it.

Ordered-statistics post-processor
---------------------------------

The post-processor (``imb_osd``) sits in the decoder core beside the confidence unit. It is started by the core in the
first cycle in which both the confidence pass and the check-only sweep of an unconverged frame have ended, holds the frame until its result is ready and hands
the result back to the core's token path. Its four stages are separate modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``imb_osd``
     - sequencer with a fixed schedule, abort, the result register and the OSD counters' events
   * - ``imb_osd_select``
     - first walk (key counters, tapped from the confidence pass), threshold key, second walk over the posteriors and
       the support table, compaction of the selected lanes in column order, list positions, and the candidate groups
   * - ``imb_osd_build``
     - column builder, 8 candidates a cycle, list-order records (key, logical bits, column), and the carry patch
   * - ``imb_osd_elim``
     - Gaussian elimination over GF(2) in column form, one candidate a cycle
   * - ``imb_osd_sweep``
     - the up to 11 solutions side by side, their costs, the winner and its logical parity

Selection
~~~~~~~~~

The first walk takes the posterior words that the confidence pass reads, one block-column a cycle. It counts the
active columns in 16 coarse bins of 8 keys. In the bin in which the count reaches K_MAX it keeps exact counters per
key, and the keys below that bin, of which there are fewer than K_MAX, go to a store that reuses the idle record
buffer and the second walk's compaction. In cycles 0 to 2 of the pass the threshold key t* is found, the least key
whose count of columns at or below it reaches K, with the number of admitted ties, K minus the count below t*. Cycle 0
finds the coarse bin of t* from the coarse counters, cycle 1 registers the counts of that bin at or below each fine
value (from the exact counters or the store), and cycle 2 gives t* and the ties. When fewer than K columns are active
every column is admitted. OSD must start at least 3 cycles after the last tapped
word and only after a confidence pass of its own frame, because the pass overwrites the key store. The decoder core
starts it 4 cycles after the last read at the earliest.

The second walk reads the posteriors through the confidence port in cycles 2 to NB + 1 and the support table through
the confidence unit's table port in cycles 3 to NB + 2, both idle by then, one block-column a cycle in column order. A
lane is selected when its key is below t*, or equals t* and fewer than the admitted ties have been seen in earlier
lanes and columns. The selected lanes of a word are compacted in lane order and appended to a buffer of K_MAX
records in column order. Each lane moves down by the count of unselected lanes below it in one shift step per bit of
that count. The steps of the lower half of the bits follow the count in one cycle, and the steps of the upper half
run in the next cycle ahead of the append, so a tapped word of the first walk still reaches the key store three
cycles after its tap. In cycles NB + 4 and NB + 5 every record's list position is found by comparing its key and
buffer place with every other record's. Groups of 8 list positions are then issued, one a cycle, each position
taking its record by a one-hot compare of positions.

Column builder and elimination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a candidate (c, i) and every block-row b below MB whose slot names block-column c with shift s, the builder sets
check (b, (i - s) mod Z) of the candidate's column. A table of shifts per block-row and block-column is registered with
the job. Each group reaches the elimination as a packed array of 8 column entries (``osd_column_t``, a valid bit and the
column), beside the one-hot load of its group. The elimination holds K_MAX + 1 columns of MB_MAX x Z_MAX bits, the
candidates' columns in list order and the residual, and with each a combination vector of K_MAX bits. A step takes the
column at list position j, which a register copies from the storage in the cycle before. If it has a bit in a check that
is no pivot yet, the lowest such check becomes the pivot of j, and every later column and the residual with a bit in
that check are XORed with column j, and their combination vectors with j's. Otherwise j is a non-pivot and its
combination vector is its dependency d. After the last step the residual column is zero exactly when OSD succeeds, and
its combination vector is x0.

The row-compacted form of the plan (only the at most 6 K checks that the candidates touch) is not used. Mapping a
check to its compacted row at 8 candidates a cycle needs 48 lookups of a 512-entry row map a cycle, which is larger
than the flops it saves. Checks that no candidate touches simply never become pivots, and a residual bit
left there fails OSD at the end like any other.

Sweep and result
~~~~~~~~~~~~~~~~

The sweep forms x0 and the up to 10 flipped solutions, masks the list-order keys with each and sums them in adder
trees of K_MAX terms. The least cost wins in list-of-solutions order. The logical parity of the winner comes from the
records' logical bits, which the selection has already limited to the column mask. For the carry of a middle window
the builder runs over the records again and XORs the columns of the winner's committed candidates into a patch of
MB_MAX x Z_MAX bits, which the carry sweep XORs into each carried row. Each group of records is fetched into the
builder's group register in the cycle before its patch cycle (group 0 in the last sweep cycle), so the patch pass
builds its columns from the same register as the loads.

Schedule
~~~~~~~~

Cycle 0 is the cycle of the start. Q = ceil(K / 8).

.. list-table::
   :header-rows: 1

   * - Cycles
     - Step
   * - 0 to 2
     - threshold key and admitted ties from the first walk's counters
   * - 2 to NB + 6
     - second walk (posteriors in cycles 2 to NB + 1, support rows requested in 3 to NB + 2), compaction and list
       positions
   * - NB + 7 to NB + 6 + Q
     - candidate group g issued in cycle NB + 7 + g
   * - NB + 8 to NB + 7 + Q
     - group g built and loaded in cycle NB + 8 + g
   * - E = NB + 8 + Q to E + K - 1
     - elimination step j in cycle E + j
   * - E + K
     - elimination result registered (success, x0, dependencies)
   * - E + K + 1 to E + K + 3
     - sweep, winner registered at E + K + 3
   * - E + K + 4 to E + K + 4 + Q
     - patch groups and logical parity
   * - E + K + 5 + Q to O(b) - 1
     - result held (3 cycles), so that O(b) keeps the plan's margin for later pipelining
   * - O(b) = 16 + NB + K + 2 Q
     - result presented to the core

Erasure-aware priors
--------------------

The erasure-aware priors add flag words beside the window buffers in ingest, a prior merge and an erased-column count
in the decoder's initialization, a sum in the attempt accumulator, and a limit, a bit and statistics in the decision
path. With FB = 0 none of them changes a cycle or a value of the release.

Flag words
~~~~~~~~~~

With flag beats enabled (FB > 0) the ingest frame counter runs a detector phase of BPR beats and then a flag phase of
FB beats in every round. Detector beats advance the block-row counter and are written to the syndrome buffer as
before. Flag beats advance a flag word counter instead and write their lanes into that word of the window buffer being
filled, and they leave the previous-round store and the zero-syndrome flag alone. A flagged window ends on its last
flag word, ROUNDS x FB - 1, which takes the place of block-row MB - 1 in the framing rules. The flag framing values of
each bank (FB - 1, ROUNDS x FB - 1, (W - C) x FB and C x FB) are registered next to its geometry, so the beat path
sees only a select by the bank. The flag words of both window buffers (2 x 24 x 64 bits at full size) are flops with
write enables and no reset, and both buffers go to the decoder, which reads only words that the job has written,
because rule 10 keeps every enabled source below ROUNDS x FB.

In sliding mode the words of the retained rounds are copied by ingest instead of during the decoder's carry sweep.
When the beat that ends a middle window is taken, words C x FB to W x FB - 1 of its buffer are copied into words 0 to
(W - C) x FB - 1 of the other buffer, one word a cycle through a single word selector, starting in the next cycle so
that the ending beat's own word is in place. The flag beats of the new rounds meanwhile write from word (W - C) x FB
up. The beat that hands the next window to the decoder waits until the copy has ended, which under the arrival rule
costs no cycle, because the copy takes at most 21 cycles at full size and the window time is far longer. The source
buffer cannot change during the copy: it can be taken again only by a new job, which needs ingest idle, or by the next
middle window, which waits for the copy. A frame-error close (rules a, b, d or a flush) stops the copy, because its
window is never decoded and its buffer can go to the next job at once. Copying one word a cycle needs one 64-bit
selector instead of the FB / BPR words a cycle that a copy inside the carry sweep would need.

Prior merge and count
~~~~~~~~~~~~~~~~~~~~~

The initialization unit (``imb_core_init``) merges the erasure prior while the LLR table is read, so the
initialization keeps its length and J(b) is unchanged. In the cycle in which block-column c is requested from the
table, its erasure source selects one of the FW_MAX flag words of the window's buffer, and the erased mask (source
enabled, FB > 0, flag bit set, lane below Z) is registered with the request. When the table word returns, each lane
takes the table value or the erasure prior through one AND-OR level, and the negative-prior check of iteration zero
reads the merged word. A window with an erased lane is never a zero window and runs iteration 1. The flag bits of an
erased lane that lies at or above Z, or in a block-column at or above NB, are never read.

The population count of each column's erased mask is registered and added to the window count one cycle later when
the column counts: every column of a job or final window, and the commit-mask columns of a middle window. The window
count reaches its value two cycles after the last prior write, which is early enough because only a window with an
erased lane has a non-zero count and such a window always runs at least one iteration. The attempt accumulator
(``imb_core_attempt``) adds each window's count when the window is folded, saturating at 65,535, and the token carries
the sum. Frame-error and timeout tokens carry 0.

Limit and statistics
~~~~~~~~~~~~~~~~~~~~

The decision unit forms the limit comparison (count greater than the bank's limit) and the histogram bin (min(count /
2^s, 15)) when it takes a token, beside the outcome correction, and keeps both in the output FIFO entry, so no logic
is added on the ``m_axis`` path. A decoded decision over the limit is pushed with accept 0 and every other field
unchanged, and it is marked ineligible for the confidence histogram and both OSD histograms. Each FIFO entry gains a
limit-reject flag, an eligibility flag of the erased-count histogram (status decoded and every masked corrected
outcome bit zero) and the 4-bit bin. The statistics unit registers these flags from the decision leaving ``m_axis``,
as it does for the other decision counters, and adds three 32-bit saturating counters and the 16-bin histogram with
their snapshot copies.

Configuration
~~~~~~~~~~~~~

Each configuration bank holds the flag beats per round, the histogram bin shift, the erasure prior, the limit and one
source (an enable and a flag word index) per block-column below NB_MAX, 175 bits at full size and 53 in the reduced
build. Software writes them in the shadow bank like any other flop field, and the commit copies them in the
register-field cycle. The commit check evaluates rule 10 without lengthening the check: ROUNDS x FB is registered in
the first walk cycle, and the enabled sources of block-columns below NB are compared with it side by side in the last
walk cycle.

Detector-error-model columns
----------------------------

The DEM columns are the lanes of one more posterior word, the DEM word, and connect to checks through the two
permutation slots of each block-row. This section describes the arithmetic and the datapath that implement the
interface specification (Detector-error-model columns). The model follows the same arithmetic bit for bit.

Arithmetic
~~~~~~~~~~

The DEM word holds Z_MAX posteriors in the format of the other posteriors. At initialization lane j < NX takes its
prior from the DEM row of the LLR table (row NB_MAX of the bank, the 25th at full size), after the erasure merge, and
lanes j >= NX take 0. In a layer, slot position SLOTS - 2 + k (k = 0, 1) of block-row r is permutation slot k when
NX > 0 and its enable is set, and an empty position when NX = 0 and its enable is set. Its input at check lane i is
the DEM posterior of lane pi_k(i) as read by the layer, and the edge is active when mask bit i is set and i < Z. The
check-node arithmetic treats the edge like any other. Q, the minimum search over the 12 inputs, the sign product and
the new message are unchanged, with a per-lane, per-input activity in place of the per-slot one. The compressed
check state, with its 12 signs and the index of min1 among the 12 slot positions, is unchanged.

The deltas of permutation slot k pass the inverse network, inactive edges sending 0, so that DEM lane j receives
delta_k(j) from the check lane connected to it, or 0. The write-back of the DEM word computes

    P_j = clamp(P_j + delta_0(j) + delta_1(j), -127, 127)

on the value held at the time of the write, with one saturation for the sum of the three terms. Both permutation
slots of a block-row read the same DEM word, so a DEM column with an edge in each slot of one block-row sees neither
slot's update within the layer. This is a flooding update inside the layer, and the model does the same.

Schedule and convergence
~~~~~~~~~~~~~~~~~~~~~~~~

The block-column mask of a layer gains one bit for the DEM word, set when the layer has an enabled permutation slot
and NX > 0. The least-overlap rule of the scheduler counts it like any other bit. With NX = 0 the bit is 0 and the
order is unchanged. The hazard rule is the one of circulant columns. The write-back adds a delta to the value held
at the time of the write, so a stale read of the DEM word loses no update.

The convergence unit evaluates every active check with the hard decisions of its active inputs, permutation slots
included with their per-lane activity, and the write-back's flip detection covers the lanes j < NX of the DEM word.
The check-only sweep after the cap and its residual use the same per-lane activity. The iteration-zero test counts
the priors of the lanes j < NX of the DEM word and their erased flags.

Initialization and erasures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With NX > 0 the initialization walk reads the DEM row of the LLR table after the last circulant block-column, so it
takes one more cycle. The decoder registers the lanes j < NX of the job when it takes the descriptor, and the DEM word
uses them in place of the lanes below Z. Its erasure merge takes ``CFG_DEM_SOURCE`` in place of a block-column
source. The erased-column count is formed per lane. A circulant block-column gives all its lanes the bit of
``CFG_COMMIT_MASK``, the DEM word gives each lane its bit of ``CFG_DEM_COMMIT_MASK``, and in a job or a final window
every erased lane counts.

Confidence, post-processor and carry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The confidence pass reads the DEM word and the DEM row of the support table in one more cycle after the NB circulant
block-columns. In that cycle the lane mask of the pass is the set of lanes j < NX, ANDed with ``CFG_DEM_COMMIT_MASK``
in a middle window, in place of the lanes below Z.

The post-processor's first walk taps the same words from the confidence pass, and its second walk reads the DEM word
after the NB circulant block-columns, so the DEM word is one more block-column in O(b). Both walks count the lanes
j < NX of the DEM word as active columns. Ties of the key order fall to the circulant column, because the DEM word
comes last in both walks. In the correction and in the carry patch a DEM candidate counts through its bit of the DEM
commit mask, and a circulant candidate through its block-column's bit of ``CFG_COMMIT_MASK``.

A DEM candidate's rows come from the column view of the bank. For each DEM column it holds the list of its at most 6
edges (block-row and check lane), which the commit check derives and the code store holds in flops for both banks.
A DEM column has at most two checks in one block-row, one per permutation slot, so the builder sets, in every
block-row, the check of the first and of the last edge of the list in that row. The first takes the comparator that a
circulant candidate uses and the last a second one, so the builder still takes several candidates a cycle and O(b)
keeps its form with NB + 1.

A carry issue reads the DEM word through the crossbar with the lanes outside ``CFG_DEM_COMMIT_MASK`` forced to 0,
whose hard decisions are then 0. The word passes the forward network of each permutation slot of the retained row,
and the convergence unit's parity path XORs the hard decisions of the active check lanes into the row, as it does
for the committed circulant slots.

Datapath
~~~~~~~~

A slot row registered by the scheduler names the DEM word (column NB_MAX) at every enabled permutation slot
position, and the posterior unit presents the DEM word at that index of its crossbar. A permutation slot therefore
reads the DEM word through the crossbar port of its slot position and needs no port of its own. The valid bit of an
enabled position is cleared when the core takes the descriptor, whatever NX holds, so no unit of the decoder treats
the position as a circulant slot.

The network (``imb_benes``) is the Benes network of the interface specification, built as 2n - 1 levels of N/2
two-way switches with the stage order reversed for the inverse. Lanes at and above Z_MAX enter as 0 and are dropped
at the output. At full size it has 11 levels of two-input multiplexers, and the pipeline depth D stays 4.

In stage 1 the word read for a permutation slot position passes the forward network of that position beside its
barrel shifter (``imb_shifter_net``), and the kind of the position (permutation slot or not) selects which
output enters the stage-2 register. The
settings and masks of the issued block-row are selected from the flops of the job's bank in the code store. They are
not copied with the job, because the bank never changes while a job is bound to it. With the layer the core
registers only the kind of each permutation slot position and its per-lane activity (mask AND lanes below Z). The
check-node array and the convergence unit take that activity in place of the slot valid bit and the lane mask for
the two positions.

Stage 4 takes the setting, kind and activity of its block-row one cycle ahead, from the layer held in stage 3, and
registers them, so the inverse networks start from flops. The deltas of the two positions have their inactive check
lanes set to 0 and pass the inverse network of their position beside the inverse shifters. Every output lane of the
inverse network is a DEM column, so no lane mask follows it. The posterior unit writes the DEM word back in every
stage-4 cycle of a layer with a permutation slot, with one nine-bit sum per lane of the posterior and the deltas of
both positions, each delta 0 when its position is not a permutation slot, and one saturation.

The code store keeps the enables with the other fields of the bank (``dem_cfg_t``), and the settings and masks
beside the banks (``bank_perm_t``), where the core and the commit check read them. Both are flop fields of the
shadow bank at 0x800 to 0xBFF and are copied with the register fields by a good commit. The job time and the OSD
time of a bank take NB + 1 when its NX is greater than 0. A DEM word write granted by either table port sets a flag
that only a reset clears. While it is set, the copy engines of both tables copy rows 0 to NB_MAX in place of 0 to
NB_MAX - 1.

Commit check
~~~~~~~~~~~~

With NX > 0 the commit check walks the permutation slots beside the block-rows, one slot a cycle in slot order, and
derives the column view in a pipeline of three cycles. Its walk then takes 2 MB_MAX + 2 steps in place of MB_MAX + 1,
and the check takes 2 MB_MAX + 4 cycles.

1. The slot's setting is registered with its connected check lanes (enable set, block-row below MB, mask bit set and
   lane below Z), a flag for a mask bit at or above Z, its block-row and whether that block-row is below C x BPR.
2. The index and connection of every check lane pass one inverse network, and for each DEM lane j the check lane
   connected to it and whether it is connected are registered.
3. The rules are checked on that word. A connection to a lane j >= NX or a mask bit at or above Z fails rule 11. A
   check reached through both slots of one block-row fails rule 12, found by comparing the second slot's word with
   the registered word of the first. With the sliding enable set, a connection in a block-row below C x BPR to a
   lane below NX without its DEM commit mask bit fails rule 13. Each connection is appended to the column view of
   its DEM column, and an edge counter per column that saturates at 7 fails rule 12 above 6 edges.

NX > Z_MAX fails rule 11 at the verdict. The column view of the shadow bank is cleared when its commit starts and
written by the check, so it is complete before the bank becomes active. The settings, masks and column views are
flops, and the DEM words take row NB_MAX of each bank's half of the table RAMs (Memories), so no memory is added.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Kind
     - Access
   * - LLR table
     - 64 rows x 512 bits, row = bank and block-column
     - single-port RAM, 8 macros of 64x64
     - one row per cycle at initialization, APB and copy in idle cycles
   * - support table
     - 64 rows x 1,024 bits
     - single-port RAM, 16 macros of 64x64
     - one row per cycle in the confidence pass, APB and copy in idle cycles
   * - posteriors
     - 24 x 64 x 8 bits
     - flops
     - 12 reads and up to 12 delta writes per cycle
   * - check state
     - 8 x 64 x 26 bits
     - flops
     - one layer read and one layer written per cycle
   * - configuration banks
     - 2 banks, 12 slots x 8 block-rows each
     - flops
     - read directly by ingest, decoder and decision unit
   * - window buffers
     - 2 x 512 bits and the raw previous round
     - flops
     - one beat written per cycle, read by layer
   * - flag words
     - 2 x 24 x 64 bits
     - flops
     - one flag beat or one copied word written per cycle, one word read per cycle at initialization
   * - DEM posterior word
     - 64 x 8 bits
     - flops
     - read by both permutation slots of a layer, one 3-input write-back per cycle
   * - permutation slot settings and masks
     - 2 banks x 8 block-rows x 2 slots x (352 + 64 + 1) bits
     - flops
     - read directly by the decoder's networks
   * - column views
     - 2 banks x 64 DEM columns x 6 edges x 10 bits
     - flops
     - written by the commit check, read by the post-processor's builder

The DEM words of the LLR and support tables are rows NB_MAX of each bank's half of the table RAMs, which have 32
rows a bank, so the tables keep their size.

Area budget
-----------

The full-size design was synthesized with the SRAM macros at the slow corner (1.08 V, 125 C) of SG13G2 against the
64 MHz clock with 1.5 ns of setup uncertainty (``make synth``). The uncertainty holds 0.3 ns of clock-source jitter and
1.2 ns of margin for wires and repair that synthesis cannot see before layout. With the ordered-statistics
post-processor synthesis reports 1,383,999 cells, 86,445 of them registers, and an area of 18.06 mm2, and estimates
that the clock is met with 0.184 ns to spare after layout effects. Without the post-processor the figures were
1,093,704 cells, 56,586 registers, 14.12 mm2 and 1.07 ns, with 0.3 ns of uncertainty. The erasure-aware priors bring
the block to 1,415,419 cells, 91,490 registers and 18.50 mm2, 31,420 cells more, most of them the flag word flops of
ingest and their write enables, and the estimate meets the clock with 0.075 ns to spare. The post-processor synthesized
alone (``make synth SYNTH_TOP=imb_osd``) is 256,453 cells, 26,900 of them registers, below the quarter of the block
(273,426 cells) that its plan allows. At K_MAX 48 it was 355,643 cells, with the elimination
at about 39% and the pairwise list positions at about 8%, so K_MAX is 32 at full size.

The detector-error-model columns were planned at about 60,000 to 80,000 cells, about 5% of the block: the settings,
masks and column views in flops, two forward and two inverse networks, the DEM word with its three-input write-back,
the per-lane activity of the check array and the commit check's derivation. They came to 305,440 cells by the
difference of two runs of synthesis, and the post-processor alone grows to 306,136 cells, above its quarter of the
block (known issues ``area-dem`` and ``area-osd``). Synthesis of the current design reports 1,723,383 cells, 116,490
of them registers, and 22.30 mm2. The estimate meets the clock with 0.458 ns to spare register to register and
0.143 ns from ``paddr_i`` to the APB read data register. The table below gives the paths before the DEM columns.

.. list-table:: Worst path of each kind, full size, slow corner, 1.5 ns of setup uncertainty, layout estimate of ``make synth``
   :header-rows: 1

   * - Kind
     - Start
     - End
     - Slack
   * - register to register
     - ``u_ingest.u_desc_fifo.read_ptr_q``
     - ``u_ingest.flags_q``
     - 0.075 ns
   * - input to register
     - ``paddr_i``
     - ``u_regfile.prdata_q``
     - 0.245 ns
   * - register to output
     - ``u_decision.u_out_fifo.count_q``
     - ``m_axis_tdata_o``
     - 3.049 ns
   * - input to output
     - none
     - none
     -

Two rounds of RTL changes for release 1.0 brought the latest register-to-register path from 0.25 ns to 1.46 ns: the
slot row of a layer is looked up at issue and travels with it, the core holds its job's bank configuration, the
write-back flip is registered before the verdict, the normalization product is formed from the factor bits, the code
store writes flop fields one cycle after the request, and ingest selects registered per-bank geometry. With the
sliding-window mode the check-node path was the latest at 1.13 ns. With the post-processor the latest paths are in
the post-processor. Fetching each patch group one cycle ahead and starting the elimination step from a registered
copy of the step column took the patch path from -1.43 ns to 2.22 ns and the elimination from -0.73 ns to 0.27 ns at
an ideal clock, without a change of any cycle count. At that point the estimate met the clock with 0.027 ns to spare
with 0.3 ns of uncertainty, and the threshold search (``u_osd.u_select.u_threshold.crossing_s3_q`` to
``u_osd.u_select.ties_left_q``) missed it by 4.13 ns at an ideal clock with wire loads by fan-out alone.

For the 1.5 ns of uncertainty the selection was changed in three places. The threshold search registers the counts of
its bin before t* and the ties are formed, which takes one cycle from the result hold at the end of the pass, so O(b)
is unchanged. The compaction runs the shift steps of the upper skip bits after the s3 register, and the write slots
and base of the append are found one cycle ahead from the record count that s3 will see. After these changes, on the selection's own branch, the check-node path was the latest by the estimate (0.371 ns), and
at an ideal clock with wire loads by fan-out alone the report missed the clock by 4.75 ns on the key store compaction
of the first walk (``u_osd.u_select.record_count_q`` through the threshold unit's compaction of the kept keys to
``u_osd.u_select.record_q``). That compaction must finish in the cycle of its tap, because the next tapped word reads
the store in the following cycle. On the merged design, with the decoder core split into its three modules, ``make
synth`` (run with two threads) estimates 0.184 ns to spare on the key store itself (``record_q`` to ``record_q``),
and at an ideal clock the latest endpoints are the ties of the threshold search (``u_osd.u_select.threshold_q`` to
``ties_left_q``, 3.64 ns short) and the check-node groups (``u_core.layer_s2_q`` to ``group_s3_q``, 3.58 ns short). The estimate rests on the layout repair that synthesis assumes. Synthesis aims at the period less the
uncertainty and spends spare time on area, so the layout estimate of the latest path stays near zero whatever the RTL
gives. The layout build is routed with positive slack at both corners against the same 1.5 ns of uncertainty (``make
pnr``): 0.684 ns of setup slack at the slow corner and 5.147 ns at the fast one. Separate synthesis runs of the units put the posterior unit with the shifter network
at about 616,000 cells and the check-node array at about 311,000, so the instance is far larger than the planning
figure of 400,000 cells.

Latency budget
--------------

.. list-table:: Worst case at full size, 32 iterations, no output backpressure
   :header-rows: 1

   * - Step
     - Cycles
   * - input slice and window hand-off
     - 3
   * - posterior initialization
     - NB + 2 = 26
   * - 32 iterations of 8 issue cycles
     - 256
   * - pipeline drain and verdict
     - D + 1 = 5
   * - check-only sweep after the cap
     - D - 1 + MB + D + 1 = 16
   * - confidence pass
     - NB + 3 = 27
   * - decision and output register
     - 3
   * - total
     - 336, bounded by J = 340, against 448

For any geometry the steps add up to 12 + 2 NB + cap max(MB, D) + MB + 3 D cycles, which
J(b) = 16 + 2 NB + (cap + 1) max(MB, D) + 3 D bounds with at least 4 cycles to spare, so the input slice needed no
change of J(b).

With the post-processor enabled, an unconverged frame spends exactly O(b) = 16 + NB + K + 2 ceil(K / 8) more cycles
between the end of its confidence pass and its token, 80 at K = 32, so the bound becomes J(b) + O(b) = 420 at full
size against the reset DEADLINE of 432. The top-level tests measure 399 cycles with every frame through OSD.

The admission rule of the interface specification holds a job's last beat until the decoder's remaining work plus
the new job's bound fits its deadline, so the bound also holds for jobs that arrive after a long stall of the decision
stream.
