Transmit ingress and CFR arithmetic
===================================

Each transmit path starts with ``hdfe_tx_ingress``, which buffers the
input stream and marks each accepted sample, followed by two instances of
``hdfe_cfr_stage``. A CFR stage finds local peaks of the magnitude above
its threshold, computes the excess of each peak over the threshold and
subtracts a stored cancellation pulse scaled by that excess. This document
gives the arithmetic of both units exactly, so that a bit-exact model can
be written from it.

Every value below is an integer. ``a >> k`` is floor(a / 2^k), also for
negative a, and ``a << k`` is a times 2^k. A sample x is the pair (I, Q)
of signed 16-bit integers with 15 fraction bits. Stage 2 works on the
output of stage 1 in the same way, with its own settings, generators and
pulse banks.

Ingress
-------

Buffer and flow
~~~~~~~~~~~~~~~

The ingress holds a two-entry first-in first-out buffer. ``s_axis_tready``
is a register. It is low while ``rst_n`` is low and otherwise high exactly
when the buffer will hold at most one sample after the current cycle. A
sample is accepted (``accept``) in a cycle where ``s_axis_tvalid`` and
``s_axis_tready`` are both high, and ``accept_sos`` is ``accept`` and
``s_axis_tuser``. ``ready_q`` is a register that is high while the buffer
holds a sample. The oldest sample and its sideband are presented on
``m_data`` and ``m_sb`` and leave the buffer on ``adv``. With ``tvalid``
and ``adv`` high in every cycle the ingress accepts one sample a clock
without bubbles. A path reset empties the buffer.

Marking
~~~~~~~

Each accepted sample gets its sideband bits in the cycle it is accepted.

.. list-table::
   :header-rows: 1

   * - bit
     - set when
   * - ``SOS`` (0)
     - ``s_axis_tuser`` is high
   * - ``SOT`` (1)
     - ``s_axis_tuser`` is high and a slot strobe is pending or
       ``slot_strobe`` is high in this cycle
   * - ``TOK`` (2)
     - ``land_tok`` is high, or the sample is forced
   * - ``FLIP`` (3)
     - ``land_flip`` is high, or the sample is forced
   * - ``FORCE`` (4)
     - the sample is the first one accepted after ``rst_n`` was released

A slot strobe becomes pending on ``slot_strobe`` and stops being pending
when a sample with ``tuser`` is accepted. The pending strobe is cleared by the hardware reset
only. A strobe that arrives while the path is in soft reset therefore
marks the first start of symbol accepted after release. ``mark_enter`` is
high in a cycle where the accepted sample carries ``TOK``, ``FLIP`` or
``FORCE``.

Counters
~~~~~~~~

Both counters are 32 bits, saturate at 0xFFFF_FFFF and are cleared only by
``hw_rst_n``. Neither counts while ``rst_n`` is low.

.. list-table::
   :header-rows: 1

   * - counter
     - counts a cycle in which
   * - ``stall_count``
     - ``ready_q`` is high and ``adv`` is low
   * - ``gap_count``
     - ``ready_q`` is low, after the first sample accepted since the
       hardware reset

CFR stage
---------

Samples are numbered n = 0, 1, 2 and so on in the order they enter the
stage after a path reset. The arithmetic below counts samples, never
clock cycles. Every register and RAM of the sample path advances on
``adv``, so stalls change nothing in the output.

Latency and output
~~~~~~~~~~~~~~~~~~

The stage latency is 192 samples. While sample n is presented on
``s_data``, ``m_data`` holds output sample n - 192 and ``m_sb`` holds the
sideband of input sample n - 192 unchanged. For n below 192 both are
zero. Output sample m is

.. code-block:: text

   y_I(m) = sat(x_I(m) - S_I(m))
   y_Q(m) = sat(x_Q(m) - S_Q(m))

where S is the correction sum defined below and sat limits to -32768 and
32767. With no pulse in flight S is zero and the stage is a pure delay of
192 samples. The latency does not depend on the settings or the pulses.

Settings
~~~~~~~~

The stage keeps a working copy of four settings from the active group, in
``CFR1_THRESH`` and ``CFR1_CTRL`` for stage 1 (``STAGE`` 0) and in
``CFR2_THRESH`` and ``CFR2_CTRL`` for stage 2.

