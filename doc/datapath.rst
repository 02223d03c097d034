Humenne-DFE datapath arithmetic
===============================

After its two CFR stages, each transmit path interpolates by two, clips
to a ceiling, predistorts through the LUT actuator, and applies trim,
ramps, overpower protection and power metering in the output stage. These
stages compute in integers and are specified here bit for bit.

Interpolator
------------

``hdfe_hb_interp`` doubles the sample rate with a 23-tap halfband filter
whose centre tap is one and whose even-offset taps are zero. Input samples
are numbered x(p) in the order they enter after the last path reset. Every
register is cleared by the path reset, so x(p) = 0 for p < 0. Output pair p
holds y(2p) in bits 31:0 and y(2p + 1) in bits 63:32.

The earlier sample of each pair is the pass-through phase, y(2p) = x(p),
with no arithmetic at all. The later sample lies halfway between x(p) and
x(p + 1). For I and Q separately:

.. code-block:: text

   acc        = 16384 + sum over i = 0 to 5 of c_i * (x(p - i) + x(p + 1 + i))
   y(2p + 1)  = clamp(acc >> 15, -32768, 32767)

where ``>>`` is an arithmetic shift (floor), so the rounding is half up. The
coefficients c\ :sub:`0` to c\ :sub:`5` are 20324, -5482, 2119, -747, 201
and -31, signed integers with 15 fraction bits (``HDFE_HB_COEF_0`` to
``HDFE_HB_COEF_5`` in ``rtl/include/hdfe_hb_coefs.vh``), c\ :sub:`0` being
the tap next to the centre. Their sum is exactly 16384, so the DC gain of
both phases is exactly one. Each pair sum is 17 bits and each product
32 bits. The accumulator is 32 bits and cannot overflow, because the sum of
the coefficient magnitudes times 65536, plus 16384, stays below
2\ :sup:`31`. The saturation acts only on overshoot near full scale.

The sideband of pair p is the sideband of x(p).

.. list-table:: Response after coefficient quantization
   :header-rows: 1

   * - quantity
     - value
   * - passband
     - 0 to 100 MHz at 737.28 Msps
   * - passband ripple
     - 0.0006 dB peak to peak
   * - image band
     - 268.64 to 368.64 MHz
   * - image rejection
     - 83.0 dB

The coefficients are constants and have no working copy. The pair holding
x(p) appears on ``m_data`` 13 cycles with ``adv`` high after x(p) was on
``s_data``.

Polar clip
----------

``hdfe_polar_clip`` scales every sample whose magnitude exceeds the ceiling
back inside it and passes every other sample unchanged. Both samples of a
pair use the same ceiling c, which is ``CLIP_CEIL`` bits 15:0, unsigned with
15 fraction bits. The working ceiling is loaded when the pair carrying the
token reaches the clip input register, and that pair is the first clipped
with the new value. The hardware reset and the path reset set the working
ceiling to 0x7FFF, and the forced token reloads it.

Decision
~~~~~~~~

For each sample the squared magnitude m = I\ :sup:`2` + Q\ :sup:`2` is
formed exactly (unsigned, at most 2\ :sup:`31`) and compared with
c\ :sup:`2`. A sample with m <= c\ :sup:`2` leaves unchanged. A sample with
m > c\ :sup:`2` is scaled and adds one to ``clip_count`` (``CLIP_COUNT``).
The counter saturates at 2\ :sup:`32` - 1 and is cleared only by the
hardware reset. Whether a pair that a path reset clears from the pipeline is
counted is not specified.

Scale
~~~~~

The scale s approximates (c - 1) / sqrt(m) from below without a divide.
The ceiling is reduced by one LSB because the scaled output is rounded to
nearest, and this reduction keeps the rounded result inside the ceiling.
All steps are on unsigned integers:

