Adaptation engine
=================

The adaptation engine learns each antenna's predistorter from the capture
buffer. One engine serves every antenna in turn. After a finished capture
it aligns the observation to the actuator output, accumulates the
indirect-learning normal equations, solves them, turns the coefficients
into LUT contents, writes the idle bank and requests a bank flip. The
next capture of the antenna evaluates the update, and the controller
either goes on or rolls back.

The engine sits in ``hdfe_adapt_engine``, which holds the units below and
the engine registers. It is reset by ``rst_n`` and by the engine soft
reset, and it takes nothing from a path whose soft reset is asserted.

.. list-table::
   :header-rows: 1

   * - unit
     - function
   * - ``hdfe_adapt_ctrl``
     - starts processing, sequences the phases, iteration state per
       antenna, evaluation, rollback, halt, latency counters
   * - ``hdfe_adapt_regs``
     - engine registers, coefficient tables, adaptation status
   * - ``hdfe_align``
     - integer and fractional lag, gain and phase, error power, and the
       aligned stream for every accumulator pass
   * - ``hdfe_ne_accum``
     - Gram matrix and cross vector in wide fixed point, rounded to FP32
   * - ``hdfe_adapt_mat``
     - matrix and coefficient memory
   * - ``hdfe_solver``
     - condition check, diagonal loading, complex Cholesky, substitution
   * - ``hdfe_lut_builder``
     - LUT evaluation, damping, idle-bank write, flip request

Processing
----------

Processing starts in the cycle in which the capture unit reports a
finished capture (never a discarded one), which is the capture's last busy
cycle (Humenne-DFE observation path, Finish),
and ``ENG_STATUS`` bit 0 is set from
the next cycle. It runs these phases in order: align, accumulate, solve,
build, flip. With ``ENG_CTRL`` bit 0 (matrix only) set, processing starts
for a finished capture of any antenna and ends when the matrix is written.
Otherwise it starts only for an antenna whose LUT banks the engine owns
and whose iteration is ready for a capture (see Controller), and it runs
through to the flip request. The mode is taken when processing starts,
so a later write of ``ENG_CTRL`` applies to the next capture.

While processing runs the capture buffer belongs to the engine, so no new
capture starts and bus accesses of the buffer are refused
(Humenne-DFE observation path, Bus access).
The matrix and coefficient memory answer bus reads only while no
processing runs. Every phase can be aborted. An abort returns every unit to
idle within a few cycles, writes nothing further to any memory, drops the
builder's claim and releases the capture buffer. A LUT write that the LUT
port accepted before an engine soft reset still completes in the idle
bank, because that reset does not reach the LUT port. Processing is aborted by
the engine soft reset, by a path soft reset of the antenna being
processed, and by the antenna losing engine ownership of its banks or
having ``ADAPT_CTRL`` bit 0 cleared (both unless the run is in matrix-only
mode). ``ENG_ABORTS`` counts aborted runs.

An aborted run changes no iteration state and no adaptation status register
other than ``ENG_ABORTS``, also when one of its phases ends in the first
cycle of the abort. The engine soft reset aborts from its first cycle, and it
also clears the iteration state. An evaluation that finished earlier in the
same run stands, so ``ADAPT_ERR`` keeps the e it wrote and a kept update stays
live. A run that is aborted in its evaluation leaves the antenna in state 2,
so the next finished capture of the antenna is evaluated against the same
e0, and ``ADAPT_ERR`` keeps its value. A path soft reset that is asserted in
the cycle before the builder would request its flip aborts the builder
before the request, so none is made. A path soft reset asserted in the cycle
of the request aborts the run, but the commit engine still takes the
request. The request carries the epoch from before the reset, so it is
refused, with the flip-refused bit, on the first sample accepted after the
release. In both cases the antenna stays in state 0 and neither
``ADAPT_ITER`` nor ``ADAPT_STALE`` counts. A path soft reset asserted later,
while the flip is pending, drops the flip as refused in the cycle of the
assertion, after the run has ended, so ``ADAPT_ITER`` has counted, the
antenna returns to state 0 and ``ADAPT_STALE`` counts.