.. list-table::
   :header-rows: 1

   * - setting
     - field
     - reset value
   * - threshold T
     - ``THRESH`` 15:0, unsigned
     - 0x7FFF
   * - enable
     - ``CTRL`` 0
     - 0
   * - pulse bank b
     - ``CTRL`` 1
     - 0
   * - half length h
     - ``CTRL`` 15:8, unsigned
     - 0

The working copy is loaded from ``act_grp`` on the advance that takes a
sample whose ``TOK`` or ``FORCE`` bit is set. Sample n is processed with
the working copy as it stands after its own advance, written W(n) below.
The settings of a peak are those of the peak sample, and they stay with
the peak until its pulse ends. A commit therefore never changes the
threshold, the bank or the half length of a peak detected before its
token, and a pulse of a peak detected after the token can reach up to 128
samples that precede it. The working copy is reset by ``hw_rst_n`` only,
and the forced token reloads it after a path reset.

Peak detection
~~~~~~~~~~~~~~

.. code-block:: text

   P(n)  = I(n)^2 + Q(n)^2                 unsigned, 32 bits, 30 fraction bits
   T2(n) = T(n)^2                          unsigned, 32 bits

Sample n is a peak when all of the following hold:

* the enable of W(n) is 1,
* P(n) > T2(n),
* P(n) > P(n - 1),
* P(n) >= P(n + 1).

Two neighbouring samples are never both peaks. The neighbours are compared
whatever their own settings, so only the enable of the peak sample
matters at an enable edge. Before sample 0 every sample counts as zero
(P(-1) = 0). P(n + 1) is always the next sample in the stream, however
many cycles a stall puts between the two.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

The reciprocal square root is computed for P of every peak (P >= 1).

.. code-block:: text

   z   = leading zeros of P as a 32-bit word
   s   = z - (z mod 2)                         even, 0 to 30
   Pn  = P << s                                2^30 <= Pn < 2^32
   U   = min((Pn >> 16) + ((Pn >> 15) & 1), 65535)
   i   = U >> 10                               16 to 63
   Y0  = seed(i)

U is the normalized power u = Pn / 2^32 with 16 fraction bits, and Y is
the reciprocal square root of u with 14 fraction bits. The seed table is

.. code-block:: text

   seed(i) = floor(16384 * sqrt(64 / (i + 0.5)) + 0.5)

which gives 32268 for i = 16 and 16448 for i = 63. Two Newton steps
follow, Y1 = newton(U, Y0) and Y2 = newton(U, Y1), each rounded after every
product:

.. code-block:: text

   A1 = U * Y
   B  = (A1 >> 15) + ((A1 >> 14) & 1)          u y, 15 fraction bits
   A2 = B * Y
   C  = (A2 >> 14) + ((A2 >> 13) & 1)          u y^2, 15 fraction bits
   H  = (98304 - C + 1) >> 1                   (3 - u y^2) / 2, 15 fraction bits
   A3 = Y * H
   newton(U, Y) = (A3 >> 15) + ((A3 >> 14) & 1)

Over the whole range of U every intermediate fits 16 unsigned bits, and Y2
is within 1.5 LSB of 16384 / sqrt(U / 65536). The reciprocal square root
of the power with 30 fraction bits is then Y2 / 2^14 times 2^(s/2 - 1).

Excess
~~~~~~

The excess is ``x (1 - T / |x|)``. The factor ``G = 1 - T / |x|`` is
formed with 15 fraction bits, T taken from W(p) of the peak p.

.. code-block:: text

   M  = T * Y2                                 unsigned, 32 bits
   e  = 15 - s / 2                             0 to 15
   K  = (M + (2^e >> 1)) >> e                  T / |x|, 15 fraction bits
   G  = min(max(32768 - K, 0), 32767)
   E_I = (I(p) * G + 16384) >> 15
   E_Q = (Q(p) * G + 16384) >> 15

E is the complex excess of the peak, signed 16 bits with 15 fraction bits.
K rounds half up, and K = M when e = 0.

Allocation
~~~~~~~~~~

The eight generators are numbered 0 to 7. Each peak goes to the
lowest-numbered free generator, in the order of the peaks. A generator
that took peak p is free again for a later peak p' when