.. code-block:: text

   cm  = max(c, 1) - 1
   z   = number of leading zeros of m as a 32-bit word   (m >= 1 here)
   e   = z >> 1                                          (0 to 15)
   mn  = m << 2e                                         (2^30 <= mn < 2^32)
   h   = (mn >> 16) + (1 if mn & 0xFFFF else 0)          (16384 to 65536)
   k   = h >> 8                                          (64 to 256)
   f   = h & 255
   r   = A[k] - ((B[k] * f + 4095) >> 12)
   t   = cm * r
   S   = t >> (15 - e)                                   (0 to 65535)

r is a reciprocal square root with 15 fraction bits, r / 2\ :sup:`15` <=
(h / 2\ :sup:`16`)\ :sup:`-1/2`. The tables hold, for each segment k, the
tangent to u\ :sup:`-1/2` at the segment centre, evaluated at the segment
start, and its slope:

.. code-block:: text

   u    = (256 k + 128) / 65536
   A[k] = floor(32768 * (u^(-1/2) + u^(-3/2) / 1024))
   B[k] = ceil(1024 * u^(-3/2))

for k = 64 to 256. A[k] lies between 32767 and 65534 and B[k] is at most
8097. Every value before floor or ceil lies at least 0.003 from an integer,
so double precision reproduces the tables exactly. The tangent of a convex
function lies below it. With A rounded down, the slope term rounded up and
h rounded up from mn, S / 2\ :sup:`16` therefore never exceeds
cm / sqrt(m). An exhaustive check over every h confirms
r\ :sup:`2` h <= 2\ :sup:`46`. The relative error of r is below
6.3 x 10\ :sup:`-5`.

Output
~~~~~~

A clipped sample is multiplied by S (16 fraction bits) and rounded half up,
for I and Q separately:

.. code-block:: text

   I' = (S * I + 32768) >> 16
   Q' = (S * Q + 32768) >> 16

The result needs no saturation. Each rounded value is within one half LSB
of s I or s Q, so with s <= (c - 1) / sqrt(m) the squared magnitude of the
output is at most (c - 1)\ :sup:`2` + sqrt(2) (c - 1) + 1/2, which is below
c\ :sup:`2` for every c >= 1. A ceiling of 0 gives S = 0 and an output of
zero. A clipped sample lands a few LSB inside the ceiling.

The pair appears on ``m_data`` 11 cycles with ``adv`` high after it was on
``s_data``. The sideband passes unchanged.

Basis front end
---------------

``hdfe_dpd_basis`` takes the clipped stream two samples a clock and hands
the actuator, for every LUT k and both samples of the pair, a LUT entry, an
interpolation fraction and a signal sample. Samples are numbered in the
order they enter the basis after the last path reset, x(0) being the first.
The earlier sample of a pair has an even index. Every register of the basis
is cleared by the path reset, so the stream can be modelled with x(n) = 0
for n < 0.

Magnitude
~~~~~~~~~

The squared magnitude of each sample is formed exactly from its 16-bit I
and Q as the unsigned 32-bit value s = I\ :sup:`2` + Q\ :sup:`2` (at most
2\ :sup:`31`). A restoring square root, two result bits a stage, gives
r = floor(sqrt(s)) and the remainder s - r\ :sup:`2`. The magnitude is
rounded to nearest:

.. code-block:: text

   mag = r + 1   if s - r*r > r
   mag = r       otherwise

This equals floor(sqrt(s) + 1/2), so a model needs only an integer square
root. ``mag`` is unsigned with 15 fraction bits and at most 46341.

Index
~~~~~

The index scale is ``DPD_CTRL`` bits 31:16, unsigned with 14 fraction bits
(0x4000 is 1.0). Output sample n reads every envelope sample m under the
scale in force for n, written scale(n):

.. code-block:: text

   idx(n, m) = min((mag(m) * scale(n) + 4096) >> 13, 65535)

The entry is j = idx >> 10 (6 bits) and the fraction is f = idx & 1023
(10 bits). At a scale of 1.0, entry j starts at the magnitude j / 64 of full
scale. A magnitude beyond the top of the table saturates to entry 63 with
fraction 1023.

