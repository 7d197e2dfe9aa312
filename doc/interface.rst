Imandra-BPD interface specification
===================================

Imandra-BPD receives one syndrome window per distillation attempt on an AXI4-Stream slave, decodes it with layered
normalized min-sum belief propagation on the quasi-cyclic code held in its active configuration bank, and returns one
decision beat per job on an AXI4-Stream master. Software configures the block over APB4. The block has one clock
(``clk_i``, 64 MHz in the reference flow) and one asynchronous active-low reset (``rst_ni``). Everything a user of the
block can observe at its ports and registers is specified here. The microarchitecture is described in
the architecture manual.

Parameters
----------

The full build, the layout build and the reduced build used for proofs differ only in the package limits below. The
register map and the stream layouts are the same in all three. In the layout and reduced builds the geometry fields,
the commit rounds, the commit mask, a slot's shift and block-column, the flag beats per round and the flag word
indices are held at the widths their limits need, so a larger value written there is truncated. MB, ROUNDS, BPR and C
are held in ceil(log2(MB_MAX + 1)) bits, NB in ceil(log2(NB_MAX + 1)), Z in ceil(log2(Z_MAX + 1)), a slot's shift in
log2 Z_MAX and its block-column in ceil(log2 NB_MAX) bits, so the reduced build holds MB in 2, NB in 3, Z in 3, the
shift in 2 and the block-column in 3 bits, and the layout build Z in 5 and the shift in 4 bits. A commit checks the
truncated values. In the reduced build a slot that names block-column 9 therefore reads back 1 and is checked as
block-column 1. The flag beats per round and the flag word index are 5 bits wide in the full and layout builds and 3
bits wide in the reduced build, where FB = 8 therefore reads back as 0 and turns the feature off. NX is 7, 5 and 3
bits wide in the full, layout and reduced builds, so NX values up to 127, 31 and 7 can be written and are refused by
commit rule 11 above Z_MAX. The flag word index of ``CFG_DEM_SOURCE`` has the width of the other flag word indices.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Reduced build
     - Meaning
   * - ``Z_MAX``
     - 64
     - 16
     - 4
     - largest lifting size
   * - ``MB_MAX``
     - 8
     - 8
     - 3
     - largest number of block-rows (layers)
   * - ``NB_MAX``
     - 24
     - 24
     - 6
     - largest number of block-columns
   * - ``SLOTS``
     - 12
     - 12
     - 4
     - circulant slots per block-row
   * - ``COL_WEIGHT_MAX``
     - 6
     - 6
     - 6
     - circulants per block-column
   * - ``ITER_CAP_MAX``
     - 32
     - 32
     - 32
     - largest iteration cap
   * - ``LOGICALS``
     - 16
     - 16
     - 16
     - logical supports
   * - ``PIPE_DEPTH`` (D)
     - 4
     - 4
     - 4
     - decoder pipeline depth
   * - ``K_MAX``
     - 32
     - 16
     - 6
     - largest OSD candidate count K
   * - ``FW_MAX``
     - 24
     - 24
     - 6
     - flag words of a window (``NB_MAX``)
   * - ``NET_LANES`` (N)
     - 64
     - 16
     - 4
     - lanes of the permutation network, the smallest power of two at or above ``Z_MAX``
   * - ``NET_STAGES`` (S)
     - 11
     - 7
     - 3
     - stages of the permutation network, 2 log2(N) - 1
   * - ``NET_BITS``
     - 352
     - 56
     - 6
     - bits of a permutation slot's setting, S x N / 2