The cycle counts start at the end of capture, the capture's last busy
cycle t, in which its last samples are written and processing starts. An
accumulator that reports its last entry written in cycle d gives
``ENG_MAT_CYC`` = d - t, and a flip that the builder requests in cycle f
gives ``ADAPT_LAT`` = f - t. The counts saturate at 2^32 - 1.

Stream samples
--------------

Every accumulator pass streams the same ``HDFE_STREAM_SAMPLES`` (16,256)
samples. Stream sample s belongs to capture sample n = s + 64. It carries
the aligned, normalized observation z(s) and the actuator output u(s) of
that capture sample. The 64 capture samples at each end are left out so
that every lag in the searched range and every filter tap stays inside the
capture.

The accumulator keeps the last eight z samples in a window, w[j] = z(t - j)
for the newest stream sample t, as the actuator does. Coefficient c
maps to LUT k and power p through the antenna's coefficient table, and LUT
k's delays m and e come from the antenna's active ``DPD_DELAY`` words. The
basis value and its target are::

    phi_c(t) = w[m] |w[e]|^p,  target u(t - 4),

for t = 7 to 16,255, which is 16,249 terms. Centre tap 4 plays the part it
plays in the actuator, so a solution with the identity set's shape (one
coefficient of value 1 on the centre taps at power 0) means u = z.

Matrix and coefficient memory
-----------------------------

``hdfe_adapt_mat`` holds 1,024 matrix entries and 64 coefficient entries
of 64 bits each. With K = ``NUM_COEF`` and G_N = K (K + 1) / 2:

.. list-table::
   :header-rows: 1

   * - entry
     - contents
   * - j (j + 1) / 2 + i, for 0 <= i <= j < K
     - Gram entry G[i][j] = sum over t of conj(phi_i(t)) phi_j(t), complex
       block format
   * - G_N + i, for 0 <= i < K
     - cross entry b[i] = sum over t of conj(phi_i(t)) u(t - 4), complex
       block format
   * - G_N + K
     - sum of abs(u(t - 4))^2 (real part, bits 31:0) and the number of
       terms (imaginary part, bits 63:32), both FP32
   * - other entries up to 1,023
     - zero after every accumulation
   * - coefficient c, for 0 <= c < K
     - solution w[c] of the last accepted solve, complex FP32 (real part
       in bits 31:0, imaginary part in bits 63:32); entries K to 62 read
       zero and entry 63 is the coefficient status word
       (Humenne-DFE interface specification, Coefficient status)

The complex block format keeps the Gram matrix precise enough for a solve
without loading in software. Its two parts share one biased exponent X in
bits 63:56 and have their own 28-bit two's complement mantissas, m_im in
bits 55:28 and m_re in bits 27:0. The word stands for
(m_re + j m_im) 2^(X - 153), and the word 0 for zero. X is at least 1 in
every other word, and the larger part has 27 significant bits
(Normal-equation accumulator, Matrix word).

The values are true values, with every block exponent applied, in units
where a sample of full scale has magnitude one. The least-squares problem
is u(t - 4) = sum over c of w[c] phi_c(t), so ``numpy.linalg.lstsq`` of the
basis matrix against u gives w. The lower triangle is G[j][i] =
conj(G[i][j]).

The memory has one write port and one read port. The controller gives
each port to one phase at a time (see Controller), and the bus reads
either region through the memory window while no processing runs.

Interfaces between units
------------------------

Every unit takes ``clk``, the engine reset (active low, ``rst_n`` and the
engine soft reset combined) and ``abort`` (a one-cycle pulse from the
controller). Start signals are one-cycle pulses, and done signals are
one-cycle pulses with their results held until the next start.

