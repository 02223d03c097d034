Humenne-DFE alignment
=====================

``hdfe_align`` finds the delay and the complex gain of the observation y
against the actuator output u in the capture buffer, and then streams the
aligned, normalized observation z to the accumulator. The integer lag comes
from a complex cross-correlation on 16 multiply-accumulate lanes and a
first fractional lag from a parabola through the correlation peak. The delay
is applied to y by a cubic Lagrange (Farrow) interpolator, and the gain is a
least-squares fit over the stream samples. Two least-squares delay-gradient
steps on the aligned capture then refine the delay, and the gain and error
power are formed again at the refined delay. No value of the size of a
capture is stored. Every pass reads the capture buffer again and forms z
anew.

Every quantity below is an integer. Samples are the integers I and Q of the
capture sample format (15 fraction bits). ``>>`` is an arithmetic shift
right (floor) and ``<<`` a shift left, so ``(v + 2^(s-1)) >> s`` rounds half
up. Capture sample n of x, u and y is written x(n), u(n) and y(n), and
conj() negates Q.

Phases
------

``start`` begins the phases below in order, from the cycle after
``start``. ``done`` is pulsed once in the cycle after the last phase, with
``fail`` when the capture cannot be aligned (see Failure). The results
change only in the cycle of ``done`` and are held until the ``done`` of the
next alignment. The engine reset clears them to zero.

.. list-table::
   :header-rows: 1

   * - phase
     - work
     - cycles
   * - correlation
     - four groups of 16 lags, 2,064 samples each, with fill and unload
     - 4 x 2,088
   * - lag
     - peak, parabola, fractional lag and interpolator coefficients
     - 64 (21 for a peak at -32 or 31)
   * - first gain pass
     - sums for the gain over the stream samples, two samples a cycle
     - 8,141
   * - first gain solve
     - gain and inverse gain
     - 73
   * - first step pass
     - sums for the delay step over the stream samples, two samples a cycle
     - 8,148
   * - first step solve
     - delay step, new delay and interpolator coefficients
     - 55
   * - second step pass
     - the same at the new delay, with the first inverse gain
     - 8,148
   * - second step solve
     - delay step, final delay and interpolator coefficients
     - 55
   * - gain pass
     - sums for the gain at the final delay
     - 8,141
   * - gain solve
     - gain and inverse gain
     - 73
   * - error pass
     - sums for the error power over the stream samples, two samples a
       cycle
     - 8,148
   * - error solve
     - error power and peak
     - 44

``done`` is high 49,443 cycles after ``start`` (49,400 for a peak at -32 or
31). A capture that fails at the correlation ends with ``done`` 8,365
cycles after ``start``, one that fails at the first gain solve 16,632
cycles after it, and one that fails at the last gain solve 41,252 cycles
after it (41,209 for a peak at -32 or 31).

Scalar arithmetic
-----------------

Values that are not samples are held as a mantissa and an exponent, F =
(m, e) with value m 2^e, or as a complex pair (mI, mQ, e) with one
exponent. Five operations are used.

Bit length
   bl(v) is the number of bits of v for v >= 0 and of -v - 1 for v < 0 (in
   Python ``(v if v >= 0 else ~v).bit_length()``).

Normalize
   norm(vI, vQ, e) with L = max(bl(vI), bl(vQ)) and s = L - 14 gives mI
   and mQ equal to ``(v + 2^(s-1)) >> s`` for s > 0 and to ``v << -s``
   otherwise, with exponent e + s. Both mantissas lie in [-2^14, 2^14],
   and the larger lies in [2^13, 2^14] unless both are zero. A real value
   is normalized with vQ = 0.

Multiply
   mul((aI, aQ, ea), (k, ek)) is norm(aI k, aQ k, ea + ek), a complex value
   times a real one. mag((aI, aQ, ea)) is norm(aI^2 + aQ^2, 0, 2 ea).

Reciprocal
   recip((m, e)) for a real m > 0 uses a seed table and one Newton step:

   .. code-block:: text

      i  = min((m - 8192) >> 6, 127)
      S  = round(2^28 / (8192 + 64 i + 32))      seed table, 128 entries
      P  = m S
      d  = ((2^28 - P) + 32) >> 6
      R  = (S << 13) + ((S d + 256) >> 9)
      recip((m, e)) = norm(R, 0, -41 - e)

   The seed table rounds half up and is a constant. R / 2^28 approximates
   2^13 / m, and the result is within 2^-13 of 1 / (m 2^e) relative.