The file lists are ``rtl/imb.f`` (full), ``rtl/imb_layout.f`` (layout, ``IMB_LAYOUT``) and ``rtl/imb_small.f``
(reduced, ``IMB_SMALL``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, rising edge
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously by the integrator
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 14
     - APB4 byte address, word-aligned
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, registered
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1
     - syndrome stream handshake
   * - ``s_axis_tdata_i``
     - in
     - 64
     - one block-row of detector bits, lane i in bit i
   * - ``s_axis_tuser_i``
     - in
     - 27
     - tag, round index and raw-outcome word
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a job
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1
     - decision stream handshake
   * - ``m_axis_tdata_o``
     - out
     - 64
     - decision beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - always 1, every decision is a packet of one beat

Every output is driven from flops. ``prdata_o``, ``pready_o``, ``pslverr_o``, ``irq_o`` and ``s_axis_tready_o`` each
come from a flop of their own, and ``m_axis_tvalid_o`` and ``m_axis_tdata_o`` from the output FIFO's head entry,
selected by its pointer and count flops (``m_axis_tlast_o`` is the constant 1). No input reaches an output in the same
cycle. Inputs are sampled at the rising edge of ``clk_i`` only.

Syndrome stream
---------------

Framing
~~~~~~~

A job is MB beats, sent as ROUNDS rounds of BEATS_PER_ROUND (BPR) beats, with ROUNDS x BPR = MB. Beat k of the job
(counting from 0) carries block-row k of the syndrome window in ``TDATA[Z-1:0]``. Data bits at and above Z are
ignored. Beat k belongs to round k / BPR, and its expected round index is the round number (the round index rule of
the sliding-window mode gives the same values for the at most eight rounds of a job). TLAST must be set on beat MB-1
and on no other beat of the job. With the erasure-aware priors enabled, every round is followed by flag beats, as
described in that section.

.. list-table:: TUSER fields
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 7:0
     - tag
     - job tag, constant within a job
   * - 10:8
     - round
     - round index of the beat
   * - 26:11
     - outcome
     - raw distillation check outcomes, read on the TLAST beat only

The detector bits of a beat of round 0 are its raw bits. The detector bits of beat k of a later round are the raw
bits of beat k XOR the raw bits of beat k - BPR. The zero-syndrome flag of a job is set when every detector bit of
the window (block-rows below MB, lanes below Z) is zero.

A job is bound to the active configuration bank in the cycle its first beat is taken by ingest. It is framed, decoded
and decided with that bank, whatever commits happen later.

Acceptance
~~~~~~~~~~

Beats accepted at the port enter an input slice of two entries, and ingest takes them from the slice in order, at most
one per cycle. A beat accepted in cycle t can be taken by ingest in cycle t + 1 at the earliest. ``s_axis_tready_o``
is a flop. It is low while ``rst_ni`` is low and until the cycle after ``STATUS.configured`` is first set, and after
that it is high exactly when the slice holds at most one beat at the start of the cycle, so a beat presented while
TREADY is high always has room. With ingest taking a beat every cycle the port accepts one beat per cycle, and when
ingest stops taking beats the port accepts at most two more and then holds TREADY low.

Everything below that speaks of a beat being taken, held or dropped refers to ingest at the head of the slice. A beat
that starts a job needs a free window buffer and ``CTRL.enable`` = 1. A beat that would close a job under rule d, rule
e or the good rule below, including a beat that starts and closes a job at once, is taken only when the admission rule
below holds. A beat that cannot be taken waits at the head of the slice. Beats are never dropped by backpressure.
Beats are dropped only by the framing rules.

Admission rule
~~~~~~~~~~~~~~

The last beat of a job of bank b is taken when the decoder is idle, or when R + J(b) <= DEADLINE(b), where R is the
decoder's upper bound on the cycles it still needs for the jobs already handed to it, and J(b) = 16 + 2 NB + (cap + 1)
max(MB, D) + 3 D is the worst-case time of one job of bank b from the acceptance of its last beat at the port to its
decision with the decoder idle. The input slice adds one cycle to the path, which J(b) already covers (the
architecture manual gives the budget). At the job period of 512 cycles the decoder is idle when a job's last beat
arrives, so the rule never stalls. After a long stall of the decision stream it holds the job's last beat at the head
of the input slice, and the aggregator once the slice is full, until the queued job's remaining time allows the new
job to meet its deadline, so a job that arrives within the arrival rule is never timed out by the block's own backlog.
The arrival rule asks that the last beats of consecutive jobs are accepted at the port at least 512 cycles apart. An
idle decoder always admits, so a DEADLINE below J(b) produces timeouts rather than a stream that never completes.

Framing errors
~~~~~~~~~~~~~~

Ingest is in one of three states: idle (no job open), open (a job is being received) and discard. With a job open,
the presented beat is checked in the order of the table. The first rule that applies decides.

.. list-table::
   :header-rows: 1

   * - Rule
     - Beat presented with a job open
     - Outcome
   * - a
     - round index 0 and a tag other than the job's tag
     - The open job is closed as a frame error in that cycle without taking the beat. The beat then starts a new job
       as soon as a window is free.
   * - b
     - round index not the expected one, or a tag other than the job's tag
     - The job is closed as a frame error. The beat is taken and dropped, and ingest discards up to and including the
       next TLAST beat. If the dropped beat carries TLAST, ingest returns to idle.
   * - d
     - TLAST before beat MB-1
     - The beat is taken as the job's last beat and the job is closed as a frame error. Its outcome word is kept.
   * - e
     - beat MB-1 without TLAST
     - The beat is taken, the job is closed as a frame error with outcome 0, and ingest discards up to and including
       the next TLAST beat.
   * - good
     - beat MB-1 with TLAST
     - The job is closed normally.

A beat that starts a job is also checked against rules d, e and good, so a starting beat with TLAST closes its job at
once, as a frame error unless MB is 1. In idle, a beat with round index 0 starts a job. Any other beat is dropped and,
unless it carries TLAST, ingest moves to discard. In discard, a beat with round index 0 and a tag other than that of
the last job started starts a new job. While no job has been started since reset, a beat with round index 0 starts a
job in discard whatever its tag. Every other beat is dropped, and a dropped TLAST beat returns ingest to idle. A lost
last beat upstream therefore costs one decision, not two.

Every job closed by ingest, normally or as a frame error, yields exactly one decision beat. A frame-error job is not
decoded. Its decision carries status frame error and its raw outcome word, or 0 when it was closed without a TLAST
beat. Dropped beats yield nothing.

When a job starts, its tag is compared with the tag of the previous job started since reset. A tag other than the
previous tag plus one (modulo 256) sets ``IRQ_STATUS.tag_gap`` and counts in the tag-gap counter. The job is decoded
normally. The first job after reset is not compared.

Decision stream
---------------

.. list-table:: Decision beat
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - tag
     - the job's tag
   * - 8
     - accept
     - release the candidate state
   * - 9
     - converged
     - the hard decision reproduces the syndrome
   * - 11:10
     - status
     - 0 decoded, 1 frame error, 2 timeout
   * - 17:12
     - iterations
     - iterations run, 0 to 32
   * - 24:18
     - confidence
     - weakest logical's minimum posterior magnitude, 0 to 127
   * - 40:25
     - correction
     - logical correction, bit l for logical l
   * - 56:41
     - corrected
     - raw outcome word after the correction
   * - 57
     - osd
     - every window converged or was solved by the ordered-statistics post-processor, at least one solved
   * - 58
     - erased
     - at least one erased column counted (erasure-aware priors)
   * - 63:59
     - reserved
     - zero

Decisions leave in the order in which ingest closed the jobs, one per job. For a decoded job the corrected outcome bit
i is the raw bit i XOR the parity of (outcome map row i AND correction). The job is accepted when its status is
decoded, it converged, every corrected outcome bit selected by the check mask is zero, and its confidence is greater
than or equal to the threshold. Equality accepts. A job solved by the ordered-statistics post-processor is accepted by
the rule of that section. A job whose erased-column count is greater than the erasure limit is rejected. A frame-error
or timeout decision has accept, converged, osd, iterations, confidence and correction zero, and carries the raw
outcome word as its corrected outcome.

The priors in use of a job are the priors of the block-columns below NB at lanes below Z and of the DEM columns below
NX. A job that is decided from its priors at iteration zero (zero syndrome and every prior in use non-negative)
reports converged 1, iterations 0, correction 0 and confidence 127. A job that does not converge within its iteration
cap reports converged 0 and the cap as its iteration count.

Latency and deadline
--------------------

Decision latency is counted from the cycle in which a job's last beat is accepted at the port to the first cycle in
which its decision beat is valid on ``m_axis``. With no output backpressure and last beats at least 512 cycles apart, every job
is decided within J(b) cycles, 340 at full size (MB 8, NB 24, Z 64) with an iteration cap of 32, against the
requirement of 448 cycles. The measured figure is given in the README with the test that measured it.

Each window buffer has a deadline counter. It is cleared and started when ingest closes the job held in the window,
counts every cycle in which the output FIFO is not full, and expires when it reaches the DEADLINE of the job's bank. A
last beat held at the head of the input slice by the admission rule adds its waiting time to the decision latency,
because the deadline counter starts only when ingest takes the beat. A job whose window expires before the decoder
takes it is returned undecoded as a timeout, unless it was closed as a frame error, which then stays its status. A job whose window expires while it is being decoded is stopped, and the
decoder hands its timeout result to the decision unit within 8 cycles of the expiry. A result completed in the cycle
of the expiry is a normal result. A timeout decision is a reject. The reset value of DEADLINE, 432, keeps every
decision within 448 cycles of its last beat when no output backpressure occurs and the arrival rule holds. A job that
arrives sooner waits for the decoder, at the head of the input slice or in its window, and its latency is that wait
plus its own decision time.

Backpressure on ``m_axis`` fills the output FIFO (4 beats), then holds the decoder's finished result, then both window
buffers, then the input slice, and finally holds ``s_axis_tready_o`` low. Deadline counters do not advance while the
output FIFO is full, so a stall of the decision stream never turns queued jobs into timeouts.

Sliding-window mode
-------------------

In sliding-window mode a distillation attempt that is longer than the loaded window is decoded as a chain of
overlapping windows, and it still yields exactly one decision beat. The mode is a property of the configuration bank:
``CFG_SLIDING.enable`` of the bank that an attempt binds to decides how the attempt is framed and decoded. With the
enable clear the block behaves as described in the rest of this specification, and every rule of this section that
mentions an attempt reads as a job.

Windows and attempts
~~~~~~~~~~~~~~~~~~~~

The loaded code describes one window of W = ROUNDS rounds (MB = W x BPR block-rows), and every window of an attempt
is decoded with it. An attempt is R = W + k C rounds for some k >= 0, where C is ``CFG_SLIDING.commit_rounds``. It is
decoded as k + 1 windows: window j covers rounds j C to j C + W - 1. Windows 0 to k - 1 are middle windows, and
window k is the final window. The rounds are sent in order as one stream of beats with one tag, TLAST on the last beat
of the attempt only, and the raw-outcome word in that beat.

Window 0 is received as a job is: beat k of the window (k from 0 to MB - 1) carries block-row k. Each later window
receives only its C new rounds, whose beats carry block-rows (W - C) BPR to MB - 1 of that window in order. The other
block-rows of a later window, 0 to (W - C) BPR - 1, are the carry of the window before it (below). A beat that
carries block-row MB - 1 ends its window. With flag beats (FB > 0) the beat that ends a window is the last flag beat
of the window's last round, and a later window receives C x (BPR + FB) beats.

Detector formation runs on across windows: the detector bits of a beat of round n >= 1 of the attempt are its raw
bits XOR the raw bits of the beat at the same position of round n - 1, whichever window that round belongs to. Only
round 0 of the attempt takes its raw bits as detector bits.

Round index
~~~~~~~~~~~

The round index in TUSER is 0 for the first round of an attempt or job only. Round n >= 1 carries the index
((n - 1) mod 7) + 1, so the indices run 0, 1, 2, ..., 7, 1, 2, ..., 7, 1, and so on. For a job of at most eight
rounds this is the round number itself, as in window mode. A beat of a later round can therefore never be taken for
the start of an attempt after a reset, a flush or a frame error. Beats of round 0 can, as the framing section
describes for BPR > 1 and for flag beats.

Carry
~~~~~

When the decoder has finished the iterations of a middle window j, it forms the carry into window j + 1 from the
window's final posteriors. The final posteriors are those at the end of the converged iteration, after the iteration
cap, or the priors for a window decided at iteration zero. For every retained block-row r = C BPR to MB - 1 and every
lane i below Z, block-row r - C BPR of window j + 1 receives the detector bit of block-row r, lane i, of window j, XOR
the hard decisions of column lane (i + s) mod Z of block-column c, over every valid slot (c, s) of block-row r whose
block-column c is set in ``CFG_COMMIT_MASK``. The carry therefore removes the syndrome of the committed part of the
correction from the detector bits that window j + 1 decodes again. A window that follows a middle window is decoded
only when both its new rounds and its carry are complete, and its zero-syndrome flag covers the carried block-rows.
Posteriors start from the priors in every window.

Attempt result
~~~~~~~~~~~~~~

Each window is decoded as a job is: initialization, iterations to convergence or the cap with the check-only sweep,
iteration-zero decision, and the confidence pass (skipped at iteration zero). The confidence pass of a middle window runs over the block-columns
set in ``CFG_COMMIT_MASK`` only: its correction bit l is the parity of the hard decisions over the support of logical
l within those block-columns, and its confidence is the least, over the loaded logicals, of the least posterior
magnitude over that part of the support (127 for an empty part). The final window's pass runs over every block-column,
as in window mode. A window decided at iteration zero contributes correction 0, confidence 127, converged 1 and
iteration count 0.

The decision of an attempt that is decoded to its end carries status decoded and

- correction: the XOR of the corrections of all its windows,
- confidence: the least of the confidences of all its windows,
- converged: 1 when every window converged,
- iterations: the largest iteration count of any window.

The outcome map, the check mask, the threshold and the accept rule apply to these fields unchanged. For an attempt of
one window (k = 0) the decision is that of a job.

Framing in sliding mode
~~~~~~~~~~~~~~~~~~~~~~~

The framing rules a, b and d of the framing table apply to every window of an attempt, rule d to any TLAST on a beat
that does not end a window. Rule e and the good rule become:

.. list-table::
   :header-rows: 1

   * - Rule
     - Beat presented with an attempt open
     - Outcome
   * - middle
     - a beat that ends a window, without TLAST
     - The beat is taken, the window is handed to the decoder as a middle window, and the attempt goes on with the
       next window. This is not a frame error.
   * - good
     - a beat that ends a window, with TLAST
     - The attempt is closed normally. Its last window is the final window.

The expected round index follows the round index rule above across windows. Any frame error (rules a, b and d, a
flush, or a reset) ends the whole attempt: an attempt closed by rules a, b or d or by a flush yields exactly one
decision beat with status frame error, and the windows of it that were already decoded are discarded. The outcome word
of that decision is the one of a TLAST beat taken under rule d, and 0 otherwise.

Besides the conditions of the acceptance section, a beat that ends a window is taken only when

- the beat ends a middle window, or it ends the final window of an attempt of more than one window, and the window
  buffer other than the one that the window is written into is free, and
- for the final window, the admission rule holds.

The other window buffer is free once the decoder has finished the window before (of the same attempt), that is,
written its carry and completed its confidence pass, or, for window 0, once the job or attempt before it has been
decided. Taking the beat that ends a middle window binds that other buffer to the attempt's next window. Beats of the
next window's new rounds are then taken without waiting. A middle window starts no deadline counter and is never
ended by a timeout. For the admission rule a middle window in the decoder counts as a job of its bank.

Arrival rule and window time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window time of bank b is

    T(b) = J(b) + MB + D = 16 + 2 NB + (cap + 1) max(MB, D) + MB + 4 D

cycles. It bounds the time from the acceptance at the port of the beat that ends a middle window to the cycle in
which the decoder has finished that window (carry written and confidence pass done), when the decoder is idle at the
acceptance. The arrival rule of sliding mode asks that the beats that end consecutive windows (of one attempt, and
the final window of one attempt and window 0 of the next) are accepted at the port at least T(b) cycles apart. Under
this rule and without output backpressure every window finds the decoder idle, no beat that ends a window waits for a
window buffer, and every attempt is decided within J(b) cycles of the acceptance of its last beat at the port, as a
job is (340 cycles at full size with a cap of 32, against the requirement of 448).

The rule applies with the T(b) of the bank of the later window. Jobs of window mode keep the arrival rule of window
mode. At full size (MB 8, NB 24, D 4), T(b) = 96 + 8 cap cycles, 352 with a cap of 32. With one round every 64 cycles
the window period is 64 C cycles, so the largest cap that the rule allows depends on C alone:

.. list-table:: Largest iteration cap at full size, one round every 64 cycles
   :header-rows: 1

   * - C
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6 or more
   * - largest cap
     - none
     - 4
     - 12
     - 20
     - 28
     - 32

With C = 1 every window overruns at that round rate, whatever the cap. The commit check does not refuse such a
setting, because the round rate is not known to the block.

Overrun
~~~~~~~

An overrun is a window j >= 1 of an attempt whose ending beat is at the head of the input slice, would be taken by
every other rule, and waits because the decoder has not yet finished window j - 1. The beat waits until it has, the
attempt goes on under backpressure, and nothing is dropped, but its latency bound no longer holds. Each overrun
window sets ``IRQ_STATUS.overrun`` and counts once in the overrun counter, in the first cycle in which its ending
beat waits. A beat that fails a framing rule is never an overrun. Windows that arrive closer together than the
arrival rule allows, for example after a long stall of the decision stream has held window 0 of an attempt, cause
overruns like any other.

Errors and commands during an attempt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on an open attempt
   * - frame error (rules a, b, d) in any window
     - The attempt is closed as one frame-error decision, its decoded windows are discarded, and ingest follows the
       rule's own next state (idle, discard).
   * - ``CMD.flush``
     - As for a job: the attempt is closed as a frame error with outcome 0, and ingest discards up to the next TLAST.
       Beats of later rounds of the flushed attempt never carry round index 0, so none of them can start an attempt.
   * - ``CTRL.enable`` cleared
     - The attempt runs to its end. No attempt or job starts until the enable is set again.
   * - commit of a new bank
     - The attempt keeps the bank it bound to at its first beat for all its windows. The commit drains until its
       decision has been written to the output FIFO.
   * - deadline expiry
     - The deadline of an attempt starts when its last beat is taken, as a job's does. Every middle window of the
       attempt has written its carry by then, so the expiry ends the final window, and the attempt is decided as a
       timeout. A final window whose deadline expires while it is queued behind the attempt's previous window is
       returned as a timeout when the decoder has finished that window.
   * - reset
     - The attempt is discarded without a decision. Its beats of later rounds carry round indices other than 0 and are
       dropped up to and including the attempt's TLAST beat. A beat of round 0 that arrives after the reset starts a
       job that ends as one frame-error decision.
   * - output backpressure
     - Windows are decoded and carried as usual until the decoder holds a finished result that the decision unit
       cannot take. Ingest then stops at the first beat that needs a window buffer.
   * - overrun
     - As described above. The attempt is decided normally.

Statistics of sliding mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

The window counter counts every window that the decoder finishes decoding: every middle window (also when its attempt
is later closed as a frame error), and the final window of every attempt, and every job, whose decision has status
decoded. It counts when the decoder finishes the window, so a snapshot taken with an attempt in flight can include its
middle windows. A middle window handed to the decoder is always decoded to its end and counted, with its OSD pass,
also when its attempt is closed as a frame error before it finishes. The overrun counter counts overruns.

Ordered-statistics post-processor
---------------------------------

A frame that reaches its iteration cap without converging can be given a second chance by the ordered-statistics
post-processor (OSD). OSD looks, among the frame's least reliable columns, for a correction that reproduces the
frame's residual syndrome exactly. A frame is a job, or any window of a sliding attempt, middle windows included. OSD
is a property of the configuration bank: ``CFG_OSD.enable`` of the bank that the frame is bound to decides whether it
runs. With the enable clear (the reset value) the block behaves as described in the rest of this specification.
K resets to the smaller of 32 and K_MAX (32 at full size, 16 in the layout build and 6 in the reduced build) and L to
4, so a commit that sets only the enable after reset passes rule 9 in every build.

OSD runs on a frame with status decoded that did not converge, that is, whose iteration count is the cap and whose
check-only sweep after the cap did not find the syndrome reproduced. It never runs on a converged frame, a frame
decided at iteration zero, a frame-error job or a job returned as a timeout. It runs after the confidence pass, which
is unchanged.

Definition
~~~~~~~~~~

The inputs are the frame's final posteriors, its hard decision and its residual syndrome.

- Active columns are the lanes i < Z of the block-columns c < NB. Column c, lane i has the column index n = c Z + i.
- The key of column n is the magnitude ``|P_n|`` of its final posterior (0 to 127), and its hard decision e_n is the sign
  bit of P_n.
- The residual r has one bit per active check (block-row b < MB, lane i < Z): the detector bit of the check XOR the
  hard decisions e of the columns it connects to, over every valid slot of block-row b. It is the syndrome that the
  hard decision leaves unexplained. For a frame that did not converge it is not zero.

The candidate list S holds the first K' = min(K, NB Z) active columns in the order of ascending key, ties in the
order of ascending column index. S[j] is the candidate at list position j. H_S is the matrix of the MB Z active checks
by the K' candidates: entry (check, j) is 1 when check (b, l) is connected to column S[j] = (c, i), that is, when
block-row b < MB has a valid slot (c, s) with l = (i - s) mod Z. Slots of block-rows at or above MB take no part. Every block-column has at most one slot per block-row, so
a candidate's column of H_S has at most COL_WEIGHT_MAX ones.

Candidate j is a pivot when its column of H_S is not a sum of the columns of candidates 0 to j - 1. The pivots'
columns are independent and span the same space as all candidate columns.

- If r is not a sum of candidate columns, OSD fails. The frame keeps its result from belief propagation.
- Otherwise x0 is the one vector over the list positions with H_S x0 = r that is zero at every non-pivot position.

The combination sweep takes the first L' = min(L, number of non-pivots) non-pivots in list order, q_0 to q_{L'-1},
where L is ``CFG_OSD.order`` (0 to 4). For non-pivot q_a, d_a is the one vector with H_S d_a = 0 that is 1 at q_a and
zero at every other non-pivot. The sweep evaluates the solutions in this order:

1. x0,
2. x0 XOR d_a for a = 0 to L' - 1,
3. x0 XOR d_a XOR d_b for every pair a < b, in the order (0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3), skipping
   pairs with b >= L'.

The cost of a solution x is the sum of the keys of the candidates at the positions where x is 1 (0 to 8,191 with the
13-bit cost of the registers; it cannot exceed K_MAX x 127). The solution of least cost wins, and of equal costs the one
evaluated first. The winner x* solves the frame: its error estimate is the hard decision e XOR x* over the candidate
columns.

Result of a solved frame
~~~~~~~~~~~~~~~~~~~~~~~~

A solved frame keeps the confidence of its confidence pass (OSD changes no posterior) and its iteration count, and
reports converged 0. Its correction is the correction of the confidence pass XOR, for every loaded logical l (l below the number of
logicals), the parity of the candidates of x* that lie in the support of logical l. Correction bits of logicals that
are not loaded stay 0. For a middle window only candidates in the block-columns
set in ``CFG_COMMIT_MASK`` count, as in its confidence pass. The frame's OSD cost is the cost of x*. The decision beat
carries an OSD bit (bit 57).

In sliding-window mode the carry of a solved middle window is that of the corrected decision: every carried bit (see
Carry) is further XORed with the entry of H of its retained check for every candidate of x* whose block-column is set
in ``CFG_COMMIT_MASK``. The carry of a middle window on which OSD runs is written after OSD has ended, and each
carried block-row is written once, so the zero-syndrome flag of the next window covers the corrected rows. A failed
middle window carries its decision from belief propagation, as before.