Capture buffer read port
   The engine reads x, u and y through a port of ``hdfe_obs_capbuf`` that
   is served only while processing runs. ``cap_rd_en`` with
   ``cap_rd_addr`` (three 11-bit word addresses, x in bits 10:0, u in
   21:11, y in 32:22) returns ``cap_rd_data`` (three 256-bit words, x in
   bits 255:0, u in 511:256, y in 767:512) in the next cycle. A word holds
   eight samples, the earliest in bits 31:0, in the capture sample format.

Aligned stream
   ``hdfe_align`` sends one pass of the stream samples for each
   ``pass_req`` pulse from the accumulator. The stream signals are
   ``str_valid``, ``str_z`` (18-bit I in bits 17:0 and Q in bits 35:18,
   two's complement with 15 fraction bits, saturated), ``str_u`` (the
   capture's u sample, 32 bits) and ``str_last`` on the pass's last
   sample. The accumulator accepts a sample in every cycle, and
   ``str_valid`` may have gaps. Alignment results held for the registers
   and the accumulator are the integer lag (signed, -32 to 31), the
   fractional lag, the complex gain, the error power (all FP32) and
   ``z_peak``, the largest abs(z)^2 over the stream samples as FP32, from
   which the accumulator takes its block exponents.

Matrix handshake
   ``hdfe_ne_accum`` pulses ``acc_done`` once the last entry of the last
   pass has been written to the memory. The controller then gives the
   memory's read port to the solver and pulses ``solve_start``.

FP32 arithmetic
   ``hdfe_fp_add`` and ``hdfe_fp_mul`` are pipelined IEEE single-precision
   units with a fixed latency, one operation a clock and no stall, rounding
   to nearest even. Subnormal inputs are taken as zero of the same sign and
   subnormal results are flushed to zero of the same sign. An overflow
   gives infinity. Any NaN input gives the NaN 0x7FC00000.

Controller
----------

``hdfe_adapt_ctrl`` sequences the phases of a run, owns the memory ports
and keeps one iteration state per antenna (``hdfe_adapt_ctrl_ant``). A
run records the capture's antenna, epoch and live bank from the capture
unit, pulses ``align_start`` in its first cycle, and starts each later
phase in the cycle after the previous one is done.

.. list-table:: Phases (``ENG_STATUS`` bits 11:8)
   :header-rows: 1

   * - code
     - phase
     - ends with
   * - 0
     - idle
     - 
   * - 1
     - align
     - ``done``, or ``fail``, which ends the run and sets ``ENG_STATUS``
       bit 2
   * - 6
     - evaluate
     - the margin product (``hdfe_fp_mul``), then rollback or accumulate
   * - 2
     - accumulate
     - ``acc_done``, the matrix-ready event, then the end of a matrix-only
       run
   * - 3
     - solve
     - ``done``, and a refusal ends the run
   * - 4
     - build
     - ``done``, with the flip requested by the builder, or the result
       dropped as stale or saturated

The write port of the memory belongs to the accumulator in phase 2 and to
the solver in phase 3, and the read port to the solver in phase 3 and to
the builder in phase 4. Outside these phases the read port serves the bus.
A write in any other phase is dropped, so a unit that finishes its last
write after an abort changes nothing.

Iteration
~~~~~~~~~

An antenna's iteration state (``ADAPT_STAT`` bits 2:0) is one of:

.. list-table::
   :header-rows: 1

   * - code
     - state
     - a capture of the antenna
   * - 0
     - idle
     - is processed as a new iteration
   * - 1
     - flip requested, waiting for the commit engine to land or refuse it
     - is not processed
   * - 2
     - flip landed, waiting for the first capture under the new bank
     - is processed, starting with the evaluation
   * - 3
     - rollback to be requested
     - is not processed
   * - 4
     - rollback requested
     - is not processed

The build starts once the builder is free (``busy`` low, see LUT
builder), and the run ends with the builder's ``done``. A build that ended
stale (the antenna's epoch or live bank moved away from the capture's) is
dropped and counted in ``ADAPT_STALE``. A build that ended with a flip
request, which the builder makes itself with the capture's epoch and live
bank, counts ``ADAPT_ITER``, records ``ADAPT_LAT`` and the error power of
the capture, and leaves the antenna in state 1. A landed flip moves to
state 2. A refused flip returns to state 0 and counts in ``ADAPT_STALE``.
A flip that is dropped because ``ADAPT_CTRL`` bit 0 was cleared does not
count, because clearing the bit has already returned the antenna to state 0.
Rollbacks are requested by the controller. Both kinds share the antenna's
engine flip slot, and they never meet because a rollback is due only while
no run of the antenna is in progress.

Bank claim
~~~~~~~~~~

Each antenna has its own claim on its idle bank (``ADAPT_STAT`` bit 5).
The claim is set in the cycle in which the builder is started for the
antenna and is held through the flip request until the first of:

* the flip is refused by the commit engine (epoch or bank moved, a
  software commit on the same sample, a path soft reset or an ownership
  change while the flip is pending),
* the flip has landed and the antenna's actuator bank select shows the
  written bank,
* the build ends without a flip request (stale or saturated) or the run is
  aborted before the request,
* a path soft reset of the antenna is asserted,
* the hardware reset.

Bit 5 reads one from the cycle after the builder's ``start`` up to and
including the cycle of the event that ends the claim. A ``start`` in a
cycle in which the run is aborted (a path or engine soft reset, or
``ADAPT_CTRL`` bit 0 reading zero outside matrix-only mode) sets no claim.

While the claim is held the antenna is not ready for a capture, so no
second build of the antenna can start, and the engine owns the antenna's
banks, so a bus write of either LUT bank answers SLVERR and a software
request with ``FLIP`` gets ``pslverr`` and sets the flip-refused bit. The
builder itself is shared and takes another antenna once its ``busy`` is
low.

An engine soft reset aborts a build and so ends a claim whose flip has not
been requested. It keeps a claim whose flip was requested, because that
flip is still pending or in flight in the commit engine, and the claim
then ends by one of the rules above. The reset returns the antenna to
state 0, and a kept flip that lands afterwards leaves it there, so the
LUTs it makes live are not evaluated and the antenna's next capture starts
a new iteration. Clearing ``ADAPT_CTRL`` bit 0 while the flip is pending
makes software the owner, which drops the flip as refused (flip-refused
bit) and ends the claim in that cycle.

A flip lands only on an accepted sample. If the antenna's input stops
(``s_axis_tx_tvalid`` held low) or its DAC side holds
``m_axis_dac_tready`` low after the flip request, the flip stays pending
and the claim stays set. Software then reads ``ADAPT_STAT`` state 1 with
bit 5 set and ``COMMIT_STATUS`` bit 2 (engine flip pending), while the
engine goes on processing captures of the other antennas. The flip lands
on the first sample that the antenna accepts when its stream resumes, or
is refused on that sample if the epoch or the live bank has moved.

Evaluation
~~~~~~~~~~

The first capture that finishes in state 2 is aligned and its error power
e is compared with the error power e0 of the capture that produced the
flip. The new LUTs are kept if e is at most e0 times ``ADAPT_MARGIN`` and
at most ``ADAPT_CEIL``. The run then continues with the accumulation as a
new iteration, and the count of consecutive rollbacks returns to zero.
An evaluation that keeps the update returns the antenna to state 0 in the
clock edge in which the phase turns to accumulate. ``ADAPT_ERR`` holds e in
both outcomes. Error powers are compared as FP32 bit patterns, which order
correctly for non-negative values, so a NaN error power counts as a rise.

Otherwise the run ends and a rollback is requested. The rollback is an
engine flip back to the bank that was live before, and it carries the
antenna's current epoch and live bank. ``ADAPT_ROLLBK`` counts it and the
rollback event (``IRQ_STATUS`` bit 29) is raised. The count of consecutive
rollbacks steps when the evaluation decides the rollback, in the edge that
sets state 3. A rollback that is refused, for example because a software
commit landed on the same sample, is requested again in the second cycle
after the refusal, with the current epoch. Until the rollback lands no
capture of the antenna is processed, so the builder never writes the bank
it restores.

Halt
~~~~

An antenna halts, with ``ADAPT_STAT`` bit 4 set, the reason in bits 11:8
and the halt event (``IRQ_STATUS`` bit 26), when:

.. list-table::
   :header-rows: 1

   * - reason
     - condition
   * - 1
     - a rollback lands and the consecutive rollbacks reach ``ADAPT_LIMITS``
       bits 3:0
   * - 2
     - the solver refuses and the consecutive refusals reach ``ADAPT_LIMITS``
       bits 7:4
   * - 3
     - the build ends saturated (more saturated entries than a non-zero
       ``ADAPT_LIMITS`` bits 31:16), and no flip is requested
   * - 4
     - the evaluated error power is above ``ADAPT_CEIL``, and the halt
       follows the landing of the rollback
   * - 5
     - a rollback is due but the live bank is no longer the bank the flip
       made live

A limit of zero turns its check off. A halted antenna keeps the engine as
owner of its banks and is not processed. The halt, its reason and the
consecutive counts are cleared when the engine takes the antenna's banks
again (``ADAPT_CTRL`` bit 0 written to zero and back to one) and by the
engine soft reset.

Enable and disable
~~~~~~~~~~~~~~~~~~

Adaptation of an antenna runs while ``ADAPT_CTRL`` bit 0 is set and the
engine owns the antenna's banks. Clearing the bit aborts a run of the
antenna and returns its iteration to state 0. A flip that is pending is
refused by the commit engine, and one in flight completes. The engine
counts as between iterations for the commit engine's ownership rule
(``eng_idle``) whenever no run of the antenna is in progress.

Matrix window
~~~~~~~~~~~~~

The controller answers the window's matrix target. A beat covers entries
2w and 2w + 1 of target word w, the lower entry in bits 63:0. A read
accepted while no run is in progress reads the two entries in the cycle it
is accepted and the next one, and answers OKAY three cycles after
acceptance. A read accepted while a run is in progress and every write
answer SLVERR, also after three cycles. The target takes a new read every
second cycle and an error beat in every cycle.

LUT builder
-----------

``hdfe_lut_builder`` turns the coefficients of the last accepted solve into
new contents for every LUT of one antenna, writes them into the antenna's
idle bank and requests the engine flip. It serves one antenna at a time,
the one given with ``start``, and stays with it until its flip request
or the end of the build.

Arithmetic
~~~~~~~~~~

Every LUT is evaluated at the magnitude that the actuator maps to entry j
with fraction zero. With s the antenna's active index scale (``DPD_CTRL``
bits 31:16, taken at ``start``, a scale of zero taken as one) the entry
magnitudes and their powers are