Pack
   pack(m, e) is the FP32 value m 2^e for an integer m with abs(m) < 2^24,
   which is exact. Zero gives +0, an exponent field below 1 gives a zero of
   the sign of m and a field above 254 an infinity of that sign. No result
   of this unit reaches those limits.

Correlation
-----------

For the 64 lags d = -32 to 31 the unit forms

    C(d) = sum over n = 64 to 2111 of y(n + d) conj(u(n))

exactly, each part in 44 bits. Lane k of group j (j = 0 to 3) holds lag
-32 + 16 j + k. A group reads u from sample 48 and y from sample 31 + 16 j,
one sample each a cycle, and a lane accumulates only the products of
u(64) to u(2111).

Peak and fractional lag
-----------------------

The power of each lag is formed on a rounded copy of C(d). With
L = max(bl(CI), bl(CQ)) and h = max(0, L - 14):

.. code-block:: text

   cI = (CI + 2^(h-1)) >> h,  cQ = (CQ + 2^(h-1)) >> h     (h > 0)
   P  = cI^2 + cQ^2                                         (at most 2^29)
   q  = bit length of P
   K  = (2 h + q, P << (30 - q))      and K = (0, 0) for P = 0

The key K = (E, M) compares as a pair, exponent first, and the order of the
keys is the order of P 4^h. The lags are scanned from -32 up, and a lag
becomes the peak only when its key is strictly greater than the peak's, so
the lowest lag wins a tie. The lag of the peak is p.

For p = -32 and p = 31 the first fractional lag is zero, and the delay
steps find the fraction. Otherwise the mantissas of
the neighbours are brought to the peak's exponent,

.. code-block:: text

   A- = M(p - 1) >> (E(p) - E(p - 1)),  A+ = M(p + 1) >> (E(p) - E(p + 1))
   N  = A+ - A-
   D  = 2 M(p) - A- - A+

where a shift of 30 or more gives zero. D is positive and abs(N) <= D. With
Q = mul(norm(N, 0, 0), recip(norm(D, 0, 0))) = (mq, eq) and
k = eq + 15, the fractional lag in units of 2^-16 is

.. code-block:: text

   MU = mq << k                        for k >= 0
   MU = (mq + 2^(-k-1)) >> -k          for k < 0

clamped to [-32768, 32768]. The delay D = 65536 p + MU, in units of
2^-16 samples and positive when y is late, is a signed 23-bit value. It is
set from the peak and changed only by the delay steps.

Interpolator
------------

The interpolator works from the base b = D >> 16 and the fraction
T = D mod 2^16 (the low 16 bits of D, so t = T / 2^16 lies in [0, 1)). The
four Lagrange branches of the Farrow structure are evaluated once for every
value of D:

.. code-block:: text

   T2 = (T T + 2^15) >> 16
   T3 = (T2 T + 2^15) >> 16
   c(-1) = ((-T3 + 3 T2 - 2 T) 10923 + 2^17) >> 18
   c(0)  = (T3 - 2 T2 - T + 131072 + 4) >> 3
   c(1)  = (-T3 + T2 + 2 T + 4) >> 3
   c(2)  = ((T3 - T) 10923 + 2^17) >> 18

The coefficients have 14 fraction bits. For I and Q separately the aligned
observation is

.. code-block:: text

   a(n) = sum over i = -1 to 2 of c(i) y(n + b + i)
   ya(n) = clamp((a(n) + 2^13) >> 14, -32768, 32767)

The products are 31 bits and the sum 33 bits. D never leaves the range of
the clamp under Delay refinement (-32.5 to 31.5 samples less 2^-16), so b
lies in [-33, 31] and the stream samples need y from capture sample 30 to
16,352. The clamp acts
only where y itself is within about 2 dB of full scale.

Gain
----

Both gain passes form, over the stream samples n = 64 to 16,319,

.. code-block:: text

   G = sum of ya(n) conj(u(n))      (two 47-bit parts)
   W = sum of |u(n)|^2              (46 bits)

and the gain solve computes

.. code-block:: text

   Fw = norm(W, 0, 0)
   Fg = mul(norm(GI, GQ, 0), recip(Fw))        g = G / W
   Fh = mul(conj(Fg), recip(mag(Fg)))          h = 1 / g