.. code-block:: text

   p' >= p + 34 + k1(p)

with k1 defined below. A peak that finds no free generator gets no pulse
and increments ``miss_count``, which saturates at 0xFFFF_FFFF and is
cleared only by ``hw_rst_n``.

A peak p is allocated on the advance that takes sample p + 25. A path
reset frees every generator and drops the peaks that have not been
allocated. A peak among the last 25 samples before a reset therefore gets
no pulse and is not counted as a miss.

Pulse playback
~~~~~~~~~~~~~~

A generator plays the taps of pulse bank b and half length h of W(p):

.. code-block:: text

   k0 = max(128 - h, 0)
   k1 = min(128 + h, 255)

Tap k, with k0 <= k <= k1, is applied to output sample p + k - 128, so
the centre tap 128 falls on the peak sample. A tap is the complex value
(t_I, t_Q) stored at tap k of bank b, with 15 fraction bits. The
contribution of the generator to output sample m, with k = m - p + 128,
is

.. code-block:: text

   R_I = E_I * t_I - E_Q * t_Q
   R_Q = E_I * t_Q + E_Q * t_I
   c_I = (R_I + 16384) >> 15
   c_Q = (R_Q + 16384) >> 15

and zero outside k0 to k1. The correction sum S(m) adds c over the eight
generators without rounding or saturation (21 bits signed). The taps
read are those in the bank when the peak is allocated, because the bank
cannot be written while a generator reads it.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - value
     - signedness
     - bits
     - fraction bits
   * - I, Q, taps
     - signed
     - 16
     - 15
   * - T
     - unsigned
     - 16
     - 15
   * - P, T2
     - unsigned
     - 32
     - 30
   * - U
     - unsigned
     - 16
     - 16
   * - Y0, Y1, Y2
     - unsigned
     - 16
     - 14
   * - B, C, H
     - unsigned
     - 16
     - 15
   * - M
     - unsigned
     - 32
     - 29
   * - K
     - unsigned
     - 32
     - 15
   * - G
     - unsigned
     - 15
     - 15
   * - E
     - signed
     - 16
     - 15
   * - R
     - signed
     - 33
     - 30
   * - c
     - signed
     - 18
     - 15
   * - S
     - signed
     - 21
     - 15

Pulse banks
-----------

Each stage has two pulse banks of 256 taps. Bank b is one single-port RAM
of 64 words of 256 bits, of which words 0 to 31 are used. Tap t is in
word t >> 3, bits 32 (t mod 8) + 31 to 32 (t mod 8), with I in the lower
16 bits. The eight generators share a bank's port in a fixed rotation of
one cycle each in every eight and read two words ahead of the tap they
play.

Bus access
~~~~~~~~~~

The target port ``s_pulse_req`` addresses 128-bit words. Word index a
holds taps 4 (a mod 64) to 4 (a mod 64) + 3 of bank a >> 6, tap 4 (a mod
64) + j in bits 32 j + 31 to 32 j. A write changes the 32-bit taps whose
``wen`` bit is set.

An access to bank b is accepted only when all of these hold in the cycle
the request is taken:

* ``rst_n`` is high,
* ``tok_busy`` is low,
* the pulse bank bit of the stage's ``CTRL`` word in ``act_grp`` is not b,
* the bank of the working copy is not b,
* no generator reads bank b.

Otherwise the access answers ``rsp_err`` and changes nothing. A write is
checked again in the next cycle, when the word is written, and it answers
``rsp_err`` without writing if the conditions no longer hold then. A
commit that lands while a write is in progress therefore never lets the
write reach a bank that has just become active.

A generator that took peak p reads its bank from the advance that takes
sample p + 25 up to and including the advance that takes sample
p + 58 + k1. It counts as reading from the cycle after the first of these
advances up to and including the cycle of the second.

Every request gets one response exactly two cycles after it is taken,
with ``rsp_rdata`` zero for writes and refused reads. A write is a
read-modify-write of the 256-bit word, so ``req_ready`` is low in the
cycle after an accepted write. ``req_ready`` is otherwise high, also
during a path reset, because the port is reset by ``hw_rst_n`` only.
