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

Processing starts in the cycle after the capture unit reports a finished
capture (never a discarded one) and runs these phases in order: align,
accumulate, solve, build, flip. With ``ENG_CTRL`` bit 0 (matrix only) set,
processing starts for a finished capture of any antenna and ends when the
matrix is written. Otherwise it starts only for an antenna whose LUT banks
the engine owns, and it runs through to the flip request.

While processing runs the capture buffer belongs to the engine. Bus reads
and writes of the capture buffer answer SLVERR, and no new capture starts.
The matrix and coefficient memory answer bus reads only while no
processing runs. Every phase can be aborted. An abort returns every unit to
idle within a few cycles, writes nothing further to any memory, drops the
builder's claim and releases the capture buffer. Processing is aborted by
the engine soft reset, by a path soft reset of the antenna being
processed, and by the antenna losing engine ownership of its banks (unless
the engine runs in matrix-only mode).

Cycles are counted from the cycle after the capture's last sample is
written (the end of capture). ``ENG_MAT_CYC`` holds the count at which the
last matrix was complete, and the per-antenna latency registers hold the
count at which the flip was requested.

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
basis value and its target are

    phi_c(t) = w[m] |w[e]|^p,  target u(t - 4),

for t = 7 to 16,255, which is 16,249 terms. Centre tap 4 plays the part it
plays in the actuator, so a solution with the identity set's shape (one
coefficient of value 1 on the centre taps at power 0) means u = z.

Matrix and coefficient memory
-----------------------------

``hdfe_adapt_mat`` holds 1,024 matrix entries and 64 coefficient entries,
each a complex FP32 value in 64 bits (real part in bits 31:0, imaginary
part in bits 63:32). With K = ``NUM_COEF`` and G_N = K (K + 1) / 2:

.. list-table::
   :header-rows: 1

   * - entry
     - contents
   * - j (j + 1) / 2 + i, for 0 <= i <= j < K
     - Gram entry G[i][j] = sum over t of conj(phi_i(t)) phi_j(t)
   * - G_N + i, for 0 <= i < K
     - cross entry b[i] = sum over t of conj(phi_i(t)) u(t - 4)
   * - G_N + K
     - sum of abs(u(t - 4))^2 (real part) and the number of terms
       (imaginary part), both FP32
   * - other entries up to 1,023
     - zero after every accumulation
   * - coefficient c, for 0 <= c < K
     - solution w[c] of the last accepted solve; other coefficient entries
       read zero

The values are true values, with every block exponent applied, in units
where a sample of full scale has magnitude one. The least-squares problem
is u(t - 4) = sum over c of w[c] phi_c(t), so ``numpy.linalg.lstsq`` of the
basis matrix against u gives w. The lower triangle is G[j][i] =
conj(G[i][j]).

The memory has one write port and one read port, each owned by one phase
at a time: the accumulator writes the matrix, the solver reads it and
writes the coefficients, the builder reads the coefficients, and the bus
reads either region through the memory window while no processing runs.

Interfaces between units
------------------------

Every unit takes ``clk``, the engine reset (active low, ``rst_n`` and the
engine soft reset combined) and ``abort`` (a one-cycle pulse from the
controller). Start signals are one-cycle pulses, and done signals are
one-cycle pulses with their results held until the next start.

Capture buffer read port. The engine reads x, u and y through a port of
``hdfe_obs_capbuf`` that is served only while processing runs.
``cap_rd_en`` with ``cap_rd_addr`` (three 11-bit word addresses, x in bits
10:0, u in 21:11, y in 32:22) returns ``cap_rd_data`` (three 256-bit words,
x in bits 255:0, u in 511:256, y in 767:512) in the next cycle. A word
holds eight samples, the earliest in bits 31:0, in the capture sample
format.

Aligned stream. ``hdfe_align`` sends one pass of 16,256 stream samples
for each ``pass_req`` pulse from the accumulator: ``str_valid``,
``str_z`` (18-bit I in bits 17:0 and Q in bits 35:18, two's complement
with 15 fraction bits, saturated), ``str_u`` (the capture's u sample,
32 bits) and ``str_last`` on the pass's last sample. The accumulator
accepts a sample in every cycle, and ``str_valid`` may have gaps.
Alignment results held for the registers and the accumulator are the
integer lag (signed, -32 to 31), the fractional lag, the complex gain, the
error power (all FP32) and ``z_peak``, the largest abs(z)^2 over the
stream samples as FP32, from which the accumulator takes its block
exponents.

Matrix handshake. ``hdfe_ne_accum`` pulses ``acc_done`` once the last
entry of the last pass has been written to the memory. The controller then
gives the memory's read port to the solver and pulses ``solve_start``.

FP32 arithmetic. ``hdfe_fp_add`` and ``hdfe_fp_mul`` are pipelined IEEE
single-precision units with a fixed latency, one operation a clock and no
stall, rounding to nearest even. Subnormal inputs are taken as zero of the
same sign and subnormal results are flushed to zero of the same sign. An
overflow gives infinity. Any NaN input gives the NaN 0x7FC00000.