Attempts and acceptance
~~~~~~~~~~~~~~~~~~~~~~~

A window is solved when OSD solved it. An attempt (or a job, which is an attempt of one window) that is decoded to
its end carries, besides the fields of the attempt result:

- converged: 1 when every window converged, as before,
- OSD bit: 1 when every window converged or was solved and at least one was solved,
- OSD cost: the largest OSD cost of its solved windows, 0 when none was solved. The cost is not in the decision beat.

A decoded attempt with converged 1 is judged exactly as before. One with the OSD bit set is accepted when
``CFG_OSD.accept`` is set, every corrected outcome bit selected by the check mask is zero, the confidence is greater
than or equal to ``CFG_OSD_LIMITS.threshold`` and the OSD cost is less than or equal to ``CFG_OSD_LIMITS.cost_limit``
(equality accepts for both). Every other attempt is rejected. A frame-error or timeout decision has the OSD bit 0.

OSD time
~~~~~~~~

OSD takes a fixed number of cycles for given NB and K, whatever the data:

    O(b) = 16 + NB + K + 2 ceil(K / 8)

cycles from the cycle in which OSD starts to the cycle in which its result is ready. OSD starts in the first cycle
in which both the confidence pass and the check-only sweep of the frame have ended. With its result the token is
loaded, or for a middle window the carry sweep is started. L does not enter it, because the sweep's
solutions are evaluated side by side. For a bank with ``CFG_OSD.enable`` set, the job bound J(b) of the admission rule
and the window time T(b) of the sliding-window mode are charged O(b) more:

    J_OSD(b) = J(b) + O(b),   T_OSD(b) = T(b) + O(b).

Every decision of such a bank is then within J_OSD(b) cycles of its last beat under the arrival rule, when J_OSD(b)
is at most DEADLINE(b). At full size (MB 8, NB 24, Z 64) with a cap of 32, K = 32 gives O(b) = 80 and J_OSD(b) =
420, within the reset DEADLINE of 432, and the sliding window time T_OSD(b) = 432 fits C = 7 rounds of 64 cycles.