.. code-block:: text

   q       = 256 / s, rounded to the nearest FP32 value (ties to even)
   r_j     = j * q
   P_j[0]  = 1,  P_j[1] = r_j,  P_j[p] = P_j[p - 1] * r_j   for p = 2 to 7

for j = 0 to 63. Every operation here and below is one FP32 operation with
the rounding and flush rules of the FP32 units. Coefficient c has LUT field
k(c) and power field p(c) in the antenna's ``COEF_MAP``. For LUT k below
``NUM_LUT`` and each entry j, the built value B starts at +0 and takes the
coefficients of LUT k in ascending order of c:

.. code-block:: text

   B_re = B_re + w_re[c] * P_j[p(c)]
   B_im = B_im + w_im[c] * P_j[p(c)]

A LUT that no coefficient maps to is built as zero, and a coefficient whose
LUT field is not below ``NUM_LUT`` is ignored. The live entry E of the same
LUT and entry in the capture's bank is taken from the mirror as
L = E / 16384 for I and Q separately (exact in FP32), and the damping
m = ``ADAPT_MU`` / 32768 (exact). For I and Q separately:

.. code-block:: text

   D = B + (-1 * L)
   V = L + m * D
   N = V * 16384, rounded to the nearest integer (ties to even)

N is clamped to -32768 to 32767 to give the new entry. An entry whose I or
Q was clamped counts once in the saturation count. A NaN is clamped as a
positive value. Ties go to even because exact ties are common here, for
example with a damping of one half or a LUT that no coefficient maps to,
and rounding them up would pull the tables upwards from one iteration to
the next.