where conj() negates the Q mantissa. ``gain_i`` is pack(gI, eg) and
``gain_q`` pack(gQ, eg) for Fg = (gI, gQ, eg) of the last gain solve. The
inverse gain Fh = (hI, hQ, eh) is used with the shift r = -eh. Both step
passes use the inverse gain of the first gain solve, and the error pass
and the stream passes use that of the last.

Aligned stream
--------------

Stream sample s = n - 64 carries z(n) and u(n). For I and Q

.. code-block:: text

   vI = ya_I hI - ya_Q hQ,   vQ = ya_I hQ + ya_Q hI        (32 bits)
   z  = clamp((v + 2^(r-1)) >> r, -131072, 131071)

so z is the s18.15 value of ``str_z``.

Error power and peak
--------------------

The error pass forms z at the final delay as above and, over the same
samples,

.. code-block:: text

   Ez = sum of |z(n) - x(n)|^2     (53 bits)
   X  = sum of |x(n)|^2            (46 bits)
   Z  = largest |z(n)|^2           (36 bits)

``err`` is pack of mul(norm(Ez, 0, 0), recip(norm(X, 0, 0))), the
normalized mean square error of z against x. ``z_peak`` is Z 2^-30 rounded
up to FP32. With l the bit length of Z and s = l - 24, Z is replaced by
((Z + 2^s - 1) >> s) << s when s > 0, and ``z_peak`` is the FP32 value of
the result times 2^-30, which is exact. It is therefore never below the
largest abs(z)^2 of a pass.

Delay refinement
----------------

Each step pass forms z as above at the current delay D and, for I and Q
separately,

.. code-block:: text

   e(n) = clamp(z(n) - u(n), -32768, 32767)
   d(n) = u(n + 1) - u(n - 1)

and over the same stream samples as the gain passes

.. code-block:: text

   S = sum of eI(n) dI(n) + eQ(n) dQ(n)     (48 bits, signed)
   P = sum of dI(n)^2 + dQ(n)^2            (48 bits)

Near the true delay tau, z(n) is close to u(n + D / 2^16 - tau), so e is
close to the delay error times the derivative of u, and d is close to twice
that derivative. The delay error in samples is then 2 S / P. The step solve
computes Q = mul(norm(S, 0, 0), recip(norm(P, 0, 0))) = (mq, eq) and, with
k = eq + 17, the step in units of 2^-16 samples

.. code-block:: text

   DELTA = mq << k                      for k >= 0
   DELTA = (mq + 2^(-k-1)) >> -k        for k < 0

clamped to [-32768, 32768]. DELTA is zero when P is zero. The new delay is

.. code-block:: text

   D = clamp(D - DELTA, -2129920, 2064383)

and the interpolator coefficients are formed again from it. Exactly two
steps are taken, the first after the first gain solve and the second after
the first step, and the last gain pass and the error pass run at the delay
after the second step.

The integer lag and the fraction are read from the final delay:

.. code-block:: text

   lag  = (D + 32768) >> 16                 in [-32, 31]
   F    = D - 65536 lag                     in [-32768, 32767]

``lag`` is output as a signed 8-bit value and ``frac`` is pack(F, -16), in
[-0.5, 0.5). The integer lag can therefore differ from the correlation
peak p by one.

Failure
-------

``fail`` is pulsed with ``done`` in these cases, tested in this order:

* the peak key is zero (every C(d) is zero), which ends the run after the
  correlation,
* at either gain solve, W is zero,
* at either gain solve, G is zero,
* at either gain solve, the inverse gain shift r = -eh lies outside 1 to 32,
* X is zero.

A failure at a gain solve ends the run there.

After a failed alignment ``lag``, ``frac``, ``gain_i``, ``gain_q``, ``err``
and ``z_peak`` are zero and no pass can be requested.