.. list-table:: Largest K at full size (NB 24), reset DEADLINE of 432, one round every 64 cycles in sliding mode
   :header-rows: 1

   * - Setting
     - K allowed by the timing
     - largest K
   * - window mode, cap 32
     - 40
     - 32 (K_MAX)
   * - window mode, cap 31 or less
     - 48 or more
     - 32 (K_MAX)
   * - sliding mode, BPR 1, W 8, cap 32, C = 7
     - 40 (44 by the window time alone, 40 by the final window's deadline)
     - 32 (K_MAX)
   * - sliding mode, BPR 1, W 8, cap 32, C of 6 or less
     - none
     - none

With settings whose J_OSD(b) exceeds DEADLINE(b), OSD frames can reach their deadline during OSD and are then decided
as timeouts, as any job that runs past its deadline is. The commit check does not refuse such settings. In sliding
mode a middle window has no deadline, and a window time longer than C rounds causes overruns.

Events during OSD
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on a frame in OSD
   * - deadline expiry of a job or final window
     - OSD is abandoned at once, in whatever stage, and the frame is returned as a timeout within 8 cycles, as in
       decoding. As there, a result presented to the decision unit in the expiry cycle is a normal result. A middle
       window is never ended by expiry.
   * - ``CMD.flush``
     - No effect. A flush acts on the job that ingest is receiving, never on the decoder.
   * - reset
     - The frame is discarded with every other job in flight, as described under Reset.
   * - commit of a new bank, ``CTRL.enable`` cleared, ``CFG_OSD`` written
     - No effect. The frame keeps the bank it is bound to. A change of the OSD fields takes effect, through a commit,
       for frames bound afterwards.
   * - output backpressure
     - OSD runs to its end. Its result then waits for the decision unit like any other.

Statistics of OSD
~~~~~~~~~~~~~~~~~

The OSD run counter counts every frame whose OSD pass ends with a result (solved or failed), and the OSD solved
counter every such pass that solved its frame. They count in the cycle in which the pass ends, so a pass abandoned by
an expiry or a reset counts in neither. A pass whose result comes in the cycle in which its job expires is
abandoned too, and its frame leaves as a timeout. The OSD accept counter counts decisions that leave on ``m_axis`` with accept
1 and converged 0. Two histograms of 16 bins count the decisions that leave with status decoded, the OSD bit set,
every masked corrected outcome bit zero and no rejection by the erasure limit: the OSD confidence histogram by confidence / 8, the OSD cost histogram by
min(cost / 16, 15). They follow the snapshot, clear and timing rules of the other counters and the existing
histogram, which is unchanged.

Erasure-aware priors
--------------------

A leaked qubit returns a random measurement and gives its data a random Pauli, so every error mechanism at that place
and round is in error with probability about one half. The readout front end flags leakage, and the aggregator sends
the flags with the job as flag beats. The erasure-aware priors replace the prior of every flagged column of the job by
a programmable erasure prior, so that belief propagation does not trust it and the confidence of a logical whose
support crosses it falls. The feature is a property of the configuration bank: ``CFG_ERASURE.flag_beats``
(FB) of the bank that a job or attempt is bound to decides how it is framed. With FB = 0 (the reset value) the block
behaves as described in the rest of this specification, and the erasure sources, the erasure prior and the erasure
limit of the bank are ignored.

Framing with flag beats
~~~~~~~~~~~~~~~~~~~~~~~

With FB > 0 every round is BPR detector beats followed by FB flag beats, and a job is ROUNDS x (BPR + FB) beats. Beat
p of round t (p counting from 0 within the round) is a detector beat that carries block-row t x BPR + p when p < BPR,
and a flag beat that carries flag word t x FB + (p - BPR) of the window otherwise. Beats are told apart by their
position alone, so TUSER and the ports are unchanged. Lane i of a flag word is ``TDATA`` bit i, and bits at and above
Z are ignored. TLAST must be set on the job's last beat, which is the last flag beat of its last round, and the
outcome word is read from that beat.

Flag beats are not XORed with the previous round and do not enter the zero-syndrome flag. A detector beat of round
n >= 1 is XORed with the detector beat at the same position of round n - 1. The round index rule applies to every beat
of a round, flag beats included, and every framing rule of the framing table counts flag beats like detector beats:
in rules d, e and good, beat MB-1 reads as the job's last beat ROUNDS x (BPR + FB) - 1. Decision latency counts from
the acceptance of the TLAST beat, a flag beat, and J(b), the admission rule, DEADLINE and the arrival rule are
unchanged. At BPR 1 and FB 3 an eight-round job is 32 beats, and at BPR 8 a one-round job carries up to 24 flag words
in 32 beats, within a round of 64 cycles.

The beats of round 0 of an attempt all carry round index 0, flag beats included. A beat of round 0 that is still
arriving after a reset therefore finds ingest idle and starts a job, and that job is closed as one frame-error
decision when the first beat of round 1 arrives with index 1 (rule b), or by rule d or e. The detector beats of
round 0 already behave this way at BPR > 1. After a flush, ingest is in discard with the flushed job as the last job
started, so the remaining beats of round 0 carry the same tag and are dropped, and the flush's own decision is the
only one.

Sources and priors
~~~~~~~~~~~~~~~~~~

A window holds FW_MAX = NB_MAX flag words (24 at full size), and the commit check asks ROUNDS x FB <= FW_MAX. Every
block-column c of a bank has an erasure source, ``CFG_ERASURE_SOURCE_c``: an enable and a flag word index. Lane i of
block-column c is erased when its source is enabled and lane i of the source word is set. An erased column is an
erased lane i < Z of a block-column c < NB. The mapping is lane-aligned, so the aggregator orders each flag word like
the columns it erases. For the space-time test codes the data columns of a round take the flags of that round's data
qubits, and its measurement columns those of its ancillas. One source per block-column describes a phenomenological
noise model exactly. A circuit-level code whose column merges mechanisms from several places and rounds is
approximated by the flag of one of them.

At initialization every erased column takes ``CFG_ERASURE.prior`` (0 to 127) as its prior in place of the LLR table's
value, and every other column keeps the table's value. Everything else that reads a prior, the iteration-zero rule
included, reads the value after this replacement. A window with an erased column is never decided at iteration zero,
because an erased column at prior 0 says nothing about its data. It runs iteration 1, and a window with a zero
syndrome converges there with its confidence from the confidence pass. Initialization keeps its length, so J(b), the
window time and every cycle count of this specification are the same with the feature on or off.

Erased-column count and acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The erased-column count of a window is the number of its erased columns in the block-columns set in
``CFG_COMMIT_MASK`` for a middle window, and in every block-column for a final window or a job, so each column of an
attempt's rounds is counted once. The count of an attempt is the sum over its windows, saturating at 65,535.

A decoded attempt whose count is greater than ``CFG_ERASURE.limit`` is rejected, whatever belief propagation or OSD
found, and every other decision field keeps its value. Otherwise the accept rules above apply unchanged. The reset
limit of 65,535 rejects nothing, because the count saturates there. The decision beat's erased bit (bit 58) is set for
a decision with status decoded whose count is at least 1. A frame-error or timeout decision has the erased bit 0.

Sliding-window mode
~~~~~~~~~~~~~~~~~~~

Each window's flag words are those of its own rounds. Window 0 receives all of them from its flag beats. A later
window takes words 0 to (W - C) x FB - 1, those of its retained rounds, from words C x FB to W x FB - 1 of the window
before it, and its new rounds' flag beats carry words (W - C) x FB to W x FB - 1. An erased column of a retained round
is therefore erased in every window that holds the round, and counted only in the window that commits it or in the
final window. The retained words are copied in (W - C) x FB cycles (at most 21 at full size) from the acceptance of
the beat that ends the window before, and a beat that ends a window waits until its copy has ended. Under the arrival
rule the window time is far longer than the copy, so the copy adds no cycle and the window time and the overrun rule
are unchanged. A beat that waits for the copy alone is not an overrun.

Statistics of erasures
~~~~~~~~~~~~~~~~~~~~~~

Three counters count decisions as they leave on ``m_axis``: the erased counter those with the erased bit set, the
erased accept counter those with the erased bit and accept set, and the limit-reject counter those with status decoded
whose count is greater than the limit. The erased-count histogram has 16 bins of min(count / 2^s, 15), where s is
``CFG_ERASURE.bin_shift`` (0 to 7) of the decision's bank, and counts the
decisions that leave with status decoded and every masked corrected outcome bit zero, whatever the limit decided, so
that the limit can be chosen from it. A decision rejected by the limit enters neither the confidence histogram nor
the OSD histograms, so each of those still shows the acceptance that its own threshold gives. The counters and the
histogram follow the snapshot, clear and timing rules of the other statistics.

Detector-error-model columns
----------------------------

A circuit-level detector error model has error mechanisms whose detector sets do not follow the quasi-cyclic
structure of the code, such as correlated faults on chosen qubit pairs, hook errors and the mechanisms of a window's
boundary rounds, each with a rate of its own. Such a mechanism cannot be a circulant. The block can add up to Z_MAX
of them (64 at full size), the DEM columns, to the loaded code. They are decoded in the same layered schedule as the
circulant columns and take part in convergence, the confidence pass, the post-processor, the sliding-window mode and
the erasure-aware priors. The feature is a property of the configuration bank: ``CFG_DEM.nx`` (NX) of the bank that
a job or attempt is bound to decides whether it has DEM columns. With NX = 0 (the reset value) the block has no DEM
column and ignores every DEM field of the bank except the permutation slot enables, which keep their slot positions
empty. With every enable clear as well (their reset value) it behaves as described in the rest of this
specification, cycle for cycle.

The design of this release implements the feature, and its ID register reads 0x494D4205.

DEM columns and permutation slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DEM columns are the lanes of one more block-column, the DEM block-column, which follows the NB circulant
block-columns. DEM column j is its lane j and is active when j < NX. The active lanes of the DEM block-column are set
by NX alone, not by Z, in every part of the decoder, so a code of lifting size 12 can still carry up to Z_MAX DEM
columns. The rule that lanes at and above Z take no part applies to checks and to circulant block-columns. The column
index of DEM column j is NB x Z + j, after every circulant column.

DEM columns are connected to checks through permutation slots. Slot positions SLOTS - 2 and SLOTS - 1 of every
block-row (10 and 11 at full size, 2 and 3 in the reduced build) are permutation slot positions 0 and 1 of that
block-row. A position whose ``CFG_PERM_r_k.enable`` is set is never a circulant slot, whatever NX holds, and its
``CFG_SLOT_r_s`` register is ignored. With NX > 0 it holds permutation slot k of block-row r, and with NX = 0 it is
empty. A position whose enable is clear is a circulant slot, as before. An enabled position therefore never brings
back a stale circulant when NX is set to 0. A
permutation slot has a setting of the permutation network below and a lane mask of Z_MAX bits. It connects check lane
i of its block-row to DEM column pi(i) exactly when i < Z and mask bit i is set, where pi is the permutation that its
setting gives. Such a connection is an edge of the code like the edge of a circulant, and a row that uses permutation slots
has that many fewer circulant slots.

Because pi is a permutation, one permutation slot connects a DEM column to at most one check of its block-row. A DEM
column can have two edges in one block-row, to two different checks through the two permutation slots, and a check
has at most two DEM edges, one per permutation slot. A DEM column has at most COL_WEIGHT_MAX = 6 edges in all. A
column of weight 0 is allowed and keeps its prior.

Permutation network
~~~~~~~~~~~~~~~~~~~

The network is a Benes network over N = 2^n lanes, where N is the smallest power of two at or above Z_MAX (64, 16
and 4 in the full, layout and reduced builds). It has S = 2n - 1 stages of N/2 two-by-two switches, so a setting has
S x N/2 bits (352, 56 and 6).

- Stage s (0 <= s < S) pairs the lanes that differ only in bit d(s) = min(s, 2n - 2 - s). The stages therefore pair
  bits 0, 1, ..., n - 1, ..., 1, 0, and the outer stages pair adjacent lanes.
- Switch k of stage s (0 <= k < N/2) joins lane a = ((k >> d) << (d + 1)) | (k mod 2^d) and lane a + 2^d, where
  d = d(s). Its setting bit is bit s x N/2 + k of the setting. A set bit exchanges the values of the two lanes, and a
  clear bit passes them straight.
- The forward network passes stages 0, 1, ..., S - 1 in that order. Its input lane j carries DEM column j, and its
  output lane i goes to check lane i. Input lanes at and above Z_MAX, which exist only when Z_MAX is not a power of
  two, carry 0, and output lanes at and above Z_MAX are dropped. pi(i) is the input lane whose value reaches output
  lane i.
- The inverse network passes the same switches with the same setting in the order S - 1, ..., 1, 0. The value that
  enters it at lane i leaves at lane pi(i), so it carries a value of check lane i back to DEM column pi(i).

Every setting gives a permutation, so every setting is legal. The forward network delivers some DEM lane to every
check lane. A check lane whose mask bit is clear, or that is at or above Z, is an unconnected input: it takes no part
in the check, the convergence parity, the check-only sweep, the residual or the carry, whatever the network delivers
there, and the inverse network receives 0 from it. Commit rule 11 makes sure that a connected check lane never
receives an inactive DEM column (j >= NX). An inactive DEM column therefore never takes part in decoding, and its
posterior is not observable.

Software computes a setting and a mask from the list of (check lane, DEM column) pairs of a permutation slot. The
routing routine ``imb_dem_route`` of sw/imb_dem_route.h does so for any list in which the check lanes are distinct
and the DEM columns are distinct, and ``imb_dem_split_row`` splits the DEM edges of one block-row into the two
permutation slots.

Decoding
~~~~~~~~

A job or window with NX > 0 is decoded as the architecture manual describes for DEM columns. The rules that a user
can observe are these.

- Priors. DEM column j takes its prior from the DEM word of the LLR table (``0x1800 + lane``), or the erasure prior
  when it is erased.
- Iteration zero. A window is decided at iteration zero only when its zero-syndrome flag is set, every prior in use
  (Decision stream) is non-negative and it has no erased column, DEM columns included.
- Convergence. A converged window's hard decision, DEM columns included, reproduces its syndrome over every edge of
  the code, DEM edges included.
- Confidence pass. The pass takes the DEM block-column after the NB circulant block-columns, with the DEM word of the
  support table (``0x3000 + 8 l + 4 h``). Its lanes j < NX count for every logical whose support holds them, lanes
  at and above Z included. For a middle window only the DEM columns set in ``CFG_DEM_COMMIT_MASK`` count, as only the
  circulant block-columns set in ``CFG_COMMIT_MASK`` do.
- Post-processor. Active columns include the active DEM columns, with their column indices, so K' = min(K, NB x Z +
  NX) and the key order breaks ties between a DEM column and a circulant column in favour of the circulant column.
  Entry (check, j) of H_S for a DEM candidate S[j] = NB x Z + m is 1 when check (b, l), b < MB, is connected to DEM
  column m through an enabled permutation slot of block-row b. The residual counts every edge of the code, DEM edges
  included. In the correction, a DEM candidate counts for logical l when its lane is set in the DEM support word of l,
  and for a middle window only when its bit of ``CFG_DEM_COMMIT_MASK`` is set.