Each sample is scaled before the delay window by two multipliers, one with
the working scale and one with the alternate scale. The working scale is
loaded when the pair carrying the token reaches the index multiplier. The
alternate scale follows the active group ahead of the token and holds the
outgoing scale for the token pair and the pair after it. Both indices travel
through the window, and a window pair takes its alternate index when a scale
change lies between it and the centre pair. The pair carrying the token is
therefore the first pair whose indices all use the new scale, and every
earlier pair uses the old scale for every LUT. The alternate multipliers and
their window are enabled only while the active scale differs from the
working scale or a change lies between the index multiplier and the centre
pair.

The active group must hold the new scale for at least three cycles with
``adv`` before the token reaches the index multiplier, and two scale changes
must be at least four pairs apart. Both hold in the path, because a commit
lands at the ingress and the active group then stays unchanged until its
token has left the output stage. A forced token is exempt from the first
rule, because only cleared pairs lie ahead of it.

Delay window
~~~~~~~~~~~~

Each LUT k has a signal delay m\ :sub:`k` and an envelope delay
e\ :sub:`k` (``DPD_DELAY0`` to ``DPD_DELAY2``, bits 2:0 and 6:4 of byte
k mod 4 of word k / 4). They select taps of an 8-sample window whose centre
is tap 4. For output sample n, tap d holds x(n + 4 - d), so the centre tap
holds x(n) itself, tap 0 is four samples later and tap 7 three samples
earlier. LUT k uses

.. code-block:: text

   signal   s_k(n) = x(n + 4 - m_k)
   envelope i_k(n) = idx(n, n + 4 - e_k)

for both samples of a pair (n = 2p and n = 2p + 1). The delays are loaded
when the pair carrying the token reaches the tap select register, so both
samples of a pair use the same delays and the pair carrying the token is
the first to use the new ones. Only LUTs below ``NUM_LUT`` exist, so the
small build ignores ``DPD_DELAY2``.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - function
   * - ``m_entry``
     - 6 x 2 ``NUM_LUT``
     - entry j of LUT k, lane l (earlier sample l = 0) at slice 2 k + l
   * - ``m_frac``
     - 10 x 2 ``NUM_LUT``
     - fraction f, same order
   * - ``m_sig``
     - 32 x 2 ``NUM_LUT``
     - signal sample s_k(n), same order
   * - ``m_data``
     - 64
     - centre pair x(2p), x(2p + 1), for bypass and the x capture tap
   * - ``m_sb``
     - 5
     - sideband of the centre pair

Actuator
--------

``hdfe_dpd_actuator`` looks up every LUT for both samples of a pair,
interpolates, multiplies by the signal sample and sums:

.. code-block:: text

   u(n) = sum over k of s_k(n) * LUT_k(i_k(n))

LUT entries are complex with I in bits 15:0 and Q in bits 31:16, signed
with 14 fraction bits. E\ :sub:`k`\ [j] below is entry j of LUT k in the
bank in force for the pair.

Interpolation
~~~~~~~~~~~~~

With entry j and fraction f from the index, the two neighbours are
a = E\ :sub:`k`\ [j] and b = E\ :sub:`k`\ [min(j + 1, 63)]. For I and Q
separately:

.. code-block:: text

   L = a + ((f * (b - a) + 512) >> 10)

where ``>>`` is an arithmetic shift (floor). The difference b - a is
17 bits. L always lies between a and b, so it needs no saturation.

Product and sum
~~~~~~~~~~~~~~~

The product with the signal sample is exact, with 29 fraction bits:

.. code-block:: text

   P_re = s_I * L_I - s_Q * L_Q
   P_im = s_I * L_Q + s_Q * L_I

The products of all LUTs are summed exactly (37 bits). The sum is rounded
and saturated to 16 bits for I and Q separately:

.. code-block:: text

   u = clamp((sum + 8192) >> 14, -32768, 32767)