Ports and protocol
------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, engine reset (active low, synchronous)
   * - ``abort``
     - in
     - 1
     - pulse, back to idle
   * - ``start``
     - in
     - 1
     - pulse, align the capture in the buffer
   * - ``done``, ``fail``
     - out
     - 1
     - pulse at the end of an alignment, and its outcome
   * - ``cap_rd_en``, ``cap_rd_addr``
     - out
     - 1, 33
     - capture buffer read, x, u and y word addresses
   * - ``cap_rd_data``
     - in
     - 768
     - x, u and y words, the cycle after ``cap_rd_en``
   * - ``pass_req``
     - in
     - 1
     - pulse, stream one pass
   * - ``str_valid``, ``str_last``
     - out
     - 1
     - stream sample, last sample of the pass
   * - ``str_z``, ``str_u``
     - out
     - 36, 32
     - z (I in bits 17:0, Q in bits 35:18) and u of the sample
   * - ``lag``
     - out
     - 8
     - integer lag, signed
   * - ``frac``, ``gain_i``, ``gain_q``, ``err``, ``z_peak``
     - out
     - 32
     - fractional lag, gain, error power, peak of abs(z)^2, FP32

``start`` is taken only in idle, with no pass streaming. A ``pass_req`` is
taken from the cycle of a ``done`` without ``fail`` on, while no pass
streams. Both are protocol errors otherwise, and so are ``start`` and
``pass_req`` in one cycle. The bound checker reports them, and the unit
ignores the request (``start`` wins over ``pass_req``).

The first sample of a pass is on ``str_valid`` 15 cycles after its
``pass_req``. ``str_valid`` is then high for exactly 16,256 consecutive
cycles, with ``str_last`` on the last, so stream sample s appears s cycles
after the first. The next ``pass_req`` can come in the cycle after
``str_last``. Every pass carries the same samples.

``abort`` acts at the end of the cycle in which it is high. From the next
cycle on ``cap_rd_en``, ``str_valid``, ``done`` and ``fail`` stay low and
the unit is idle, so a ``start`` can follow in that cycle. An abort ends
the validity of the results, so a pass needs a new alignment, but the
result outputs keep their values. ``start`` and ``abort`` in one cycle
count as an abort. The engine reset acts in the same way and also clears
the results.

Fixed-point analysis
--------------------

The widths were set by the method of "Design & Implementation of a
Co-processor for Embedded, Real-time, Speaker-independent, Continuous
Speech Recognition System-on-a-Chip", section 4.2.1.1 (Bit-precision
Analysis for Fixed-point Computations), with rounding in place of
truncation as in the transmit path. ``dv/unit/align/align_precision.py``
measures the ranges on 120 captures of the signal described under
Accuracy, with gains of magnitude 0.25 to 1.5, and compares each stage with
a floating-point computation fed with the fixed-point output of the stage
before. It runs the bit-exact model ``dv/model/hdfe_model_align.py``.

.. list-table:: Measured ranges
   :header-rows: 1

   * - value
     - width
     - bits needed
     - spare bits
   * - C(d) parts
     - 44
     - 39
     - 5
   * - interpolator sum a(n)
     - 33
     - 30
     - 3
   * - ya(n)
     - 16
     - 16
     - 0
   * - G parts
     - 56
     - 41
     - 15
   * - W and X
     - 56
     - 40
     - 16
   * - Ez
     - 56
     - 30
     - 26
   * - z(n)
     - 18
     - 16
     - 2

The widths of C(d), G, W, X and Ez cover full-scale inputs, which the signal
does not reach. The step sums were not part of that run. Their widths cover
full-scale inputs as well, because abs(e) <= 2^15 and abs(d) <= 2^16 give
abs(S) < 2^46 and P < 2^47 over the stream samples, and both are held in 56
bits. The tables were measured on the first fraction and one gain and error
pass, before the delay steps were added. The error of each stage is its
fixed-point result less the floating-point one, relative to the RMS of the
floating-point result (to one sample for the fractional lag and to the value
itself for the gain, the error power and the peak).

.. list-table:: Error statistics
   :header-rows: 1

   * - stage
     - mean (dB)
     - RMS (dB)
     - max (dB)
   * - fractional lag
     - -105.9
     - -68.1
     - -58.2
   * - interpolator
     - -138.8
     - -79.6
     - -66.5
   * - gain
     - -103.0
     - -84.6
     - -78.2
   * - aligned stream
     - -142.9
     - -80.3
     - -64.4
   * - error power
     - -58.5
     - -51.3
     - -36.7
   * - ``z_peak``
     - -104.2
     - -77.6
     - -68.4

The fractional lag differs from a parabola through the exact powers by at
most 0.0012 samples, which comes from the 14-bit keys. The stream error is
that of one rounding of z. The error power is formed from the rounded z, so
it carries the rounding noise of z (about -80 dB of the signal), which is
1.5 % of the smallest error powers in the set. The mean errors lie far below
the RMS errors, so no rounding is biased.