- Carry. The carried bit of retained block-row r, lane i, is further XORed with the hard decision of DEM column
  pi_k(i) for every enabled permutation slot k of block-row r that connects lane i to a DEM column whose bit of
  ``CFG_DEM_COMMIT_MASK`` is set. The carry patch of a solved middle window adds, the same way, every DEM candidate of
  x* whose commit mask bit is set.

Slot positions of block-rows at or above MB take no part, so stale permutation slots in them change nothing. With
NX = 0 no slot position is a permutation slot, and an enabled position is empty.

Sliding-window mode and erasures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CFG_DEM_COMMIT_MASK`` has one bit per DEM column. A middle window commits the DEM columns whose bits are set, in
the same way as it commits the block-columns set in ``CFG_COMMIT_MASK``: its confidence, its logical parities, its
OSD correction and its erased-column count take them, and the carry removes their syndrome from the retained rows.
With the sliding enable set, commit rule 13 asks that every DEM column with an edge in a block-row below C x BPR is
committed. Bits at and above NX are ignored.

``CFG_DEM_SOURCE`` is the erasure source of the DEM block-column: an enable and a flag word index, as for a circulant
block-column. With FB > 0 and NX > 0, DEM column j < NX is erased when the source is enabled and bit j of the source
flag word is set. Flag word bits at and above Z are ignored for circulant block-columns only. The DEM block-column
reads every bit below NX, so a DEM column at a lane at or above Z can be erased. An aggregator that leaves flag bits
at and above Z set must therefore give the DEM block-column a flag word of its own, whose bits below NX are the flags
of the DEM columns. Erased DEM columns take the erasure
prior and are counted like erased circulant columns: in a middle window those whose commit mask bit is set, in a final
window or a job all of them. Commit rule 10 also asks, with NX > 0 and the DEM source enabled, that it names a flag
word below ROUNDS x FB.

Timing
~~~~~~

With NX > 0 the DEM word is one more block-column for every pass that walks the block-columns: the initialization,
the confidence pass, which also holds the first walk of the post-processor's selection, and the selection's second
walk. Every formula of this specification then takes NB + 1 in place of NB:

    J(b) = 18 + 2 NB + (cap + 1) max(MB, D) + 3 D,   O(b) = 17 + NB + K + 2 ceil(K / 8),   T(b) = J(b) + MB + D.

At full size with a cap of 32, J(b) = 342 and T(b) = 354. With K = 32, O(b) = 81, J_OSD(b) = 423, within the reset
DEADLINE of 432, and the sliding window time T_OSD(b) = 435 fits C = 7 rounds of 64 cycles. K up to 39 fits the
reset DEADLINE at a cap of 32 in window mode and in sliding mode with C = 7, so K_MAX is allowed in both. In sliding
mode at full size T(b) = 98 + 8 cap, so the largest iteration cap at one round every 64 cycles is 3, 11, 19 and 27
for C = 2 to 5, one less than without DEM columns, and 32 for C of 6 or more. With NX = 0 every formula and cycle
count of this specification is unchanged.

The commit check takes MB_MAX + 3 cycles with NX = 0, as before, and 2 MB_MAX + 4 cycles (20 at full size) when the
shadow bank's NX is greater than 0, because it derives the DEM edges one permutation slot a cycle. Once a DEM word
of the LLR or support table has been written over APB since reset, every later copy also copies the DEM words of
both tables, whatever NX holds, and needs 2 NB_MAX + 4 cycles (52 at full size) on idle tables. A good commit with
NX > 0, no job in flight and idle tables is then busy for 2 MB_MAX + 2 NB_MAX + 8 cycles (72 at full size). Until
such a write, the copy leaves the DEM words out and keeps its length, so the timing of software that never uses the
feature is unchanged. DEM words that were never written hold unknown content, as every table word does at power-up,
and a bank with NX > 0 must have its DEM words written before it is committed.

Events
~~~~~~

Timeouts, flushes, resets, output backpressure and code switches act on a job or attempt with DEM columns exactly as
on any other. A commit that changes NX, an enable, a setting or a mask never reaches a job in flight, which keeps the
bank it is bound to. Writing NX = 0 and committing switches the feature off, whatever the permutation slots hold,
because rules 11 to 13 are not checked with NX = 0.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Unused bits read 0 and ignore writes. Byte strobes are
honoured. ``prdata_o``, ``pready_o`` and ``pslverr_o`` are flops.