An output sample whose I or Q was clamped adds one to ``sat_count``
(``DPD_SAT``). The counter saturates at 2\ :sup:`32` - 1 and is cleared only
by the hardware reset. Whether a pair that a path reset clears from the
pipeline is counted is not specified. Samples that leave in bypass are never
counted.

Bypass
~~~~~~

While ``DPD_CTRL`` bit 0 is set the actuator outputs u(n) = x(n) with the
same latency. The bit is loaded when the pair carrying the token reaches
the output register. The hardware reset and the path reset set the working
copy to bypass, because the LUT RAMs hold unknown contents after power-up,
and the forced token then reloads it from the active group.

Identity set
~~~~~~~~~~~~

A LUT with m = e = 4 whose entries are all 0x0000_4000, with every other
LUT zero, gives u = x exactly, because L is 16384 for every index, the
sum is 2\ :sup:`14` x, and the rounding returns x without error.

LUT bank
~~~~~~~~

The actuator keeps its own bank select. It loads ``act_bank`` when the pair
carrying the flip bit is read from the LUTs. That pair is the first read
from the new bank, and since the flip bit rides on the earlier sample the
change always lands on an even sample. While the path is in reset the
bank select follows ``act_bank``, and the forced token reloads it.

Latency
~~~~~~~

Latencies are counted in cycles with ``adv`` high. The path takes one
input sample a cycle, so this is also a count of input samples.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - latency
   * - basis ``s_data``
     - basis outputs
     - 16
   * - basis outputs
     - actuator ``m_data``
     - 12
   * - basis ``s_data``
     - actuator ``m_data``
     - 28

A pair leaves the actuator as u of the same two sample indices with which
it entered the basis. Within the 16 cycles of the basis, 13 are the
magnitude and index pipeline, 2 hold the look-ahead of the window (taps 0
to 3 of the later sample come from the next two pairs) and 1 is the tap
select register. ``sat_count`` includes a pair one cycle after the pair
appears on ``m_data``. The capture taps ``cap_x``, ``cap_u`` and
``cap_sb`` are registered with ``m_data``. ``cap_x`` is the centre pair
x(2p), x(2p + 1), ``cap_u`` is u of the same pair and ``cap_sb`` its
sideband.

LUT storage
~~~~~~~~~~~

Each LUT k and lane has one ``hdfe_ram_1r1w`` of 128 words of 64 bits that
holds both banks. Word 64 b + j holds E[j] of bank b in bits 31:0 and
E[min(j + 1, 63)] in bits 63:32, so one read gives both neighbours. The
two lanes of a LUT hold identical contents. Each antenna also has one
``hdfe_ram_sp`` of 256 words of 256 bits, the mirror, with eight entries a
word. Word 128 b + 8 k + j / 8 holds entry j in bits 32 (j mod 8) + 31 to
32 (j mod 8).

Bus port
~~~~~~~~

``hdfe_dpd_lut_port`` serves the memory window and the LUT builder, one
request at a time, and answers every request once, in order, on the response
signals of the requester that made it. Both requesters use the LUT word
index of Humenne-DFE design (Memory window targets). A word addresses
four entries, entry j in bits 32 (j mod 4) + 31 to 32 (j mod 4). Builder
writes enable all four entries. The refusal rules, the two checks of a
write, the turn between the two requesters and the meetings with flips are
specified in the Memory window
section of Humenne-DFE interface specification, and the
builder side in Adaptation engine, LUT port requester.

Reads are answered from the mirror. A write that passes both checks
merges the enabled entries into the mirror word and then rewrites
datapath words 4q - 1 to 4q + 3 of LUT k in both lanes (q = j / 4, word
-1 skipped). The entries those words need outside the written four come
from the mirror. A refused request changes nothing, and its response
data is zero. ``write_busy`` is high while the port holds a write, as
given under LUT bank and flips in Humenne-DFE interface specification.