Sequence
~~~~~~~~

After ``start`` the builder forms q with a shift-subtract divider and fills
a table of the powers P (64 entries of eight powers) in about 480 cycles.
LUTs are then built in order k = 0 to ``NUM_LUT`` - 1. For each LUT the
builder reads the 16 mirror words of LUT k in the capture's bank, evaluates
the coefficients of LUT k at one entry a cycle, blends, and writes the 16
words of LUT k in the other bank through the LUT port. The evaluation of LUT
k + 1 overlaps the write of LUT k. After the write of the last LUT the
builder pulses ``done``. If ``ADAPT_LIMITS`` bits 31:16 are not zero and the
saturation count exceeds them, the result is saturated and no flip is
requested. Otherwise the builder requests the engine flip with the capture's
epoch and bank in the cycle of ``done``.

In the large build the flip request follows ``start`` within 8,000 cycles
for any coefficient table, the longest case being every coefficient on one
LUT. Each bus request that the LUT port serves between two builder requests
adds at most 2 cycles.

Stale results and the claim
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In every cycle from the one after ``start`` to the flip request the builder
compares the antenna's epoch and live bank with the capture's tag. If either
differs, or the LUT port refuses a builder request, the build ends at once
with ``stale`` set. No further request is made and no flip is requested. A
LUT port request that was already accepted completes. A move seen in the
cycle of the flip request itself withdraws the request, so ``done`` is
pulsed in that cycle with ``stale`` set and ``built`` low, and no flip
reaches the commit engine.