.. list-table:: Wait states
   :header-rows: 1

   * - Access
     - Wait states
   * - write below 0x100, write to the configuration flop fields (0x100 to 0x3FF, 0x800 to 0xBFF)
     - none
   * - read below 0x100 or from 0x400 to 0x47C (control, status, interrupt and statistics registers)
     - one; the read data is registered in the first cycle of the access phase
   * - read of the configuration flop fields
     - none
   * - an access refused with ``pslverr_o`` below 0x100
     - the same as an accepted access of that kind
   * - an access refused with ``pslverr_o`` from 0x100 up (unmapped, misaligned, or a write while a commit is busy),
       except from 0x400 to 0x47F
     - none
   * - LLR and support tables
     - at least one, and more while the decoder uses the table RAM (at most one initialization or confidence pass,
       30 cycles, or 31 when the pass reads the DEM word)

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x494D4205
     - block identifier and version (0x494D4201 in release 1.0, 0x494D4202 with the sliding-window mode, 0x494D4203
       with the ordered-statistics post-processor and without the erasure-aware priors, 0x494D4204 with the
       erasure-aware priors and without the DEM columns)
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 enable
   * - 0x008
     - CMD
     - WO
     - 0
     - bit 0 commit, bit 1 flush, bit 2 statistics snapshot, bit 3 statistics clear, reads 0
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 configured, bit 1 commit_busy, bit 2 active bank, bit 3 job open, bit 4 decoder busy (OSD included)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 commit done, bit 1 commit error, bit 2 frame error, bit 3 tag gap, bit 4 timeout, bit 5 overrun
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - bits 5:0 enable the matching IRQ_STATUS bits
   * - 0x018
     - COMMIT_ERROR
     - RO
     - 0
     - bits 13:0 rules failed by the latest commit check, 0 after a good commit
   * - 0x020 to 0x034
     - STAT_*
     - RO
     - 0
     - snapshot of decisions, accepts, converged, frame errors, timeouts, tag gaps
   * - 0x040 to 0x07C
     - HIST_0 to HIST_15
     - RO
     - 0
     - snapshot of the confidence histogram bins
   * - 0x084
     - STAT_WINDOWS
     - RO
     - 0
     - snapshot of the window counter
   * - 0x088
     - STAT_OVERRUNS
     - RO
     - 0
     - snapshot of the overrun counter
   * - 0x08C, 0x090, 0x094
     - STAT_OSD_RUNS, STAT_OSD_SOLVED, STAT_OSD_ACCEPTS
     - RO
     - 0
     - snapshots of the OSD run, solved and accept counters
   * - 0x098, 0x09C, 0x0A0
     - STAT_ERASED, STAT_ERASED_ACCEPTS, STAT_LIMIT_REJECTS
     - RO
     - 0
     - snapshots of the erased, erased accept and limit-reject counters
   * - 0x0C0 to 0x0FC
     - ERASED_HIST_0 to ERASED_HIST_15
     - RO
     - 0
     - snapshot of the erased-count histogram bins
   * - 0x400 to 0x43C
     - OSD_CONF_HIST_0 to OSD_CONF_HIST_15
     - RO
     - 0
     - snapshot of the OSD confidence histogram bins
   * - 0x440 to 0x47C
     - OSD_COST_HIST_0 to OSD_COST_HIST_15
     - RO
     - 0
     - snapshot of the OSD cost histogram bins
   * - 0x100
     - CFG_GEOMETRY
     - RW
     - 0
     - bits 3:0 MB, 8:4 NB, 15:9 Z, 19:16 ROUNDS, 23:20 BPR
   * - 0x104
     - CFG_DECODE
     - RW
     - 0x0000_200E
     - bits 4:0 normalization factor in sixteenths, 13:8 iteration cap, 20:16 number of logicals
   * - 0x108
     - CFG_THRESHOLD
     - RW
     - 0
     - bits 6:0 confidence threshold, 31:16 check mask
   * - 0x10C
     - CFG_DEADLINE
     - RW
     - 432
     - bits 11:0 deadline in cycles
   * - 0x114
     - CFG_SLIDING
     - RW
     - 0
     - bit 0 sliding-window enable, bits 7:4 commit rounds C
   * - 0x118
     - CFG_COMMIT_MASK
     - RW
     - 0
     - bits 23:0, bit c set when block-column c is committed by a middle window
   * - 0x11C
     - CFG_OSD
     - RW
     - 0x0004_2000 (full), 0x0004_1000 (layout), 0x0004_0600 (reduced)
     - bit 0 OSD enable, bit 1 OSD accept enable, bits 13:8 K, bits 18:16 order L
   * - 0x120
     - CFG_OSD_LIMITS
     - RW
     - 0x1FFF_0000
     - bits 6:0 OSD confidence threshold, bits 28:16 OSD cost limit
   * - 0x124
     - CFG_ERASURE
     - RW
     - 0xFFFF_0000
     - bits 4:0 flag beats per round FB, bits 7:5 histogram bin shift s, bits 14:8 erasure prior, bits 31:16 erasure
       limit
   * - 0x12C
     - CFG_DEM
     - RW
     - 0
     - bits 6:0 number of DEM columns NX (detector-error-model columns)
   * - 0x130
     - CFG_DEM_SOURCE
     - RW
     - 0
     - erasure source of the DEM block-column: bit 0 enable, bits 12:8 flag word index
   * - 0x134, 0x138
     - CFG_DEM_COMMIT_MASK_h
     - RW
     - 0
     - bit b set when DEM column 32 h + b is committed by a middle window
   * - 0x140 + 4 i
     - CFG_OUTCOME_MAP_i
     - RW
     - 1 << i
     - bits 15:0, bit j set when correction bit j flips outcome bit i
   * - 0x180 + 4 c
     - CFG_ERASURE_SOURCE_c
     - RW
     - 0
     - erasure source of block-column c: bit 0 enable, bits 12:8 flag word index
   * - 0x200 + 4 (16 r + s)
     - CFG_SLOT_r_s
     - RW
     - 0
     - slot s of block-row r: bits 5:0 shift, 12:8 block-column, 16 valid
   * - 0x800 + 128 r + 64 k
     - CFG_PERM_r_k
     - RW
     - 0
     - permutation slot position k of block-row r: bit 0 enable
   * - 0x800 + 128 r + 64 k + 4 + 4 h
     - CFG_PERM_MASK_r_k_h
     - RW
     - 0
     - lane mask, bit b is check lane 32 h + b
   * - 0x800 + 128 r + 64 k + 12 + 4 t
     - CFG_PERM_SETTING_r_k_t
     - RW
     - 0
     - network setting, bit b is setting bit 32 t + b (t from 0 to 10)
   * - 0x1000 + 64 c + lane
     - LLR table
     - RW
     - none
     - prior of lane ``lane`` of block-column c, one signed byte per lane, four lanes a word
   * - 0x2000 + 128 c + 8 l + 4 h
     - support table
     - RW
     - none
     - logical l over block-column c, bit b of the word is lane 32 h + b
   * - 0x1800 + lane
     - LLR table, DEM word
     - RW
     - none
     - prior of DEM column ``lane``, one signed byte per lane, four lanes a word
   * - 0x3000 + 8 l + 4 h
     - support table, DEM word
     - RW
     - none
     - logical l over the DEM block-column, bit b of the word is DEM column 32 h + b

Addresses 0x100 to 0x3FF, 0x800 to 0xBFF and from 0x1000 up address the shadow configuration bank. The OSD histograms
at 0x400 to 0x47C are unbanked statistics registers. Every access from 0x400 to 0x47F, misaligned ones included,
behaves for wait states and error responses exactly as an access below 0x100. Addresses 0x480 to 0x7FF and 0xC00 to
0xFFF are unmapped. The permutation slot registers of block-rows at and above MB_MAX (rows 3 to 7 in the reduced
build) are unmapped, like their slot registers. Words 14 and 15 of a permutation slot's 64 bytes, setting words past
the last setting bit of the build, and the bits of a setting word past that bit read 0 and ignore writes, as do mask
and DEM commit mask bits at and above Z_MAX. In the table space from 0x1000 to 0x3FFF, the LLR words of block-columns
c < NB_MAX and of the DEM word (0x1800) are mapped at word offsets below Z_MAX / 4, and the support words of
block-columns c < NB_MAX and of the DEM word (0x3000) at halves h below Z_MAX / 32, both rounded up. Every other
address from 0x1000 to 0x3FFF is unmapped. Slots SLOTS to 15 of a block-row read 0 and ignore writes. Erasure sources
of block-columns at or above NB_MAX (c of 6 and up in the reduced build) read 0 and ignore writes. Addresses 0x0A4 to
0x0BC and 0x1E0 to 0x1FC are unmapped. A C header for software (sw/imb_regs.h) carries the same map.

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE, registered. IRQ_STATUS bits are set by their events and cleared by
writing 1. Frame error is set when ingest closes a job as a frame error, by a framing rule or by ``CMD.flush``, tag
gap when ingest detects it, timeout when a timeout decision leaves on ``m_axis``, commit done when a good commit ends,
commit error when a commit check fails, and overrun as the sliding-window mode describes.

Commands written to CMD act in the cycle after the APB access completes, which is the setup phase of a back-to-back
access, and that access already sees them: a configuration write or a second commit right behind a commit is refused.
``irq_o`` follows its IRQ_STATUS bit one cycle later. A read that follows a command write already sees the command's effect, because local read data is
registered in the access phase, not in the setup phase.

The reset value of the normalization factor is 14/16. At 12/16 the fixed-point decoder misses the 10% agreement
with floating point on the bivariate-bicycle test code (``make compare``), because truncation weakens small messages.

Error responses
~~~~~~~~~~~~~~~