.. list-table::
   :header-rows: 1

   * - request
     - cycles from acceptance to ``rsp_valid``
     - next request accepted after
   * - read, or write refused at its first check
     - 2
     - 2
   * - write refused at its second check
     - 3
     - 3
   * - write that passes both checks
     - 8
     - 8

Output stage
------------

``hdfe_tx_output`` applies the complex trim and the mute and unmute ramp to
both samples of a pair and writes the pair into the egress buffer. The trim
is applied first. The pairs written to the egress buffer, which are the
DAC beats, also feed the overpower detector and the power meter.

Trim
~~~~

``TRIM`` holds a complex gain w with real part bits 15:0 and imaginary part
bits 31:16, both signed with 14 fraction bits. Each sample v is multiplied
by w, rounded half up and saturated:

.. code-block:: text

   a_I = v_I * w_I - v_Q * w_Q
   a_Q = v_I * w_Q + v_Q * w_I
   t_I = clamp((a_I + 8192) >> 14, -32768, 32767)
   t_Q = clamp((a_Q + 8192) >> 14, -32768, 32767)

The sums a are 33 bits. The default 0x0000_4000 gives t = v exactly. The
working trim is loaded when the pair carrying the token reaches the trim
multiplier, and that pair is the first trimmed with the new value.

Ramp
~~~~

The ramp gain g is an unsigned integer where 2\ :sup:`32` is unity. It
moves by a step d every DAC sample, down towards zero while the working
mute bit is set and up towards unity while it is clear, and stops at the
end. For a ramp length N (``OUT_RAMP`` bits 15:0):

.. code-block:: text

   d = floor((2^32 - 1) / max(N, 1)) + 1

This makes a full ramp, from unity to zero or from zero to unity, take
exactly N samples. A ramp that starts from an intermediate gain keeps the
same slope and takes proportionally fewer. With g the gain of the last
sample of the previous pair, the pair gets

.. code-block:: text

   mute set:    g0 = max(g - d, 0),     g1 = max(g - 2d, 0)
   mute clear:  g0 = min(g + d, 2^32),  g1 = min(g + 2d, 2^32)

for its earlier and later sample, and g becomes g1. The gain is rounded to
15 fraction bits and applied to I and Q separately:

.. code-block:: text

   q = (g >> 17) + ((g >> 16) & 1)          (0 to 32768)
   y = (t * q + 16384) >> 15

The result needs no saturation. Unity gain passes t exactly, and g = 0 gives
exactly zero, so the last sample of a mute ramp and every sample after it
are zero.

The working mute bit and the working step d are loaded when the pair
carrying the token reaches the ramp register, and that pair is the first to
use them. A token loads the mute bit from ``OUT_CTRL`` bit 0. A forced
token (sideband force bit set) never clears it, because it loads the OR of
the working bit and ``OUT_CTRL`` bit 0. Every reset sets the working mute bit
and g = 0, so the output is zero after any reset until a token that is not
forced lands with the mute bit clear, and the unmute ramp then starts on the
pair carrying that token. Note that a change of ``OUT_RAMP`` alone, with the
mute bit unchanged, only changes the slope of a ramp in progress.

The step is formed from the active ``OUT_RAMP`` by a shift-subtract divider
that advances with ``adv``. It restarts when the active value changes and
finishes within 34 cycles with ``adv`` high, which is far less than the
latency from the ingress to the ramp register. It is therefore ready before
the token that carries the new value arrives.

Overpower detector
~~~~~~~~~~~~~~~~~~

DAC samples are numbered n from 0 after the path reset, pair b (the b-th
pair written to the egress buffer) holding samples 2b and 2b + 1. The
power of a sample y is formed exactly:

.. code-block:: text

   p(n) = y_I^2 + y_Q^2                     (0 to 2^31)