Accuracy
--------

The bounds below hold for u of RMS 0.2 with a flat spectrum within
+-0.068 of the sample rate (the 100 MHz carrier at 737.28 Msps), x equal to
u, and y equal to g u(n - tau) plus noise. The delay is applied either to u
in the frequency domain, which is exact for a periodic, band-limited
signal, or by the receiver model of ``dv/model/pa_model.py`` (cubic
Lagrange delay, gain, phase, white noise and rounding to 16 bits). They hold
for gains of magnitude 0.25 to 1.5 at any phase, signal-to-noise ratios from
30 to 60 dB and without noise, and delays tau from -32.45 to 31.45 samples.
NSR is the power of y less g u(n - tau) over the stream samples, relative
to the power of g u(n - tau), in dB.

The interpolator filters the noise as well as the signal. With t the
fraction of tau (tau less its floor) and the exact Lagrange weights

.. code-block:: text

   w(-1) = -t (t - 1) (t - 2) / 6      w(0) = (t + 1) (t - 1) (t - 2) / 2
   w(1)  = -(t + 1) t (t - 2) / 2      w(2) = (t + 1) t (t - 1) / 6

the noise power gain Gn is the mean of abs(sum over i of w(i)
exp(j 2 pi f i))^2 over the noise spectrum, which is w(-1)^2 + w(0)^2 +
w(1)^2 + w(2)^2 for white noise. Gn is 1 at t = 0 and falls to 0.64
(-1.93 dB) at t = 0.5. For noise within +-0.15 of the sample rate it lies
within 0.2 dB of 1. NG is NSR + 10 log10(Gn), the noise-to-signal ratio
that z carries.

.. list-table::
   :header-rows: 1

   * - result
     - bound
   * - ``lag``
     - tau rounded to the nearest whole sample (either neighbour when the
       fraction of tau is within 0.004 of one half)
   * - ``lag`` + ``frac``
     - within 0.004 samples of tau
   * - gain magnitude
     - within 0.1 % of abs(g)
   * - gain phase
     - within 0.05 degrees of the phase of g
   * - ``err`` in dB
     - at least NG - 0.5 dB, and at most 0.5 dB above the power sum of NG
       and the floor of -65 dB
   * - ``err`` without noise
     - at most -65 dB
   * - mean square error of z against u, relative to the power of u
     - the same as ``err``

The fractional lag of the parabola is limited by the 2,048 correlation
samples and errs by up to about 0.035 samples, which alone leaves an error
floor near -43 dB. A peak at -32 or 31 has no parabola and starts from a
fraction of zero, up to half a sample off. The first step takes the delay to
within about 0.01 samples of tau from there and to within 0.001 from the
parabola, and the second step leaves it within 0.002 samples in every run
listed below.

The floor below was measured by ``python3 dv/unit/align/align_floor.py
exact`` and ``rx``, which carry the arithmetic of this document in NumPy
apart from the bit-exact model, on the OFDM test signal of
``dv/model/hdfe_model_adapt.py`` (the actuator input of three symbols) at
delays of -32.45, -32, -31.15, -12.7, 0, 0.45, 9.3, 20.62, 30.85, 31, 31.4 and
31.45 samples for the exact delay and -32, -32.3, -31.6, -12.5, 0, 0.25, 0.5,
0.75, 9.1, 30.6, 31, 31.3 and 31.45 samples for the receiver model, each at
gains of 0.25, 0.6, 1.0 and 1.5.

.. list-table:: Largest ``err`` without noise (dB)
   :header-rows: 1

   * - delay applied by
     - gain 0.25
     - gain 0.6
     - gain 1.0
     - gain 1.5
   * - frequency domain
     - -68.2
     - -71.5
     - -72.6
     - -73.1
   * - receiver model
     - -66.0
     - -67.5
     - -68.1
     - -68.0

The floor is set by the interpolation error of the cubic interpolator at
the band edge (the receiver model adds that of its own cubic delay) and, at
small gains, by the rounding of y to 16 bits. In the same runs with noise,
``err`` lay 0.02 to 0.96 dB over NG at a signal-to-noise ratio of 60 dB
and within 0.03 dB of NG at 40 and 30 dB, and the delay was
within 0.0013 samples of tau, the gain magnitude within 0.04 % and the
phase within 0.023 degrees.