``pslverr_o`` is asserted, and the access changes nothing, for an address outside the map, an address that is not
word-aligned, a write to a read-only
register, any configuration write while a commit is busy, and a write to CMD with the commit bit set while a commit
is busy (none of that write's bits act then). Reads of unmapped addresses return 0.

Configuration banks and commit
------------------------------

Two complete configuration banks are held. One is active and serves every job bound to it. The other is the shadow,
which software edits through the configuration addresses. After reset bank 0 is active, no bank is valid, and
``STATUS.configured`` is 0. Writing ``CMD.commit`` starts a commit:

1. ``STATUS.commit_busy`` is set, COMMIT_ERROR is cleared and the shadow bank is checked against the rules below.
   When the check ends, COMMIT_ERROR takes the set of failed rules, which is empty for a good commit. A failed check
   also sets ``IRQ_STATUS.commit_error`` and ends the commit with the active bank unchanged. COMMIT_ERROR keeps its
   value until the next commit starts.
2. The shadow bank becomes active in the cycle after the check passes, and ``STATUS.configured`` is set. A job whose
   first beat is taken by ingest in a later cycle binds to the new bank. Jobs already bound keep the old bank.
3. The commit waits until every job bound to the old bank has been decided, that is, until its decision beat has
   been written to the output FIFO, which happens in the cycle the decision unit takes the decoder's result.
4. The new active bank is copied into the old one: the register fields in one cycle, then the 48 table rows (24 of the
   LLR table and 24 of the support table, read and written in idle RAM cycles). The shadow then equals the active
   configuration again, so software can edit it field by field.
5. ``STATUS.commit_busy`` clears and ``IRQ_STATUS.commit_done`` is set.

The commit check takes MB_MAX + 3 cycles, so a good commit makes the new bank active MB_MAX + 4 cycles (12 at full
size) after the CMD write completes. These are the times with NX = 0, and Detector-error-model columns (Timing) gives
those with NX > 0. The copy needs 2 NB_MAX + 2 cycles (50 at full size) when the table RAMs are otherwise idle. Every
cycle in which the decoder reads a table, and every APB table read served during the copy, delays it by one. A good
commit with no job in flight and idle tables is busy for MB_MAX + 2 NB_MAX + 5 cycles (61 at full size). Counted from
the cycle w in which the CMD write completes, a change made n cycles after it (the new bank, or COMMIT_ERROR of a
failed check, with n = MB_MAX + 4) is seen by a read whose access phase starts in cycle w + n + 1, and a commit busy
for m cycles refuses a configuration write whose setup phase is in cycle w + m + 1 or earlier. The counts with NX > 0
and with the DEM words written (Detector-error-model columns, Timing) are counted the same way. While a commit is
busy, configuration writes and a second commit are refused with ``pslverr_o``. Configuration reads are served and
return the shadow bank, which during the copy may be partly updated. Control, status, interrupt and statistics
registers are never locked.

.. list-table:: Commit rules
   :header-rows: 1

   * - COMMIT_ERROR bit
     - Rule
   * - 0
     - 1 <= MB <= MB_MAX, 1 <= NB <= NB_MAX, 2 <= Z <= Z_MAX
   * - 1
     - ROUNDS >= 1, BPR >= 1, ROUNDS x BPR = MB
   * - 2
     - every valid slot of a block-row below MB names a block-column below NB
   * - 3
     - the valid slots of one block-row name distinct block-columns
   * - 4
     - every valid slot's shift is below Z
   * - 5
     - every block-column is named by at most 6 valid slots of block-rows below MB
   * - 6
     - 1 <= iteration cap <= 32
   * - 7
     - 1 <= normalization factor <= 16, number of logicals <= 16
   * - 8
     - with ``CFG_SLIDING.enable`` set: ROUNDS >= 2, 1 <= C < ROUNDS, and every block-column named by a valid slot of
       a block-row below C x BPR is set in ``CFG_COMMIT_MASK``
   * - 9
     - with ``CFG_OSD.enable`` set: 1 <= K <= K_MAX and L <= 4
   * - 10
     - with FB > 0: ROUNDS x FB <= FW_MAX, every enabled erasure source of a block-column below NB names a flag
       word below ROUNDS x FB, and with NX > 0 an enabled ``CFG_DEM_SOURCE`` names a flag word below ROUNDS x FB
   * - 11
     - with NX > 0: NX <= Z_MAX, and every enabled permutation slot of a block-row below MB has its mask bits at and
       above Z clear and connects only DEM columns below NX
   * - 12
     - with NX > 0: no check of a block-row below MB is connected to one DEM column through both permutation slots,
       and every DEM column (every lane below Z_MAX) has at most 6 edges in block-rows below MB
   * - 13
     - with NX > 0 and ``CFG_SLIDING.enable`` set: every DEM column below NX with an edge in a block-row below
       min(C x BPR, MB) is set in ``CFG_DEM_COMMIT_MASK``

Each rule is checked on its own, so one refused commit can set several bits. Rule 9 is not checked with the OSD
enable clear. Rule 10 is not checked with FB = 0, whatever the sources hold, so writing FB = 0 alone
switches the feature off, and it ignores the sources of block-columns at or above NB. Rules 2 to 5 look at block-rows below
MB only, so slots of block-rows at or above MB never refuse a commit. The column-weight rule counts every
block-column named by a valid slot of a block-row below MB, including block-columns at or above NB. Rule 8 is not
checked with the sliding enable clear, whatever C and the mask hold. It looks at the block-rows below C x BPR (below
MB_MAX when that is larger than MB, which rule 1 then refuses), and a slot whose block-column is at or above NB fails
rule 2 and needs no mask bit. Bits of ``CFG_COMMIT_MASK`` at or above NB are ignored.

Rules 11 to 13 are not checked with NX = 0, whatever the permutation slots hold, so writing NX = 0 alone switches the
DEM columns off. With NX > 0 they look at the enabled permutation slots of block-rows below MB only. Rules 2 to 5
and 8 ignore every slot position whose permutation enable is set, whatever NX holds. A DEM column at or above NX that is connected fails rule
11 and counts in rule 12, and needs no bit of ``CFG_DEM_COMMIT_MASK``. Rule 12 allows a DEM column of weight 0.

Control commands
----------------

``CTRL.enable`` is sampled when a job would start. Clearing it lets a job already open run to its end, and no new job
starts until it is set again. ``CMD.flush`` closes a partly received job at once as a frame error with outcome 0 and
puts ingest in discard, with the flushed job as the last job started. No beat is taken from the input slice in the
cycle in which the flush acts. The flush does not empty the slice, so beats of the flushed job still held there, or
still arriving, are dropped up to its TLAST beat, and a round-0 beat with a new tag starts the next job. Without the
discard, a held round-0 beat of the flushed job would start a second job with the same tag. A flush with no job open
ends discard and has no other effect.

Statistics
----------

Live counters count decisions as they leave on ``m_axis``: every decision, accepted decisions, converged decisions,
frame-error decisions and timeout decisions. The tag-gap counter counts when ingest flags a gap. The window and
overrun counters are described with the sliding-window mode, the OSD counters and histograms with the
ordered-statistics post-processor, and the erasure counters and histogram with the erasure-aware priors. The histogram has 16
bins of confidence / 8 and counts the decisions whose acceptance rests on the threshold alone (status decoded,
converged, every masked check zero, not rejected by the erasure limit). Counters are 32 bits and saturate.

``CMD.snapshot`` copies every live counter into the STAT and HIST registers in one cycle, so software reads a
consistent set. An event in the snapshot cycle is counted in the live counter but is not in that snapshot. A decision
counts in the live counters in the cycle after the one in which it leaves on ``m_axis``, so a snapshot that acts in
that cycle does not include it, and a clear that acts in that cycle loses it.
``CMD.clear`` zeroes the live counters, and an event in the clear cycle is lost. A write with both bits snapshots
first. Reset zeroes live counters and snapshots.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB table access and a decoder table read in the same cycle
     - The decoder wins. The APB access waits with ``pready_o`` low and completes in the next idle RAM cycle.
   * - APB table access and the commit copy
     - A table write is refused while a commit is busy. A read is served before the copy's next RAM cycle, which
       delays the copy by one cycle.
   * - Commit taking effect and a job's first beat taken in the same cycle
     - The job binds to the bank that was active in that cycle, which is the old bank.
   * - Flush and a beat at the head of the input slice in the same cycle
     - The flush acts and the beat stays in the slice, to be taken later under the discard rule.
   * - Flush and TLAST
     - A TLAST beat taken before the flush cycle closes its job normally, and the flush then finds no open job.
   * - Deadline expiry and job completion
     - A result presented in the expiry cycle is a normal result. A job still running after it is returned as a
       timeout.
   * - Snapshot or clear and a counter event
     - The event is in the live counter but not in the snapshot. A clear in the same cycle loses the event.
   * - Commit write while a commit is busy
     - Refused with ``pslverr_o``, nothing in that write acts.
   * - IRQ_STATUS write-1-to-clear and a new event on that bit
     - The event wins and the bit stays set.
   * - Carry write and a beat of the next window written into the same window buffer
     - Both are written. They always address different block-rows.
   * - The decoder finishing window j - 1 and the ending beat of window j waiting at the head of the input slice
     - The beat is taken in a later cycle. If it waited at least one cycle it is an overrun.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. Reset empties the input slice, the window buffers, the
decoder and the output FIFO, discards any job in flight and any beat held in the slice without a decision, clears all
control state, statistics and interrupts, and returns every register to its reset value with both banks invalid.
While ``rst_ni`` is low, ``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``pready_o`` are low, so no port accepts a
transfer. The first cycle after reset accepts an APB access normally. The syndrome stream is accepted from the cycle
after the one in which ``STATUS.configured`` first reads 1.

The table RAM contents are not reset and are kept across a reset, except that a reset asserted during a table write
or a commit's copy can leave any table word of either bank unknown, so software then writes the tables again.

The stream and APB peers are reset with the block. Where a peer keeps running through a reset of the block alone,
``rst_ni`` must be asserted from a flop on ``clk_i``, because an assertion between clock edges changes the outputs in
mid-cycle.