The detector uses a working threshold T (``OVP_THRESH`` bits 31:0) and a
working exponent k (``OVP_CTRL`` bits 2:0, values above 6 act as 6). Both
are loaded from the active group when the pair carrying the token is
written to the egress buffer, and that pair is the first checked with the
new values. A path reset loads T = 0 and k = 0 until the forced token
arrives, which reloads them. The detector fires on sample n when

.. code-block:: text

   T != 0   and   S(n) >= T * 2^k,   S(n) = sum over i = 0 to 2^k - 1 of p(n - i)

with p(m) = 0 for m < 0, so the mean power of the last 2\ :sup:`k` samples
has reached T. Both samples of every pair are checked. The sum S is at most
2\ :sup:`37` and is formed without loss from a 38-bit running sum of p.
The path reset clears the detector, so a sample whose check has not
finished when the reset is asserted does not fire.

Shutdown
~~~~~~~~

A fire on a sample of pair b sets the antenna's fault and puts the ramp
into the shut state from pair b + 10 on, that is from the pair written to
the egress buffer 10 beats after pair b. The fault and the shut state are
set in the same cycle, so a fault cleared at once still shuts the output.
In the shut state:

* the working mute bit is set, and a token loads it set whatever
  ``OUT_CTRL`` holds,
* the gain moves down by d\ :sub:`s` = 2\ :sup:`27` per sample in place
  of the working step d, following the mute formula of the ramp.

With g the gain of sample 2b + 19, sample 2b + 20 + j therefore has gain
max(g - (j + 1) 2\ :sup:`27`, 0). A full ramp takes 32 samples, and every
sample from 2b + 51 on is exactly zero, within 51 samples of the firing
sample. Samples 2b to 2b + 19 leave with the gain they would have had
without the fire.

The ramp stays in the shut state while the fault is set and leaves it at
the first pair that reaches it with the fault clear and g = 0. The working
mute bit is still set then, so the output stays zero until a token that
is not forced reaches the ramp with ``OUT_CTRL`` bit 0 clear, which starts
the normal unmute ramp with the working step. A path reset clears the shut
state together with the rest of the ramp, and the state is entered again
at once while the fault is set. A token that reaches the ramp in the shut
state still loads the working step d, which is used once the antenna is
unmuted.

A fire while the fault is already set changes nothing. The fault itself
and its clearing are
described in Humenne-DFE interface specification, Overpower shutdown.

Power meter
~~~~~~~~~~~

The meter uses p(n) of the same samples. A window of N samples may start
on either sample of a pair. For a window ending on sample e the meter
forms

.. code-block:: text

   POWER_SUM   = sum of p(n)                      (64 bits, exact)
   POWER_PEAK  = max of p(n)                      (32 bits)
   CCDF_COUNTi = count of n with p(n) >= CCDF_THRESHi, saturating at 2^32 - 1

over n = e - N + 1 to e. The last sample of a window reaches the meter in
the cycle of the third ``adv`` after its pair is written to the egress
buffer, and the snapshot is taken at the end of that cycle. The window
boundaries and the snapshot rules are
given in Humenne-DFE interface specification, Power meter and CCDF counters.

Egress
~~~~~~

The egress buffer is a four-entry FIFO that drives ``m_axis_tdata`` and
``m_axis_tvalid``. Each cycle with ``adv`` high writes one pair.

.. list-table::
   :header-rows: 1

   * - signal
     - function
   * - ``m_axis_tvalid``
     - registered, high while the buffer holds a pair, low in reset
   * - ``room_q``
     - registered, high when the buffer will hold at most three pairs at
       the start of the next cycle, so a write by ``adv`` in that cycle
       always finds space
   * - ``exit_tok``, ``exit_flip``
     - high for one cycle with ``adv`` when the pair written carries the
       token bit or the flip bit, forced tokens included
   * - ``out_quiet``
     - registered, high while the overpower fault is set, the working mute
       bit is set or g is below unity, updated with the ramp register

A pair is written into the egress buffer 7 cycles with ``adv`` high after
it was on ``s_data`` (3 for the trim and 4 for the ramp).