``claim`` is high from the builder's first write up to and including the
cycle of the flip request, and is dropped by a stale or saturated end and an
abort. From the flip request on, the antenna's bank claim in the controller
protects the written bank (see Bank claim). ``busy`` is low in the cycle of
the flip request and in the cycle of ``done`` for a saturated end, so the
builder takes a new ``start`` in the next cycle, whatever the antenna's
samples and actuator do. A stale end can come while a LUT port request is
outstanding, and ``busy`` then stays high until the cycle after its
response, at most 7 cycles after ``done`` with the port timing of
Humenne-DFE datapath arithmetic, Bus port. ``start``
must not be given while ``busy`` is high. An
abort or the engine reset stops every request in the cycle it is asserted,
and ``done`` is not pulsed.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - function
   * - ``start``
     - in
     - 1
     - starts a build for antenna ``ant``
   * - ``ant``
     - in
     - 2
     - antenna, taken at ``start``
   * - ``tag_epoch``, ``tag_bank``
     - in
     - 32, 1
     - epoch and live bank of the capture, taken at ``start``
   * - ``scale``
     - in
     - 16
     - the antenna's active index scale, taken at ``start``
   * - ``mu``
     - in
     - 16
     - ``ADAPT_MU`` bits 15:0, taken at ``start``
   * - ``sat_limit``
     - in
     - 16
     - ``ADAPT_LIMITS`` bits 31:16, taken at ``start``
   * - ``coef_map``
     - in
     - 7 ``NUM_COEF``
     - the antenna's coefficient table, coefficient c in bits 7 c + 6 to
       7 c, taken at ``start``
   * - ``epoch``, ``act_bank``
     - in
     - 32 ``NUM_ANT``, ``NUM_ANT``
     - every antenna's epoch and active bank from its commit engine
   * - ``mat_re``, ``mat_raddr``, ``mat_rdata``
     - out, out, in
     - 1, 11, 64
     - coefficient read, address 1024 + c, data in the next cycle
   * - ``m_lut_req_valid``
     - out
     - ``NUM_ANT``
     - LUT port request, one bit per antenna
   * - ``m_lut_req_ready``
     - in
     - ``NUM_ANT``
     - LUT port ready per antenna
   * - ``m_lut_req_write``, ``m_lut_req_addr``, ``m_lut_req_wdata``
     - out
     - 1, 9, 128
     - request fields, shared by every antenna's port
   * - ``m_lut_rsp_valid``, ``m_lut_rsp_err``
     - in
     - ``NUM_ANT`` each
     - response per antenna
   * - ``m_lut_rsp_rdata``
     - in
     - 128 ``NUM_ANT``
     - read data per antenna
   * - ``flip_req``
     - out
     - ``NUM_ANT``
     - one-cycle engine flip request of the antenna built
   * - ``flip_epoch``, ``flip_bank``
     - out
     - 32, 1
     - expected epoch and live bank of the request
   * - ``done``
     - out
     - 1
     - end of the build, one cycle
   * - ``built``, ``stale``, ``saturated``
     - out
     - 1 each
     - result, held until the next ``start``: flip requested, dropped as
       stale, or over the saturation limit
   * - ``sat_count``
     - out
     - 32
     - entries clamped in the build
   * - ``cycles``
     - out
     - 32
     - cycles from ``start`` to ``done``
   * - ``busy``
     - out
     - 1
     - high from ``start`` up to the cycle before the flip request or
       ``done``, and while a LUT port request is outstanding
   * - ``claim``
     - out
     - 1
     - idle bank written by this build, from the first write to the flip
       request

LUT port requester
~~~~~~~~~~~~~~~~~~

Each antenna's ``hdfe_dpd_lut_port`` takes builder requests beside the bus
beats, on ``s_bld_req_valid``, ``s_bld_req_ready``, ``s_bld_req_write``,
``s_bld_req_addr`` (the bus word index) and ``s_bld_req_wdata``, and
answers on ``s_bld_rsp_valid``, ``s_bld_rsp_rdata`` and ``s_bld_rsp_err``.
It also drives ``bld_work_bank``, the actuator's bank select. Builder
writes cover all four entries of a word. The port serves one request at a
time. When a bus beat and a builder request wait for it together, it
serves one of them and the other waits, by the turn rule of the Memory
window section of Humenne-DFE interface specification.

A builder read is answered from the mirror. It is refused when the path is
in soft reset or k is not below ``NUM_LUT``. A builder write is refused
when k is not below ``NUM_LUT``. Otherwise it is checked like a bus write
with the engine in place of software as the owner, once when the port
takes it and again in the next cycle, before the mirror is written. A
check refuses the write when any of these holds:

* the path is in soft reset,
* ``eng_owner`` is low (software owns the banks),
* ``tok_busy`` is high (a token of the antenna is in flight),
* ``sw_flip_busy`` is high (a software commit with ``FLIP`` is pending or
  in flight),
* the bank equals ``act_bank`` or the actuator's bank select.

A refused write changes nothing and is answered with ``s_bld_rsp_err``
high, after the cycles that the bus port takes for a refusal at that check
(Humenne-DFE datapath arithmetic, Bus port). A
write that passes both checks updates the mirror
and the datapath words exactly as a bus write does, with the timing of the
bus port, and completes even if the path is reset or the owner changes
meanwhile. Bus writes keep being refused while the engine owns the banks,
so the bus and the builder never both write. A bus read of a word that the
builder writes returns the old or the new entries, in the order the port
serves them.
