Humenne-DFE interface specification
===================================

Humenne-DFE is a transmit digital front end for up to four antennas on one
368.64 MHz clock. Each antenna takes one complex baseband sample a clock,
passes it through two crest-factor reduction stages, a 2x halfband
interpolator, a polar clip and a LUT predistorter, and hands two samples a
clock to the DAC transport. One observation input, one capture buffer and
one adaptation engine are shared by all antennas. Software reaches the
registers over APB4 and the memories over a 128-bit AXI4 window.

This document states what is seen at the ports and registers. The
arithmetic of the CFR stages is
given in Transmit ingress and CFR arithmetic, that of the
other datapath stages in Humenne-DFE datapath arithmetic, and
the observation path in
Humenne-DFE observation path.

Builds
------

Both builds are parameter sets of ``hdfe_top``.

.. list-table::
   :header-rows: 1

   * - parameter
     - large build
     - small build
   * - ``NUM_ANT`` (antennas)
     - 4
     - 2
   * - ``NUM_LUT`` (LUTs per antenna)
     - 12
     - 8
   * - ``NUM_COEF`` (coefficients per antenna)
     - 40
     - 24
   * - ``NUM_LANES`` (Gram lanes)
     - 64
     - 32
   * - ``AXI_ID_W`` (AXI ID width)
     - 4
     - 4

Ports
-----

Every port is synchronous to ``clk``. Per-antenna streams are packed
vectors, antenna 0 in the least significant slice. The APB port is an APB4
completer and the AXI port an AXI4 subordinate without lock, cache,
protection, QoS, region or user signals.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - function
   * - ``clk``
     - in
     - 1
     - 368.64 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, already synchronized by the SoC
   * - ``s_axis_tx_tdata``
     - in
     - 32 x ``NUM_ANT``
     - baseband sample per antenna
   * - ``s_axis_tx_tuser``
     - in
     - ``NUM_ANT``
     - start of symbol, one per antenna
   * - ``s_axis_tx_tvalid``, ``s_axis_tx_tready``
     - in, out
     - ``NUM_ANT``
     - stream handshake per antenna
   * - ``m_axis_dac_tdata``
     - out
     - 64 x ``NUM_ANT``
     - two DAC samples a beat per antenna
   * - ``m_axis_dac_tvalid``, ``m_axis_dac_tready``
     - out, in
     - ``NUM_ANT``
     - stream handshake per antenna
   * - ``s_axis_obs_tdata``
     - in
     - 64
     - two observation samples a beat
   * - ``s_axis_obs_tvalid``, ``s_axis_obs_tready``
     - in, out
     - 1
     - observation handshake, ``tready`` low in a hardware or engine reset
       and in the cycle after it and high otherwise
   * - ``obs_ant_sel``
     - out
     - 2
     - antenna routed to the observation receiver
   * - ``obs_settle``
     - out
     - 1
     - high while the RF switch is settling after a change of ``obs_ant_sel``
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address
   * - ``s_apb_psel``
     - in
     - 1
     - select
   * - ``s_apb_penable``
     - in
     - 1
     - enable, high in the access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - write when high, read when low
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write strobes, one a byte
   * - ``s_apb_pprot``
     - in
     - 3
     - protection type, ignored
   * - ``s_apb_pready``
     - out
     - 1
     - high in the second cycle of every access phase
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, zero outside the cycle that presents it
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response, zero outside the cycle that presents it
   * - ``s_axi_awid``
     - in
     - ``AXI_ID_W``
     - write address ID, returned on ``bid``
   * - ``s_axi_awaddr``
     - in
     - 24
     - write byte address
   * - ``s_axi_awlen``
     - in
     - 8
     - write burst length minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - write beat size, 4 (16 bytes) only
   * - ``s_axi_awburst``
     - in
     - 2
     - write burst type, INCR only
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axi_wdata``
     - in
     - 128
     - write data
   * - ``s_axi_wstrb``
     - in
     - 16
     - write strobes, one a byte
   * - ``s_axi_wlast``
     - in
     - 1
     - last write beat, not checked
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axi_bid``
     - out
     - ``AXI_ID_W``
     - write response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - write response, OKAY, SLVERR or DECERR
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axi_arid``
     - in
     - ``AXI_ID_W``
     - read address ID, returned on ``rid``
   * - ``s_axi_araddr``
     - in
     - 24
     - read byte address
   * - ``s_axi_arlen``
     - in
     - 8
     - read burst length minus one
   * - ``s_axi_arsize``
     - in
     - 3
     - read beat size, 4 (16 bytes) only
   * - ``s_axi_arburst``
     - in
     - 2
     - read burst type, INCR only
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axi_rid``
     - out
     - ``AXI_ID_W``
     - read data ID
   * - ``s_axi_rdata``
     - out
     - 128
     - read data
   * - ``s_axi_rresp``
     - out
     - 2
     - read response, OKAY, SLVERR or DECERR
   * - ``s_axi_rlast``
     - out
     - 1
     - last beat of a read burst
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1
     - read data handshake
   * - ``time_count``
     - in
     - 64
     - time count from the timing unit, one count a clock cycle
   * - ``slot_strobe``
     - in
     - 1
     - one-cycle pulse at the start of each slot
   * - ``irq``
     - out
     - 1
     - level interrupt, registered

Sample formats
--------------

A complex sample is 32 bits: I in bits 15:0 and Q in bits 31:16, each a
signed two's complement value with 15 fraction bits (full scale 1.0 is
not reached, the largest value is 32767/32768). A DAC or observation beat
holds two samples, the earlier in bits 31:0 and the later in bits 63:32.
Pulse taps use the same format. LUT entries use I in bits 15:0 and Q in
bits 31:16 with 14 fraction bits, so unity gain is 0x0000_4000.

Transmit path
-------------

An antenna's path accepts a sample whenever its skid buffer has room and
is not in reset. In normal operation ``tvalid`` and ``tready`` are high
every cycle and the path never stalls. The path advances only when a
sample is waiting at its input and the egress buffer has room, so every
accepted sample produces exactly one DAC beat. Counting input samples and
DAC beats from 0 after a reset of the path, DAC beat n carries samples
2(n - L) and 2(n - L) + 1 of the interpolated stream, where sample 2k is
input sample k after the interpolator. The latency L is 443 input
samples, in both builds and for every setting and commit. The first L
beats after a reset carry zeros.

.. list-table:: Latency by stage, in input samples
   :header-rows: 1

   * - stage
     - latency
   * - CFR stage 1 and CFR stage 2
     - 192 each
   * - halfband interpolator
     - 13
   * - polar clip
     - 11
   * - basis front end and actuator
     - 28
   * - output trim and ramp
     - 7

Every sample carries a start-of-symbol bit (from ``tuser``), a
start-of-slot bit (set on the first start of symbol accepted at or after a
``slot_strobe``) and three token bits (token, flip and forced token) down
the whole path. On the 737.28 Msps side these ride on the earlier sample
of a pair.

Registers
---------

The register file is 32 bits wide on a 16-bit byte address. Address bits
1:0 are ignored, so an access with them nonzero acts on the word at the
address with them cleared. Accesses to an address that is not listed, to
an antenna block beyond ``NUM_ANT``, writes to read-only registers and
refused writes complete with ``pslverr`` high and change nothing.
``pstrb`` selects the bytes written. A write with ``pstrb`` zero changes
nothing and starts nothing (no commit request, cancel, W1C clear or
single-shot capture). It completes without error at every listed address,
also where the register is read-only or a write with bytes selected would
be refused, and answers ``pslverr`` at an address that is not listed or
lies in an antenna block beyond ``NUM_ANT``. ``pprot`` is ignored.

Every access takes exactly one wait state. In the first cycle of the
access phase ``pready`` is low and the access acts: a write takes effect,
a ``TIME_LO`` read latches ``TIME_HI``, and the read data and ``pslverr``
are captured from the state before the write. In the second cycle
``pready`` is high and presents them. Outside that cycle ``prdata`` and
``pslverr`` are zero. Wherever this document refers to the cycle of an
APB read or write, it means the first cycle of its access phase.

Every access must begin with a setup phase and hold ``paddr``,
``pwrite``, ``pwdata`` and ``pstrb`` unchanged from its setup phase to its
end, as APB4 requires. The register file decodes a ``COMMIT_CTRL`` write,
a write to ``OVP_STATUS`` or ``METER_STATUS`` and the selection of an
engine register from the values of its setup phase, and the access acts in
the first cycle of the access phase like any other. A setup phase that no
access phase follows, as when the requester is reset with the block and
drops ``psel``, acts on nothing.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4844_4645
     - identifies the block
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - 7:0 ``NUM_ANT``, 15:8 ``NUM_LUT``, 23:16 ``NUM_COEF``, 31:24
       ``NUM_LANES``
   * - 0x0008
     - ``SOFT_RESET``
     - RW
     - 0
     - bit a holds antenna a's transmit path in reset, bit 8 holds the
       observation and adaptation engine in reset, for as long as the bit
       is one. A reset holds from the second cycle after the APB write that
       sets its bit up to and including the first cycle after the write
       that clears it. ``s_axis_tx_tready`` of a released path and
       ``s_axis_obs_tready`` of a released engine rise in the third cycle
       after the write that clears the bit. Bits for antennas beyond
       ``NUM_ANT`` and the other bits read zero.
   * - 0x000C
     - ``TIME_LO``
     - RO
     - live
     - time count bits 31:0; a read also latches bits 63:32 for ``TIME_HI``
   * - 0x0010
     - ``TIME_HI``
     - RO
     - 0
     - time count bits 63:32 latched by the last ``TIME_LO`` read
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - sticky event bits, listed below
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit, stored only where
       ``IRQ_STATUS`` has the bit
   * - 0x0028
     - ``IRQ_PENDING``
     - RO
     - 0
     - ``IRQ_STATUS`` and ``IRQ_ENABLE``

.. list-table:: ``IRQ_STATUS`` bits (bit a + antenna)
   :header-rows: 1

   * - bits
     - event
     - C header
   * - 3:0
     - commit tag rejected (too close, in the past, or a time-count jump
       while armed)
     - ``HDFE_IRQ_REJECT_LSB``
   * - 7:4
     - commit request refused because a commit was pending or in flight,
       or the request was malformed
     - ``HDFE_IRQ_REFUSE_LSB``
   * - 11:8
     - flip refused (software flip bit while the engine owns the banks or
       the LUT port holds a write, an engine flip refused at once or at
       landing, or a pending engine flip dropped by a path soft reset or an
       owner change)
     - ``HDFE_IRQ_FLIPREF_LSB``
   * - 15:12
     - commit landed
     - ``HDFE_IRQ_LANDED_LSB``
   * - 19:16
     - overpower shutdown (the detector fired while the fault was clear)
     - ``HDFE_IRQ_OVERPWR_LSB``
   * - 23:20
     - power meter snapshot taken
     - ``HDFE_IRQ_METER_LSB``
   * - 24
     - capture done
     - ``HDFE_IRQ_CAP_DONE``
   * - 25
     - capture discarded
     - ``HDFE_IRQ_CAP_DISCARD``
   * - 26
     - adaptation halted on any antenna
     - ``HDFE_IRQ_ADAPT_HALT``
   * - 27
     - matrix ready (accumulation of a capture finished)
     - ``HDFE_IRQ_MAT_READY``
   * - 28
     - solver refused a matrix
     - ``HDFE_IRQ_SOLVE_REF``
   * - 29
     - rollback decided by an evaluation
     - ``HDFE_IRQ_ROLLBACK``
   * - 30
     - slot label lost on any antenna (Humenne-DFE observation path,
       section Slot labels)
     - ``HDFE_IRQ_LABEL_OVF``

Bits for antennas beyond ``NUM_ANT`` and reserved bits (31) read zero.
An event sets its bit in the clock edge at the end of the cycle in which
it happens, and an event in the same cycle as a write of one to its bit
leaves the bit set. ``irq`` is high exactly in the cycles in which
``IRQ_PENDING`` reads nonzero. It changes in the same clock edge as the
``IRQ_STATUS`` or ``IRQ_ENABLE`` bit that causes the change, so an enabled
event raises it in the cycle after the event, and a write that clears the
last pending bit lowers it in the cycle after the write. An ``IRQ_ENABLE``
write in the cycle of an event acts in the same edge as the event: ``irq``
rises in the next cycle if the written enable of the event's bit is one.

Per-antenna registers
~~~~~~~~~~~~~~~~~~~~~

Antenna a's block starts at 0x1000 + 0x400 a.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - function
   * - 0x000 to 0x034
     - shadow group
     - RW
     - settings written by software, see the group table
   * - 0x080 to 0x0B4
     - active group
     - RO
     - settings in force, same layout at offset 0x80
   * - 0x100
     - ``COMMIT_CTRL``
     - RW
     - 1:0 ``MODE`` (0 tag, 1 next start of symbol, 2 next sample),
       4 ``FLIP``, 8 ``REQUEST`` (write one), 9 ``CANCEL`` (write one);
       reads return the mode and flip bit of the pending software
       commit, and zero while none is pending
   * - 0x104
     - ``TAG_LO``
     - RW
     - time tag bits 31:0
   * - 0x108
     - ``TAG_HI``
     - RW
     - time tag bits 63:32
   * - 0x10C
     - ``COMMIT_STATUS``
     - RO
     - 0 software commit pending, 1 software commit in flight, 2 engine
       flip pending, 3 engine flip in flight, 4 active LUT bank, 5 the
       engine owns the LUT banks, 6 a pending or in-flight software commit
       carries a flip, 9:8 mode of the pending software commit (zero while
       none is pending)
   * - 0x110
     - ``EPOCH``
     - RO
     - configuration epoch, 32 bits, wraps
   * - 0x114
     - ``ADAPT_CTRL``
     - RW
     - 0 adaptation enable (requested); the effective owner is
       ``COMMIT_STATUS`` bit 5
   * - 0x118
     - ``OBS_ANT_CTRL``
     - RW
     - 0 observation enable, 25:16 coarse observation delay in beats
   * - 0x120
     - ``STALL_COUNT``
     - RO
     - cycles in which the path held a sample but could not advance
   * - 0x124
     - ``GAP_COUNT``
     - RO
     - cycles after the first accepted sample with the input buffer empty,
       not counting the cycles of a path reset
   * - 0x128
     - ``CFR1_MISS``
     - RO
     - stage 1 peaks that found no free generator
   * - 0x12C
     - ``CFR2_MISS``
     - RO
     - stage 2 peaks that found no free generator
   * - 0x130
     - ``CLIP_COUNT``
     - RO
     - samples scaled by the polar clip
   * - 0x134
     - ``DPD_SAT``
     - RO
     - actuator output samples saturated
   * - 0x140
     - ``OVP_STATUS``
     - W1C
     - 0 overpower fault, see Protection and statistics
   * - 0x144
     - ``METER_STATUS``
     - W1C
     - 0 snapshot ready, 1 snapshot overrun
   * - 0x148
     - ``METER_LEN``
     - RW
     - window length in DAC samples, 32 bits, reset 0x0001_0000
   * - 0x14C
     - ``METER_WINDOW``
     - RO
     - length of the snapshot's window
   * - 0x150
     - ``POWER_SUM_LO``
     - RO
     - sum of the sample powers of the snapshot's window, bits 31:0
   * - 0x154
     - ``POWER_SUM_HI``
     - RO
     - bits 63:32
   * - 0x158
     - ``POWER_PEAK``
     - RO
     - largest sample power of the snapshot's window
   * - 0x180 to 0x1BC
     - ``COEF_MAP0`` to ``COEF_MAP15``
     - RW
     - coefficient table, one byte a coefficient, coefficient 4 w + i in
       byte i of word w: 3:0 LUT k, 6:4 power p. Words beyond
       ``NUM_COEF`` / 4 read zero and ignore writes. Writes answer
       ``pslverr`` while the engine owns the antenna's LUT banks or a run
       of the antenna is in progress. Bit 7 of each byte reads zero.
       Reset to the default table below.
   * - 0x1C0 to 0x1FC
     - adaptation status
     - RO
     - see the adaptation engine registers
   * - 0x200 to 0x21C
     - ``CCDF_THRESH0`` to ``CCDF_THRESH7``
     - RW
     - power threshold of CCDF counter i at 0x200 + 4 i, 32 bits, reset 0
   * - 0x220 to 0x23C
     - ``CCDF_COUNT0`` to ``CCDF_COUNT7``
     - RO
     - samples of the snapshot's window whose power is at or above
       ``CCDF_THRESHi``, at 0x220 + 4 i

Counters are 32 bits, saturate at the top and are cleared only by the
hardware reset. Offsets 0x15C to 0x17C, between the power meter and the
coefficient table, answer with ``pslverr``.

The hardware reset sets every register of the block to zero except the
settings groups, ``METER_LEN`` and ``COEF_MAP``, whose reset values are
given with them. After the reset ``COMMIT_CTRL`` and ``COMMIT_STATUS``
therefore read zero: nothing is pending or in flight, bank 0 is active and
software owns the LUT banks. A soft reset changes none of these
registers except the commit state, the epoch and the ``ADAPT_STAT``
fields named under `Adaptation engine registers`_ (see `Resets`_).

Settings group
~~~~~~~~~~~~~~

The shadow group is at offsets 0x000 to 0x034 and the active group at
0x080 to 0x0B4. The hardware reset loads both with the defaults below.
Group offsets 0x038 and 0x03C are reserved and answer with ``pslverr``.
Bits that the table does not list are not stored: they read zero in
both groups, and writes to them are ignored.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - default
     - fields
   * - 0x00
     - ``CFR1_THRESH``
     - 0x0000_7FFF
     - 15:0 stage 1 magnitude threshold, unsigned, 15 fraction bits
   * - 0x04
     - ``CFR1_CTRL``
     - 0
     - 0 enable, 1 pulse bank, 15:8 pulse half length h (values above 128
       act as 128)
   * - 0x08
     - ``CFR2_THRESH``
     - 0x0000_7FFF
     - as ``CFR1_THRESH`` for stage 2
   * - 0x0C
     - ``CFR2_CTRL``
     - 0
     - as ``CFR1_CTRL`` for stage 2
   * - 0x10
     - ``CLIP_CEIL``
     - 0x0000_7FFF
     - 15:0 polar clip ceiling, unsigned, 15 fraction bits
   * - 0x14
     - ``DPD_CTRL``
     - 0x4000_0001
     - 0 actuator bypass, 31:16 LUT index scale, unsigned, 14 fraction
       bits
   * - 0x18
     - ``DPD_DELAY0``
     - see below
     - LUTs 0 to 3, one byte each: 2:0 signal delay m, 6:4 envelope
       delay e
   * - 0x1C
     - ``DPD_DELAY1``
     - see below
     - LUTs 4 to 7
   * - 0x20
     - ``DPD_DELAY2``
     - see below
     - LUTs 8 to 11 (large build; reads zero and ignores writes in the
       small build)
   * - 0x24
     - ``TRIM``
     - 0x0000_4000
     - complex output gain, 15:0 real part, 31:16 imaginary part, each
       signed with 14 fraction bits
   * - 0x28
     - ``OUT_CTRL``
     - 0x0000_0001
     - 0 mute
   * - 0x2C
     - ``OUT_RAMP``
     - 0x0000_0040
     - 15:0 mute and unmute ramp length in DAC samples
   * - 0x30
     - ``OVP_THRESH``
     - 0
     - 31:0 overpower threshold T on the mean sample power, unsigned, in
       units of one LSB squared; 0 turns the detector off
   * - 0x34
     - ``OVP_CTRL``
     - 0
     - 2:0 averaging exponent k, the mean is taken over 2\ :sup:`k` DAC
       samples (values above 6 act as 6)

A cancellation pulse is centred on tap 128. Half length h plays taps
128 - h to 128 + h, limited to 0 to 255, and treats every other tap as
zero. The delays m and e count samples within an 8-sample window whose
centre tap is 4.

Default coefficient set
~~~~~~~~~~~~~~~~~~~~~~~

The hardware reset loads every antenna with the coefficient set that the
closed-loop measurements use: the ``DPD_DELAY`` words of the settings
group (shadow and active) and the ``COEF_MAP`` words below. ``COEF_MAP``
words that are not listed reset to zero.

.. list-table::
   :header-rows: 1

   * - register
     - large build
     - small build
   * - ``DPD_DELAY0``
     - 0x7766_5544
     - 0x3366_5544
   * - ``DPD_DELAY1``
     - 0x7665_5433
     - 0x5665_4554
   * - ``DPD_DELAY2``
     - 0x3467_5645
     - 0 (not stored)
   * - ``COEF_MAP0``
     - 0x3020_1000
     - 0x3020_1000
   * - ``COEF_MAP1``
     - 0x0160_5040
     - 0x0160_5040
   * - ``COEF_MAP2``
     - 0x4131_2111
     - 0x0231_2111
   * - ``COEF_MAP3``
     - 0x3222_1202
     - 0x1303_2212
   * - ``COEF_MAP4``
     - 0x0423_1303
     - 0x2515_2414
   * - ``COEF_MAP5``
     - 0x2515_2414
     - 0x2717_2616
   * - ``COEF_MAP6``
     - 0x3626_1635
     - 0
   * - ``COEF_MAP7``
     - 0x2818_2717
     - 0
   * - ``COEF_MAP8``
     - 0x3929_1938
     - 0
   * - ``COEF_MAP9``
     - 0x2B1B_2A1A
     - 0

In the large build LUTs 0 to 11 have the delays (m, e) (4, 4), (5, 5),
(6, 6), (7, 7), (3, 3), (4, 5), (5, 6), (6, 7), (5, 4), (6, 5), (7, 6) and
(4, 3), and carry powers 0 to 6, 0 to 4, 0 to 3, 0 to 2, 0 to 2, 1 to 3,
1 to 3, 1 to 2, 1 to 3, 1 to 3, 1 to 2 and 1 to 2. In the small build LUTs
0 to 7 have the delays (4, 4), (5, 5), (6, 6), (3, 3), (4, 5), (5, 4),
(5, 6) and (6, 5), and carry powers 0 to 6, 0 to 3, 0 to 2, 0 to 1 and
1 to 2 for each of the last four. Coefficients are numbered by LUT and
then by power.

Observation registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x0400
     - ``OBS_CTRL``
     - RW
     - 0 continuous captures, 1 single-shot request (write one, reads
       zero), 2 hold, 3 clear ``OBS_STATUS`` bit 6 (write one, reads
       zero)
   * - 0x0404
     - ``OBS_SETTLE``
     - RW
     - 15:0 settle time in cycles after every change of ``obs_ant_sel``
   * - 0x0408
     - ``OBS_STATUS``
     - RO
     - 0 capture busy, 1 buffer holds a finished capture, 2 held (bit 1
       and ``OBS_CTRL`` bit 2), 3 TDD pattern aligned, 5:4 antenna
       selected (``obs_ant_sel``), 6 a slot label has been lost (sticky)
   * - 0x040C
     - ``CAP_TAG``
     - RO
     - 1:0 antenna, 4 live LUT bank, 31:16 epoch bits 15:0 of the last
       finished capture
   * - 0x0410
     - ``CAP_TIME_LO``
     - RO
     - time count at the first sample of the last finished capture, bits
       31:0
   * - 0x0414
     - ``CAP_TIME_HI``
     - RO
     - bits 63:32
   * - 0x0418
     - ``CAP_REASON``
     - RO
     - 3:0 reason code of the last discard, 0 before the first
   * - 0x041C
     - ``CAP_DONE``
     - RO
     - finished captures
   * - 0x0420
     - ``CAP_DISCARDS``
     - RO
     - discarded captures
   * - 0x0424
     - ``TDD_CTRL``
     - RW
     - 5:0 slots in the downlink pattern (1 to 40). A value of 0 acts as
       1, and values above 40 act as 40. The field reads back as written
   * - 0x0428
     - ``TDD_T0_LO``
     - RW
     - pattern slot 0 starts at the first slot strobe whose time count is
       at or after this value, bits 31:0
   * - 0x042C
     - ``TDD_T0_HI``
     - RW
     - bits 63:32
   * - 0x0500 to 0x059C
     - ``DL_PATTERN``
     - RW
     - slot k at 0x0500 + 4 k (k = 0 to 39): 13:0, bit s set when symbol
       s of that slot is downlink

Every observation register reads zero after the hardware reset.
``CAP_DONE`` and ``CAP_DISCARDS`` are 32-bit counters that saturate at the
top. What the engine soft reset keeps is
listed in Humenne-DFE observation path,
section Resets.

The discard reason codes are 1 epoch change, 2 antenna muted or
ramping, 3 path stall, 4 observation gap, 5 symbol that is not downlink,
6 soft reset and 7 slot labels lost. When several conditions meet in one
cycle, ``CAP_REASON`` records the first in the order 6, 1, 2, 3, 4, 5, 7.
A condition that the capture sees in its last busy cycle discards it
instead of finishing it (Humenne-DFE observation path, section Discards, gives
the cycles in which each condition is seen).

The observation schedule takes an antenna only while ``OBS_ANT_CTRL``
bit 0 is set, the output is neither muted nor ramping, the path is out of
reset and the path has advanced in one of the last 1,024 cycles. An
antenna whose input stops or whose DAC holds ``tready`` low is therefore
skipped, and a capture that waits for it is given up, until its samples
flow again (Humenne-DFE observation path, section Schedule, gives the exact
cycles).

A capture that starts in cycle c (the cycle whose time count ``CAP_TIME``
records) with coarse observation delay D takes its last observation beat
in cycle c + D + 8191, its last sample cycle. It checks every beat one
cycle after the beat arrives, so ``OBS_STATUS`` bit 0 reads one from
cycle c + 1 to c + D + 8192, its last busy cycle. A capture that is not
discarded finishes in its last busy cycle, and ``OBS_STATUS`` bit 1 reads
one from the next cycle (Humenne-DFE observation path, sections Samples and
Finish).

``OBS_STATUS`` bit 1 is set when a capture finishes and cleared when a
capture starts or the bus writes the capture buffer.

``OBS_STATUS`` bit 6 is set when any antenna loses a slot label, in the
same edge as ``IRQ_STATUS`` bit 30. It is cleared by the hardware reset
and by writing one to ``OBS_CTRL`` bit 3. A loss in the cycle of that
write leaves the bit set. The engine soft reset does not clear it.

A single-shot request is taken in the cycle after the ``OBS_CTRL`` write
and stays pending until a capture finishes. The capture clears a request
taken before its last busy cycle. A request taken in the last busy cycle
or later stays pending, so a write in the cycle before the last busy
cycle, or in the last busy cycle itself, asks for another capture.

Adaptation engine registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine's global registers are at 0x0800 to 0x0FFC. Addresses in that
range that are not listed answer with ``pslverr``. FP32 registers hold
IEEE single-precision values. Every engine register is reset by ``rst_n``
only and keeps its value through the soft resets. Read-only registers
answer a write with ``pslverr``, and fields not listed read zero.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0800
     - ``ENG_CTRL``
     - RW
     - 0
     - 0 matrix only: process every finished capture through alignment and
       accumulation, then stop
   * - 0x0804
     - ``ADAPT_MU``
     - RW
     - 0x0000_4000
     - 15:0 damping mu, unsigned, 15 fraction bits
   * - 0x0808
     - ``ADAPT_DELTA``
     - RW
     - 0x3586_37BD
     - diagonal loading delta, FP32 (1e-6)
   * - 0x080C
     - ``ADAPT_PIVOT``
     - RW
     - 0x3649_539C
     - smallest pivot of the condition check as a fraction of its
       diagonal entry, with every diagonal entry loaded by one eighth of
       this fraction, FP32 (3e-6)
   * - 0x0810
     - ``ADAPT_MARGIN``
     - RW
     - 0x4080_0000
     - error power rise that causes a rollback, as a ratio, FP32 (4.0)
   * - 0x0814
     - ``ADAPT_CEIL``
     - RW
     - 0x3DCC_CCCD
     - error power ceiling, FP32 (0.1)
   * - 0x0818
     - ``ADAPT_LIMITS``
     - RW
     - 0x0040_0043
     - 3:0 consecutive rollbacks (3), 7:4 consecutive refusals (4), 31:16
       saturated entries in one build (64); a limit of zero is off
   * - 0x081C
     - ``ADAPT_MIN_E``
     - RW
     - 0x3F80_0000
     - smallest capture energy accepted, FP32 (1.0)
   * - 0x0820
     - ``ADAPT_MIN_N``
     - RW
     - 0x0000_2000
     - 15:0 fewest valid samples accepted
   * - 0x0840
     - ``ENG_STATUS``
     - RO
     - 0
     - 0 processing, 1 the memory holds a finished matrix, 2 the last
       run's alignment failed (cleared when a run starts), 5:4 antenna of
       the current or last run,
       11:8 phase, 15:12 reason of the last solver refusal (0 until the
       first refusal, kept through accepted solves)
   * - 0x0844
     - ``ENG_MAT_CYC``
     - RO
     - 0
     - cycles from the end of the last processed capture to its matrix,
       saturating at 2\ :sup:`32` - 1
   * - 0x0848
     - ``ENG_ACC_CYC``
     - RO
     - 0
     - cycles of the last accumulation, saturating at 2\ :sup:`32` - 1
   * - 0x084C
     - ``ENG_PASSES``
     - RO
     - 0
     - 7:0 passes of the last accumulation
   * - 0x0850
     - ``ALIGN_LAG``
     - RO
     - 0
     - 7:0 integer lag, signed
   * - 0x0854
     - ``ALIGN_FRAC``
     - RO
     - 0
     - fractional lag, FP32
   * - 0x0858
     - ``ALIGN_GAIN_I``
     - RO
     - 0
     - complex gain, real part, FP32
   * - 0x085C
     - ``ALIGN_GAIN_Q``
     - RO
     - 0
     - complex gain, imaginary part, FP32
   * - 0x0860
     - ``ALIGN_ERR``
     - RO
     - 0
     - error power of the last aligned capture, FP32
   * - 0x0864
     - ``ALIGN_PEAK``
     - RO
     - 0
     - largest abs(z)^2 of the last aligned capture, FP32
   * - 0x0868
     - ``ENG_VALID``
     - RO
     - 0
     - terms of one pass of the last accumulation (N of the energy entry,
       16,249), the value compared with ``ADAPT_MIN_N``
   * - 0x086C
     - ``ENG_ABORTS``
     - RO
     - 0
     - aborted processing runs, saturating at 2\ :sup:`32` - 1

A run takes ``ENG_CTRL``, ``ADAPT_MARGIN``, ``ADAPT_CEIL`` and
``ADAPT_LIMITS`` bits 7:0 in the cycle it starts, the cycle before
``ENG_STATUS`` bit 0 rises, and keeps them to its end, including the halt
decided when its rollback lands. A write during the run acts from the
next run. The solver takes its settings when the solve starts and the
builder ``ADAPT_MU`` and ``ADAPT_LIMITS`` bits 31:16 when the build starts
(Humenne-DFE solver and Adaptation engine).

``ENG_STATUS`` bit 1 is cleared when an accumulation starts and set when
it completes, so an aborted accumulation leaves it clear. The alignment
registers take their values when an alignment ends, also when it fails,
and the accumulation registers and ``ENG_MAT_CYC`` when an accumulation
completes. A run that is aborted changes neither. Adaptation engine
gives the phases (section Controller), the timing of ``ENG_MAT_CYC``
(section Processing) and the iteration rules (sections Iteration and
Halt), with the codes of the phase field, of the ``ADAPT_STAT`` iteration
state and of the halt reason. The solver refusal reasons are listed in
Humenne-DFE solver, section Refusal reasons.

The per-antenna adaptation status registers are at offsets 0x1C0 to
0x1E0 of the antenna's block. They are read-only, reset to zero by
``rst_n`` and kept through the soft resets, except the iteration state,
the halted bit, the halt reason and the consecutive counts of
``ADAPT_STAT``, which the engine soft reset clears, and the claim bit,
which ends as given under `Adaptation engine`_.
Offsets 0x1E4 to 0x1FC answer with ``pslverr``. Counters saturate at the
top.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
   * - 0x1C0
     - ``ADAPT_STAT``
     - 2:0 iteration state, 4 halted, 5 idle bank claimed by the engine,
       11:8 halt reason, 19:16 consecutive rollbacks, 23:20 consecutive
       solver refusals (both saturate at 15)
   * - 0x1C4
     - ``ADAPT_ITER``
     - iterations that requested a flip
   * - 0x1C8
     - ``ADAPT_ERR``
     - error power of the antenna's last evaluated capture, FP32
   * - 0x1CC
     - ``ADAPT_REFUSE``
     - matrices refused by the solver
   * - 0x1D0
     - ``ADAPT_ROLLBK``
     - rollbacks decided by an evaluation, each counted once however often
       it is requested
   * - 0x1D4
     - ``ADAPT_LAT``
     - cycles from the end of capture to the last flip request
   * - 0x1D8
     - ``ADAPT_LAT_MAX``
     - largest value of ``ADAPT_LAT`` since the hardware reset
   * - 0x1DC
     - ``ADAPT_SAT``
     - LUT entries saturated in the last build
   * - 0x1E0
     - ``ADAPT_STALE``
     - results dropped because the epoch or live bank had changed, and
       iteration flips refused by the commit engine (refused rollbacks are
       not counted)

Status codes
~~~~~~~~~~~~

The code fields of ``ENG_STATUS``, ``ADAPT_STAT`` and ``CAP_REASON`` take
these values. The conditions behind them are given in Adaptation engine
(sections Controller, Iteration and Halt), for the solver in Humenne-DFE
solver (section Refusal reasons) and for discards in Humenne-DFE
observation path (section Discards). The bus responses are listed with
their causes under Registers and Memory window.
Codes that are not listed are never read.

.. list-table::
   :header-rows: 1

   * - field
     - code
     - meaning
     - C header
   * - ``ENG_STATUS`` bits 11:8, phase
     - 0, 1, 2, 3, 4, 6
     - idle, align, accumulate, solve, build, evaluate
     - ``HDFE_PHASE_IDLE``, ``HDFE_PHASE_ALIGN``, ``HDFE_PHASE_ACCUM``,
       ``HDFE_PHASE_SOLVE``, ``HDFE_PHASE_BUILD``, ``HDFE_PHASE_EVAL``
   * - ``ENG_STATUS`` bits 15:12, solver refusal reason
     - 0, 1, 2, 3, 4
     - no refusal yet, too few terms, empty capture, singular, a value
       that is not finite or an unusable pivot
     - ``HDFE_SOLVE_OK``, ``HDFE_SOLVE_FEW``, ``HDFE_SOLVE_EMPTY``,
       ``HDFE_SOLVE_SINGULAR``, ``HDFE_SOLVE_NONFINITE``
   * - ``ADAPT_STAT`` bits 2:0, iteration state
     - 0, 1, 2, 3, 4
     - idle, flip requested, flip landed and waiting for its evaluation,
       rollback to be requested, rollback requested
     - ``HDFE_ITER_IDLE``, ``HDFE_ITER_WAIT``, ``HDFE_ITER_EVAL``,
       ``HDFE_ITER_RETRY``, ``HDFE_ITER_UNDO``
   * - ``ADAPT_STAT`` bits 11:8, halt reason
     - 0, 1, 2, 3, 4, 5
     - none, consecutive rollbacks, consecutive solver refusals, saturated
       build, error power above ``ADAPT_CEIL``, rollback target no longer
       live
     - ``HDFE_HALT_NONE``, ``HDFE_HALT_ROLLBACKS``,
       ``HDFE_HALT_REFUSALS``, ``HDFE_HALT_SATURATION``,
       ``HDFE_HALT_CEILING``, ``HDFE_HALT_TARGET``
   * - ``CAP_REASON`` bits 3:0, discard reason
     - 0, 1, 2, 3, 4, 5, 6, 7
     - none, epoch change, antenna muted or ramping, path stall,
       observation gap, symbol that is not downlink, soft reset, slot
       labels lost
     - ``HDFE_REASON_NONE``, ``HDFE_REASON_EPOCH``, ``HDFE_REASON_MUTE``,
       ``HDFE_REASON_STALL``, ``HDFE_REASON_OBS_GAP``,
       ``HDFE_REASON_UPLINK``, ``HDFE_REASON_RESET``, ``HDFE_REASON_LABEL``
   * - ``s_axi_bresp`` and ``s_axi_rresp`` bits 1:0, response
     - 0, 2, 3
     - OKAY, SLVERR, DECERR
     - ``HDFE_AXI_RESP_OKAY``, ``HDFE_AXI_RESP_SLVERR``,
       ``HDFE_AXI_RESP_DECERR``

C header
~~~~~~~~

``sw/hdfe_regs.h`` is generated from ``rtl/include/hdfe_defs.vh`` by
``sw/gen_regs.py`` (``make regs``) and is not edited by hand. A register
named ``NAME`` in this document is ``HDFE_REG_NAME`` at its byte address
when it is a global, observation or engine register, ``HDFE_ANT_NAME`` at
its offset when it is in the antenna block, and ``HDFE_GRP_NAME`` as a
word index (byte offset / 4) when it is in the settings group. The
macros ``HDFE_ANT_ADDR``, ``HDFE_SHADOW_ADDR``, ``HDFE_ACTIVE_ADDR``,
``HDFE_DL_PATTERN_ADDR``, ``HDFE_WIN_PULSE_ADDR`` and ``HDFE_WIN_LUT_ADDR``
form full addresses. These registers have other names in the header:

.. list-table::
   :header-rows: 1

   * - register
     - C header
   * - ``CAP_DISCARDS``
     - ``HDFE_REG_CAP_DISCARD``
   * - ``COMMIT_STATUS``
     - ``HDFE_ANT_COMMIT_STAT``
   * - ``OBS_ANT_CTRL``
     - ``HDFE_ANT_OBS_CTRL``
   * - ``STALL_COUNT``, ``GAP_COUNT``, ``CLIP_COUNT``
     - ``HDFE_ANT_STALL_CNT``, ``HDFE_ANT_GAP_CNT``, ``HDFE_ANT_CLIP_CNT``
   * - ``COEF_MAP0`` to ``COEF_MAP15``
     - ``HDFE_ANT_COEF_MAP`` + 4 w, last word ``HDFE_ANT_COEF_LAST``
   * - ``CCDF_THRESH0`` to ``CCDF_THRESH7``
     - ``HDFE_ANT_CCDF_THRESH`` + 4 i
   * - ``CCDF_COUNT0`` to ``CCDF_COUNT7``
     - ``HDFE_ANT_CCDF_COUNT`` + 4 i

Fields and codes use a prefix per register, with ``_BIT`` for a single
bit, ``_LSB`` for the lowest bit of a field and ``_W`` for its width.

.. list-table::
   :header-rows: 1

   * - prefix
     - contents
   * - ``HDFE_DEF_``
     - reset values, ``HDFE_DEF_CFR_THRESH`` and ``HDFE_DEF_CFR_CTRL`` for
       both stages, ``_LARGE`` and ``_SMALL`` for the default coefficient
       set
   * - ``HDFE_KEEP_``
     - stored bits of each settings group register
   * - ``HDFE_CFR_``, ``HDFE_DPD_``, ``HDFE_OUT_``, ``HDFE_OVP_``
     - settings group fields
   * - ``HDFE_IRQ_``
     - ``IRQ_STATUS`` bits, see the table of its bits
   * - ``HDFE_CC_``, ``HDFE_CS_``, ``HDFE_MODE_``
     - ``COMMIT_CTRL`` and ``COMMIT_STATUS`` fields, commit modes
   * - ``HDFE_OBS_``, ``HDFE_OBS_ST_``, ``HDFE_REASON_``
     - ``OBS_CTRL`` and ``OBS_ANT_CTRL`` fields, ``OBS_STATUS`` bit 6,
       discard reasons
   * - ``HDFE_METER_``
     - ``METER_STATUS`` bits
   * - ``HDFE_ES_``, ``HDFE_PHASE_``, ``HDFE_SOLVE_``
     - ``ENG_STATUS`` fields, phase codes and solver refusal reasons
   * - ``HDFE_AS_``, ``HDFE_ITER_``, ``HDFE_HALT_``
     - ``ADAPT_STAT`` fields, iteration states and halt reasons
   * - ``HDFE_LIM_``
     - ``ADAPT_LIMITS`` fields
   * - ``HDFE_MU_``, ``HDFE_MIN_N_``
     - ``ADAPT_MU`` and ``ADAPT_MIN_N`` fields
   * - ``HDFE_COEF_``
     - ``COEF_MAP`` byte fields and the coefficient status word
   * - ``HDFE_WIN_``
     - byte addresses of the memory window
   * - ``HDFE_MAT_``
     - complex block word fields (``HDFE_MAT_EXP_LSB``, ``HDFE_MAT_IM_LSB``,
       ``HDFE_MAT_MANT_W``, ``HDFE_MAT_EXP_OFFSET``) and the matrix memory
       layout (``HDFE_MAT_WORDS``, ``HDFE_MAT_COEF_BASE``)
   * - ``HDFE_ENG_MATRIX_ONLY_BIT``
     - ``ENG_CTRL`` bit 0
   * - ``HDFE_ID_VALUE``, ``HDFE_SOFT_ENGINE_BIT``
     - ``ID`` value, ``SOFT_RESET`` bit of the engine
   * - ``HDFE_REG_ANT_BASE``, ``HDFE_REG_ANT_STRIDE``, ``HDFE_REG_ENG_BASE``,
       ``HDFE_REG_ENG_LAST``, ``HDFE_ANT_*_BASE``, ``HDFE_ANT_*_LAST``
     - bounds of the antenna blocks, the engine range and the ranges
       within an antenna block
   * - ``HDFE_AXI_RESP_``, ``HDFE_AXI_BURST_INCR``, ``HDFE_AXI_SIZE_FULL``
     - AXI4 response codes, the burst type and the beat size served

The other definitions in the header are widths and constants of the
design. They are not part of the register map, and their values are given
in the documents named with them. Some of them also fall under a prefix
above.

.. list-table::
   :header-rows: 1

   * - prefix
     - contents
   * - ``HDFE_SAMPLE_W``, ``HDFE_CPLX_W``, ``HDFE_DAC_W``, ``HDFE_OBS_W``,
       ``HDFE_TIME_W``
     - widths of one sample part, a complex sample, a DAC or observation
       beat and the time count (`Sample formats`_, `Ports`_)
   * - ``HDFE_APB_``, ``HDFE_AXI_ADDR_W``, ``HDFE_AXI_DATA_W``,
       ``HDFE_AXI_STRB_W``
     - widths of the bus ports (`Ports`_)
   * - ``HDFE_SB_``
     - the sideband bits of a sample (start of symbol, start of slot,
       token, flip and forced token) and their number
       (Humenne-DFE design, Pipeline convention)
   * - ``HDFE_TGT_ADDR_W``, ``HDFE_CAP_WORDS``, ``HDFE_PULSE_WORDS``,
       ``HDFE_LUT_WORDS``
     - word index width of a window target port, and the 128-bit words of
       the capture buffer, of the pulse banks of one antenna and of the LUT
       banks of one antenna (`Memory window`_)
   * - ``HDFE_CAP_SAMPLES``, ``HDFE_CAP_MACRO_``, ``HDFE_CAP_RD_W``
     - samples of each capture signal, words and width of a capture buffer
       macro, and the word address width of one signal on the engine's read
       port (Humenne-DFE observation path)
   * - ``HDFE_CFR_GENS``, ``HDFE_PULSE_TAPS``, ``HDFE_PULSE_CENTRE``,
       ``HDFE_PULSE_MEM_WORDS``
     - generators of a CFR stage, taps of a pulse, its centre tap and the
       words of a pulse memory macro in use
       (Transmit ingress and CFR arithmetic)
   * - ``HDFE_LUT_ENTRIES``, ``HDFE_LUT_INDEX_W``, ``HDFE_LUT_FRAC_W``,
       ``HDFE_DPD_WINDOW``, ``HDFE_DPD_CENTRE``, ``HDFE_DELAY_PAIR_W``
     - entries of a LUT, entry and fraction bits of the LUT index, the
       delay window and its centre tap, and the bits of one (m, e) delay
       pair (Humenne-DFE datapath arithmetic)
   * - ``HDFE_POWER_W``, ``HDFE_POWER_SUM_W``, ``HDFE_METER_SNAP_W``,
       ``HDFE_OVP_SHUT_DELAY``, ``HDFE_OVP_SHUT_STEP``
     - widths of a sample power, of the window sum and of the meter
       snapshot, and the delay and gain step of the shutdown ramp
       (Humenne-DFE datapath arithmetic, Output stage)
   * - ``HDFE_GRP_WORDS``, ``HDFE_GRP_W``, ``HDFE_GRP_MAPPED``,
       ``HDFE_GRP_PROT_MAPPED``, ``HDFE_ANT_COUNTERS``,
       ``HDFE_ADAPT_STAT_REGS``, ``HDFE_CCDF_BINS``, ``HDFE_DL_SLOTS``,
       ``HDFE_SYMBOLS_PER_SLOT``, ``HDFE_TAG_LEAD``, ``HDFE_OBS_TAP_IDLE``
     - counts of this document: settings group words with the reserved ones
       and the group width, group words without and with the protection
       settings, path counters, adaptation status registers, CCDF counters,
       downlink pattern slots, symbols a slot, the tag lead and the idle
       limit of the observation schedule
   * - ``HDFE_FP_``, ``HDFE_Z_``, ``HDFE_STREAM_``, ``HDFE_LAG_SPAN``,
       ``HDFE_CORR_SAMPLES``, ``HDFE_EV_``
     - FP32 width and the adder and multiplier latencies, width and
       fraction bits of the normalized stream sample z, samples of the
       engine stream and its first u sample, the lag span and correlation
       length of the alignment, and the engine events in the order of
       ``IRQ_STATUS`` bits 26 to 29 (Adaptation engine,
       Humenne-DFE alignment and Humenne-DFE solver)
   * - ``HDFE_NE_``
     - widths of the accumulator (Normal-equation accumulator)
   * - ``HDFE_ALIGN_``
     - widths, operation codes and constants of the alignment unit
       (Humenne-DFE alignment)
   * - ``HDFE_LUT_POWERS``, ``HDFE_LUT_FRAC``, ``HDFE_LUT_TABLE_WORDS``
     - powers, entry fraction bits and bus words of one table of the LUT
       builder (Adaptation engine, LUT builder)

Commits
-------

Software writes the shadow group, then writes ``COMMIT_CTRL`` with
``REQUEST`` set. The request is armed in the cycle after the APB write
and lands on one accepted sample:

* mode 0 (tag) on the first sample accepted in a cycle whose time count
  is at or after the 64-bit tag in ``TAG_HI`` and ``TAG_LO``,
* mode 1 (symbol) on the next sample accepted with ``tuser`` set,
* mode 2 (sample) on the next accepted sample.

``COMMIT_STATUS`` bit 0 reads one from the arming cycle, and a sample
accepted in that cycle can take the commit (in mode 1 if its ``tuser`` is
set). A sample accepted in the cycle of the APB write cannot.

A sample is accepted in a cycle where ``tvalid`` and ``tready`` are both
high. When a commit lands, the shadow group is copied into the active
group in that cycle, the sample carries the token, ``EPOCH`` increments
and ``IRQ_STATUS`` records the landing. Each stage keeps a working copy of
the settings it uses and loads each setting from the active group when the
token reaches the register that uses it. Every sample is therefore
processed under the old settings in every stage or the new settings in
every stage. A setting that is used for a later step of a sample that is
already inside the stage (the CFR threshold and pulse bank of a detected
peak, for example) is carried with that sample. A software commit is
pending from the request until it lands and in flight from its landing
until its token leaves the output stage.

The token leaves the output stage in the cycle in which the DAC beat that
carries its sample enters the egress buffer, and this exit cycle still
counts as in flight. ``COMMIT_STATUS`` bit 1 reads zero from the next
cycle. A request, a write to the shadow group, ``TAG_LO`` or ``TAG_HI``,
or a write of one to ``OVP_STATUS`` bit 0 in the exit cycle is refused as
in any other cycle of the flight. The beat is presented at
``m_axis_dac_tdata`` in the cycle after the exit cycle when every earlier
beat has been taken by the end of the exit cycle, which is the case while
``m_axis_dac_tready`` has been high in every cycle since the path reset.
An engine flip in flight (``COMMIT_STATUS`` bit 3) ends in the same way.

The tag must be at least ``HDFE_TAG_LEAD`` (4) cycles ahead of the time
count in the cycle of the APB write: a tag equal to the time count
plus 4 is armed, a tag equal to the time count plus 3 or less is rejected.
While a tag is armed, the time count must increase by exactly one every
cycle. Any other step (a jump forward, a jump back or a hold) rejects the
tag in that cycle. A rejected tag sets the antenna's reject bit in
``IRQ_STATUS`` and leaves nothing pending. The APB write of a request that
is rejected completes without ``pslverr``. A tag that fails the lead is
rejected in the cycle after the APB write, so no later bus access sees it
pending.

One software commit per antenna may be pending or in flight. A request
while one is pending or in flight, a request with ``MODE`` 3, a write
that sets both ``REQUEST`` and ``CANCEL``, or a write of ``REQUEST`` whose
``pstrb`` does not select byte 0 gets ``pslverr``, sets the antenna's
refused bit and changes nothing. ``CANCEL`` needs only byte 1. A write
that selects byte 0 alone changes nothing, because ``MODE`` and ``FLIP``
are taken only with a request. ``CANCEL`` drops a pending
commit. It has no effect on a commit in flight or when nothing is
pending, and completes without error. A request written while the
antenna's path is held in soft reset stays pending and can land on the
first sample after release. Writes to the shadow group, to
``TAG_LO`` and to ``TAG_HI`` while a software commit is pending or in
flight get ``pslverr``.

LUT bank and flips
~~~~~~~~~~~~~~~~~~

The active LUT bank select (``COMMIT_STATUS`` bit 4) is not part of the
settings group. It is zero after the hardware reset and changes only on a
flip. While software owns the LUT banks, a software commit with ``FLIP``
set also toggles the active bank on the sample where it lands, and the
sample carries the flip bit. While the engine owns the banks, a software
request with ``FLIP`` set gets ``pslverr``, sets the flip-refused bit and
changes nothing. A request that is refused for this reason and for one of
the reasons of the refused bit sets both bits in the same cycle.

The adaptation engine has its own request slot per antenna, so an engine
flip can be pending or land while a software commit is pending. An engine
flip carries the epoch and the live bank it expects. It is pending
(``COMMIT_STATUS`` bit 2) from the cycle after the engine requests it and
meets the first sample accepted from that cycle on. It lands on that
sample, and it is refused at landing, with the flip-refused bit set and
nothing changed, if the epoch or the live bank differ from what it
carries, if a software commit lands on the same sample, or if the
antenna's LUT port holds a write. An engine flip
request is refused at once while software owns the banks or while the
engine slot holds a flip that is pending or in flight. A pending engine
flip that is dropped by a path soft reset is also refused. Engine flips do
not set the landed bit. A landed engine
flip toggles the active bank, increments the epoch and is in flight until
its sample leaves the output stage. Software commits and engine flips may
be in flight together, because an engine flip changes only the bank
select and a software commit while the engine owns the banks never
carries a flip.

A LUT write and a flip of the same antenna exclude each other. The LUT
port holds a write from the cycle after it takes the beat up to and
including its last datapath word, seven cycles in all, or for one cycle
when it refuses the beat at its second check (see `Memory window`_).
While it holds a write, a software request with ``FLIP`` set gets
``pslverr``, sets the flip-refused bit and changes nothing, and an engine
flip is refused at landing as above. The builder requests its flip only
after the response to its last write, so in normal operation an engine
flip never meets a write.

The owner changes as follows. ``ADAPT_CTRL`` bit 0 is the request. The
engine takes the banks at the end of a cycle in which the bit reads one,
no software commit carrying a flip is pending or in flight
(``COMMIT_STATUS`` bit 6 clear), no software request with ``FLIP`` is
taken, and no processing run of the antenna is in progress (``ENG_STATUS``
bit 0 clear, or bits 5:4 naming another antenna). Software takes them back
at the end of a cycle in which the bit reads zero and no engine flip is in
flight (``COMMIT_STATUS`` bit 3 clear), and a pending engine flip is then
dropped as refused. ``COMMIT_STATUS`` bit 5 shows the new owner from the
next cycle. The bit reads the value of an ``ADAPT_CTRL`` write from the
cycle after the write, so bit 5 changes in the second cycle after the
write at the earliest. A running iteration is aborted as soon as the bit
reads zero.

Adaptation engine
~~~~~~~~~~~~~~~~~

The adaptation engine is described in Adaptation engine. It keeps
these rules, which the commit engine enforces where they meet it:

* The engine claims an antenna's idle bank when the build of the antenna
  starts and holds the claim until the antenna's flip has passed the
  actuator or has been refused, or the antenna's path soft reset is
  asserted. The claim is kept per antenna (``ADAPT_STAT`` bit 5), and the
  shared builder is free for another antenna from the cycle of the flip
  request, so a flip that waits for samples of a stopped stream holds up
  only its own antenna.
* A rollback that is refused because a software commit changed the epoch
  is requested again with the current epoch, and the previous bank is
  kept free of writes until the rollback lands or adaptation halts.
* The condition check factors the Gram matrix in the basis of the
  normalized envelope-polynomial functions, with a check load of one
  eighth of ``ADAPT_PIVOT``, and compares the pivots there with
  ``ADAPT_PIVOT``, so a capture of rank one (a constant-envelope tone) or
  with a copied function is refused as singular. The diagonal loading of
  the solve is applied only to a matrix that passed the check.

Epoch
~~~~~

``EPOCH`` increments by one on every landed commit or engine flip and on
every assertion of the antenna's path soft reset. Its reset value is 0.

Protection and statistics
-------------------------

Every antenna watches its own DAC samples. DAC samples are numbered n = 0,
1, 2, ... from the first beat after the antenna's path reset, beat b
carrying samples 2b and 2b + 1, and the power of a sample is
p(n) = I\ :sup:`2` + Q\ :sup:`2`, exact. The arithmetic, the firing rule
and the shutdown ramp are
given in Humenne-DFE datapath arithmetic, Output stage.

Overpower shutdown
~~~~~~~~~~~~~~~~~~

When the mean power of the last 2\ :sup:`k` samples reaches the committed
threshold, the detector fires and sets the antenna's fault, and the output
ramps down to exactly zero within 64 samples of the firing sample without
software action. A fire while the fault is clear sets ``IRQ_STATUS`` bit
16 + a. The fault is sticky. It is kept through a path soft reset and
cleared only by the hardware reset or by writing one to ``OVP_STATUS``
bit 0. While the fault is set the output stage holds the working mute bit
set, and no commit can unmute the antenna.

To restart the antenna, software clears the fault and then commits a group
with ``OUT_CTRL`` mute clear. The commit must land after the clear, so a
write of one to ``OVP_STATUS`` bit 0 is refused (``pslverr``, the fault
stays set) while a software commit of the antenna is in flight
(``COMMIT_STATUS`` bit 1) and in the cycle in which one lands. A pending
commit is no obstacle: it lands after the clear and unmutes the antenna if
its group has the mute bit clear.

``out_quiet`` of the antenna is high while the fault is set, so the
observation schedule skips the antenna and a capture of it is discarded
with reason 2.

Power meter and CCDF counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The meter cuts the DAC samples of the antenna into windows that follow
each other without a gap. Window 0 starts at sample 0 after the path
reset. Each window is N samples long, N being ``METER_LEN`` (values 0 and
1 act as 2) as it reads in the cycle in which the window starts. For
window 0 that is the last cycle of the path reset, and a later window
starts in the cycle in which the window before it ends, the cycle in which
that window's snapshot is taken or dropped. Over a window the meter forms
the sum of p(n), the largest p(n) and, for each of the eight CCDF
counters, the number of samples with p(n) at or above ``CCDF_THRESHi``.
The sum is 64 bits and cannot overflow. The counters saturate at
2\ :sup:`32` - 1.

The meter steps once in every advance of the path. A sample is compared
with the thresholds in the second advance after the advance in which its
beat enters the egress buffer, against ``CCDF_THRESHi`` as it reads in
that cycle, and a window ends in the third advance after the advance in
which its last beat enters the egress buffer. With the path advancing
every cycle and ``m_axis_dac_tready`` high since the path reset, the
samples of the beats presented at ``m_axis_dac_tdata`` from the cycle of a
``CCDF_THRESH`` write on are counted against the new value and those
presented before it against the old one, and a window whose last sample is
presented in cycle P ends in cycle P + 2.

At the end of a window the meter takes a snapshot into ``METER_WINDOW``
(N), ``POWER_SUM``, ``POWER_PEAK`` and ``CCDF_COUNT0`` to
``CCDF_COUNT7``, sets ``METER_STATUS`` bit 0 (ready) and sets
``IRQ_STATUS`` bit 20 + a. The snapshot registers, the ready bit and the
interrupt bit change in the same clock edge, so a read in the cycle in
which a snapshot is taken returns the previous snapshot and a read in the
next cycle the new one. A snapshot is taken only while the ready bit is
clear or is being cleared in that cycle. A window that ends while the
ready bit is set and not being cleared is dropped and sets
``METER_STATUS`` bit 1 (overrun). Software that reads the snapshot after
seeing the ready bit and then writes one to it therefore always reads one
coherent window. The mean power of the window is ``POWER_SUM`` / N.

A path soft reset abandons the running window, without a snapshot, and
the meter starts again at window 0. Commits do not disturb the meter.

Memory window
-------------

The AXI4 window serves INCR bursts of up to 256 beats of 16 bytes
(``size`` 4). Read and write channels work independently. Each beat's
address is decoded alone, so a burst can get different responses on
different beats. Bursts must not cross a 4 KiB boundary, as the AXI4
protocol requires.

.. list-table::
   :header-rows: 1

   * - byte address
     - contents
   * - 0x000000 to 0x00FFFF
     - capture buffer x, sample k at 4 k
   * - 0x010000 to 0x01FFFF
     - capture buffer u
   * - 0x020000 to 0x02FFFF
     - capture buffer y
   * - 0x100000 + 0x1000 a + 0x800 s + 0x400 b
     - pulse bank b of CFR stage s + 1 of antenna a, tap t at 4 t
   * - 0x200000 + 0x2000 a + 0x1000 b + 0x100 k
     - LUT k of bank b of antenna a, entry j at 4 j
   * - 0x300000 to 0x301FFF
     - matrix memory, entry e at 8 e (read only), in the formats of
       Adaptation engine, Matrix and coefficient memory
   * - 0x302000 to 0x3021FF
     - coefficients of the last accepted solve, coefficient c at 8 c, and
       the coefficient status word at 0x3021F8 (read only)

Every other address, an antenna beyond ``NUM_ANT`` and a LUT beyond
``NUM_LUT`` answer with DECERR. A burst with ``size`` other than 4 or
``burst`` other than INCR answers SLVERR on every beat and reaches no
memory. A write beat whose strobe covers part of a 32-bit word answers
SLVERR and writes nothing. A beat whose strobe covers whole words writes
those words only. A write burst answers with the worst response of its
beats (DECERR over SLVERR over OKAY).

The response of a beat is decided in this order: a bad ``size`` or
``burst`` gives SLVERR, an unmapped address gives DECERR, a partial word
strobe gives SLVERR, and otherwise the memory answers. A write beat with
every strobe low reaches the memory, writes nothing and takes the
memory's answer. The beat count of a write burst comes from ``awlen``,
and ``wlast`` is not checked. The low four address bits are ignored, and
read data of a beat that answers with an error is undefined.

Each channel serves one burst at a time, in the order in which it took the
addresses, and answers in that order whatever the IDs, which are returned
unchanged. The beats of a read burst are never interleaved with those of
another burst, and write responses come in the order of the write
addresses. Besides the burst in service a channel holds one address, and
``arready`` or ``awready`` is high while that hold is empty. An address is
therefore taken at most every second cycle, and the next one waits until
the last beat of the burst in service has been issued. A channel issues
one beat a cycle at most, a write beat in the cycle in which its data is
taken. Up to eight issued beats of a channel can wait to be answered on R
or B, so with one-beat bursts and the R or B channel held by the master a
channel takes up to eleven addresses: the one presented on R or B, eight
issued, the one in service and the one held. Write data is taken only for
the burst in service, so ``wready`` stays low for data that comes before
its address. ``wready`` can rise in the second cycle after the address
handshake when no burst is in service, and in the cycle after the last
beat of the burst before when the address is already held.

Each channel passes at most one beat a cycle, and beats of the two
channels to different memories pass in the same cycle. The capture
buffer, the pulse banks of one antenna, the LUT banks of one antenna, and
the matrix and coefficient memory are one memory each, and each memory
takes beats at its own pace. A write beat reaches its memory in the cycle
after its W handshake, and the memory takes it in that cycle when it is
free and no read beat goes first.

.. list-table:: Pace of each memory
   :header-rows: 1

   * - memory
     - read beats
     - write beats
   * - capture buffer
     - one a cycle
     - one every third cycle, a refused one every cycle
   * - pulse banks of one antenna
     - one every third cycle
     - one every third cycle
   * - LUT banks of one antenna
     - one every second cycle
     - one every eighth cycle, one refused at its first check every second
       cycle and one refused at its second check every third cycle
   * - matrix and coefficients
     - one every second cycle, a refused one every cycle
     - one a cycle (every write is refused)

When a read beat and a write beat wait for the same memory in one cycle,
the memory takes one of them and the other waits. The channels take
turns. At the first such meeting after ``rst_n`` the read goes first, and
at every later one the channel that waited at the meeting before. A beat
that is already waiting for a busy memory is taken before a beat of the
other channel that arrives later. A read burst and a write burst on one
memory therefore alternate beat by beat, one read and one write every
four cycles on the capture buffer, every six on the pulse banks, every
ten on the LUT banks and every three on the matrix memory.

The LUT banks of an antenna have a second requester, the LUT builder,
which reads the capture's bank and writes the idle bank during a build
(see Adaptation engine, LUT builder). The
LUT port serves one request at a time,
from the bus or the builder. When a bus beat and a builder request wait
together in a cycle in which the port is free, the port serves the
requester other than the one it served last. The turn passes with every
request served, not only with those that met another. Until the port
has served its first request after ``rst_n`` the bus goes first, and the
soft resets do not change the turn. Neither requester is held off for
more than one request of the other.

The builder leaves the port free for one cycle after each read response
and for two cycles after each write response, so the pace table above
does not hold for the bus during a build. With a bus beat waiting in
every cycle the bus is served at the pace below. While the builder
evaluates and has no request waiting, the pace table above holds.

.. list-table:: Pace of the LUT banks of one antenna during a build
   :header-rows: 1

   * - memory
     - read beats
     - write beats
   * - LUT banks while the builder reads a LUT of the capture's bank
     - one every fourth cycle
     - one every fourth cycle
   * - LUT banks while the builder writes a LUT of the idle bank
     - one every tenth cycle
     - one every tenth cycle

Bus writes during a build are refused at their first check, because the
engine owns the banks, so they take the same two cycles as a read. The
beats of the two channels share the bus turns and alternate between
themselves as described above. The builder takes one read every fourth
cycle instead of every third while bus beats wait, and its writes keep
their pace of one every tenth cycle, because each bus beat is served in
the two free cycles that follow a builder write.

A read beat is answered, response and data, from the state of its memory
in the cycle in which the memory takes it. When the read channel is idle,
``rready`` is held high and no write beat waits for the same memory, the
capture buffer takes beat i of a read burst whose address is taken in
cycle H in cycle H + 3 + i, and the R channel presents it in cycle
H + 8 + i. The matrix memory takes beat i in cycle H + 3 + 2i, as long as
no earlier beat of the burst was refused, and the beat is presented five
cycles later.

Ownership decides the remaining responses:

.. list-table::
   :header-rows: 1

   * - memory
     - read
     - write
   * - LUT bank
     - only while the antenna's path is out of soft reset, from the mirror
     - only while software owns the banks, only to the bank that neither
       the active bank select nor the actuator selects, and only while no
       token of the antenna is in flight and no software flip is pending
       or in flight
   * - pulse bank
     - only while the bank is writable
     - only while neither the active group nor the stage's working copy
       selects the bank, no generator reads it and no token of the antenna
       is in flight
   * - capture buffer
     - only while no capture starts or is busy and no processing runs
     - only while no capture starts or is busy and no processing runs
   * - matrix and coefficients
     - only while no processing runs, one beat every second cycle
     - never

A refused beat answers SLVERR and changes nothing. The LUT port checks a
write beat twice against these rules (the builder's writes against the
engine's ownership): when it takes the beat and again in the next cycle,
before it writes the mirror. A flip requested in the cycle the beat is
taken is pending at the second check, so the beat is refused. A beat that
passes both checks writes the mirror and then five datapath words, and it
completes with OKAY even if the path is reset, the owner changes or a
commit without a flip lands meanwhile, because no flip can land until its
last word and the bank it writes stays idle. While an antenna's
path is in soft reset its LUT and pulse banks answer SLVERR, and while
the engine is in soft reset the capture buffer answers SLVERR. The engine
soft reset ends a run in its first cycle, so from its second cycle
``ENG_STATUS`` bit 0 reads zero and the matrix memory answers reads with
OKAY as at any time without a run. The matrix entries and coefficients
keep their contents, and a beat that the memory takes in the first cycle
of the reset or later reads the coefficient status word as zero.

Matrix and coefficient words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matrix memory holds 1,024 matrix entries and 64 coefficient entries
of 64 bits each, and the window reads entry e of the whole memory at
0x300000 + 8 e, so coefficient c is entry 0x400 + c. With K =
``NUM_COEF`` and G_N = K (K + 1) / 2, the matrix entries are laid out as
follows (Adaptation engine, Matrix and coefficient memory, defines the sums).

.. list-table::
   :header-rows: 1

   * - entry
     - contents
     - format
   * - j (j + 1) / 2 + i, for 0 <= i <= j < K
     - Gram entry G[i][j]
     - complex block word
   * - G_N + i, for 0 <= i < K
     - cross entry b[i]
     - complex block word
   * - G_N + K
     - energy of the target in bits 31:0, number of terms in bits 63:32
     - two FP32 values
   * - other entries up to 1,023
     - zero after every accumulation
     - 
   * - 0x400 + c, for 0 <= c < K
     - coefficient w[c] of the last accepted solve
     - complex FP32, real part in bits 31:0, imaginary part in bits 63:32
   * - 0x400 + K to 0x43E
     - zero
     - 
   * - 0x43F
     - coefficient status word (below)
     - 

A complex block word holds a biased exponent X in bits 63:56 and two
28-bit two's complement mantissas, the imaginary part m_im in bits 55:28
and the real part m_re in bits 27:0. It stands for
(m_re + j m_im) 2\ :sup:`X - 153`, and the word 0 stands for zero.

Coefficient status
~~~~~~~~~~~~~~~~~~

Coefficient entry 63 (byte address 0x3021F8) is the coefficient status
word. It tells a reader whether coefficients 0 to K - 1 all come from one
accepted solve.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - sequence, the number of writes of coefficient 0 since the last
       reset, modulo 2^16
   * - 16
     - valid, set when coefficients 0 to K - 1 were all written by the
       solve that set the sequence
   * - 63:17
     - zero

The memory keeps the status word itself. The write of coefficient 0
clears valid and increases the sequence by one, and the write of
coefficient K - 1 sets valid. An accepted solve writes coefficients 0 to
K - 1 in rising order, one a cycle, in the last K cycles of the solve
phase (``ENG_STATUS`` phase 3). A refused solve writes nothing. An abort
stops the writes, so after an abort among them the status word reads
with valid clear while the coefficients can be part old and part new.
``rst_n`` and the engine soft reset clear the status word to zero and
keep the coefficients.

Software uses the coefficients only while valid is set. The window
answers matrix reads only while no run is in progress, so a burst that
reads the coefficients and the status word and gets OKAY on every beat
sees no solver write. Coefficients read in separate bursts belong
together when the status word reads valid with the same sequence before
the first and after the last.

Resets
------

.. list-table::
   :header-rows: 1

   * - reset
     - clears
     - keeps
   * - ``rst_n``
     - everything: registers to their defaults, active LUT bank 0,
       actuator bypassed, CFR stages disabled, counters, epochs,
       ``IRQ_STATUS``, TDD alignment, overpower faults, meter snapshots
     - RAM contents, which are unknown after power-up
   * - path soft reset of antenna a
     - the path's pipeline, skid and egress buffers, the antenna's
       pending and in-flight commits and engine flip, the antenna's bank
       claim, a capture of the antenna (discarded, reason 6), the overpower
       detector and a fire it has not finished, the running meter window
     - shadow and active groups, active LUT bank, counters, RAM contents,
       ``IRQ_STATUS``, the overpower fault, the meter snapshot and
       ``METER_STATUS``; the epoch increments
   * - engine soft reset
     - the observation schedule, a running capture (discarded, reason 6),
       the adaptation iteration, a bank claim whose flip has not been
       requested
     - registers, capture buffer contents, TDD alignment, counters, a bank
       claim whose flip is pending or in flight

While an antenna's path is in reset its ``tready`` and ``tvalid`` are low.
The first sample accepted after release carries a forced token with the
flip bit, so every stage reloads its working copy from the active group
before it processes that sample. The output stage leaves a path reset
muted. The forced token never unmutes it: only a later commit that lands
with ``OUT_CTRL`` mute clear starts the unmute ramp. The overpower fault
is kept through a path reset, so a reset never clears a shutdown. The
register file is
never reset by a soft reset, and an APB access in the first cycle after
any reset ends completes normally.

No software commit or engine flip lands while the forced token is in
flight, from the cycle after the forced sample is accepted up to and
including the cycle in which it leaves the output stage. A landing in that
window would change the active group or bank before the forced token has
reloaded the later stages. A tag that the time count reaches in the window
is rejected in that cycle, whether or not a sample is accepted in it, and
sets the reject bit, as a tag in the past does. A symbol or sample
commit stays pending and lands on the first eligible sample accepted after
the window. An engine flip that meets an accepted sample in the window is
refused and sets the flip-refused bit. A commit or engine flip can still
land on the forced sample itself, and the forced token does not cause a
request or a shadow write to be refused.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - commit lands on the sample where a tag is rejected by a time jump
     - the rejection wins, nothing lands
   * - ``CANCEL`` written in the cycle a commit lands
     - the commit lands, the cancel has no effect
   * - ``CANCEL`` written in the cycle a pending tag is rejected
     - the tag is rejected and sets the reject bit, the cancel has no
       effect
   * - software commit and engine flip due on the same sample
     - the software commit lands, the engine flip is refused
   * - engine flip request in the cycle the engine hands the banks to
       software (``ADAPT_CTRL`` bit 0 cleared)
     - the request is refused at once (flip-refused bit)
   * - pending engine flip and a sample accepted in the cycle the engine
       hands the banks to software
     - the flip is refused (flip-refused bit) and nothing lands. A flip
       that meets a sample in an earlier cycle lands if it matches, and
       software becomes owner after its flight ends
   * - ``COEF_MAP`` write in the last cycle in which ``COMMIT_STATUS``
       bit 5 shows the old owner
     - decided by the old owner: taken when the engine is about to take
       the banks, refused (``pslverr``) when software is about to take
       them back
   * - bus write to a LUT bank taken by the LUT port in the last cycle in
       which ``COMMIT_STATUS`` bit 5 shows the old owner
     - refused (SLVERR) in both directions, because the port checks the
       owner when it takes the beat and again in the next cycle, and a
       bus beat passes only if software owns the banks at both checks
   * - software request with ``FLIP`` in the cycle the engine would take
       the banks
     - the request is taken, and the engine does not become owner while
       that commit is pending or in flight
   * - engine flip request in the cycle a path soft reset of the antenna is
       asserted
     - the request is taken, and it is refused (flip-refused bit) on the
       first sample accepted after release, because the reset stepped the
       epoch
   * - engine flip request while a path soft reset of the antenna holds,
       after the first cycle of the reset
     - the request is taken and stays pending. It meets the first sample
       accepted after release, which carries the forced token, and lands
       on it if the epoch and live bank it carries still hold, no software
       commit lands on that sample and the LUT port holds no write.
       Otherwise it is refused there (flip-refused bit). A rollback that
       the reset refused is requested again in this way
   * - path soft reset asserted while a commit is pending or in flight
     - the commit is dropped, the active group keeps what had landed. No
       reject bit is set, also for a tag that the time count or the lead
       check would reject in that cycle
   * - shadow write in the cycle a commit is requested
     - the APB is one port, so the two writes are ordered by the bus
   * - write to the shadow group, ``TAG_LO`` or ``TAG_HI`` while an engine
       flip of the antenna is pending or in flight, or in the cycle it lands
     - the write is taken. An engine flip changes only the bank select, and
       the active group keeps its contents
   * - commit or engine flip due while the forced token of a path reset
       is in flight
     - a tag is rejected, a symbol or sample commit waits for the first
       eligible sample after the forced token has left, an engine flip is
       refused
   * - bus write to a LUT bank in the cycle a flip lands
     - refused (SLVERR)
   * - bus access to a pulse bank of the antenna in the cycle a commit or
       engine flip lands, or a pulse write beat taken in the cycle before
     - refused (SLVERR), because the landing cycle counts as in flight and
       a write beat is checked again in the cycle it writes
   * - bus write to a LUT bank taken in the cycle of a software request
       with ``FLIP``
     - the request is taken, the beat is refused (SLVERR) at its second
       check and writes nothing
   * - software request with ``FLIP`` while the LUT port holds a write
     - ``pslverr`` and the flip-refused bit, the write completes
   * - engine flip due while the LUT port holds a write
     - the flip is refused (flip-refused bit), the write completes
   * - path soft reset, owner change or a commit without a flip while the
       LUT port holds a write that passed both checks
     - the write completes with OKAY
   * - bus beat to a LUT or pulse bank of an antenna around the
       antenna's path soft reset
     - a beat that the bank takes in a cycle in which the reset holds is
       refused (SLVERR). A write beat taken in the cycle before the first
       cycle of the reset is refused at its second check and writes
       nothing
   * - bus beat and builder request waiting for the LUT port of one
       antenna in one cycle
     - the port serves the requester that it did not serve last, the bus
       if it has served no request since ``rst_n``, and the other waits
       (see `Memory window`_)
   * - bus read of a LUT bank word that the LUT builder writes
     - the order is free, per beat: the port serves one of them first, so
       the read returns the four entries from before the write or the four
       written
   * - bus write to a LUT bank of an antenna whose engine flip waits for
       samples (bank claim held)
     - refused (SLVERR), because the engine owns the banks
   * - software request with ``FLIP`` while the antenna's engine flip waits
     - ``pslverr`` and the flip-refused bit, nothing changes
   * - path soft reset while the antenna's engine flip waits
     - the flip is refused, the bank claim ends, ``ADAPT_STALE`` counts
       and the other antennas are not affected
   * - software commit of the antenna landing in the cycle before the
       LUT builder requests the antenna's flip, so that ``EPOCH`` reads the
       new value in the cycle of the request
     - the builder withdraws the request. No engine flip becomes pending,
       the flip-refused bit is not set, the build ends stale, the bank
       claim ends, ``ADAPT_STALE`` counts and ``ADAPT_ITER`` does not. A
       commit that lands in the cycle of the request or later does not stop
       the request, and the flip is refused when it meets a sample
       (flip-refused bit), so ``ADAPT_ITER`` and ``ADAPT_STALE`` both count
   * - event and W1C of the same ``IRQ_STATUS`` bit in one cycle
     - the bit stays set
   * - overpower fire and a write of one to ``OVP_STATUS`` bit 0 in one
       cycle
     - the fault stays set
   * - write of one to ``OVP_STATUS`` bit 0 while a software commit is in
       flight or lands
     - refused (``pslverr``), the fault stays set
   * - write of one to ``OVP_STATUS`` bit 0 while an engine flip of the
       antenna is pending or in flight, or in the cycle it lands
     - the fault is cleared. An engine flip carries no settings and cannot
       unmute the antenna
   * - commit landing on, or its token reaching the output on, the sample
       where the detector fires
     - the commit lands whole (epoch, active group, bank), and the
       shutdown ramp runs unchanged to zero, whatever the commit carries
   * - overpower fire in the first cycle of a path soft reset (the second
       cycle after the APB write that sets the ``SOFT_RESET`` bit, the
       first in which the reset holds the antenna's ``tready`` and
       ``tvalid`` low)
     - the fire counts. It sets the fault, and ``IRQ_STATUS`` bit 16 + a
       if the fault was clear. The reset clears the ramp, and the output
       leaves the reset in the shut state, so it stays zero until software
       clears the fault and an unmute commit lands. A check that would
       finish in a later cycle of the reset is dropped. With the path
       advancing every cycle and ``m_axis_dac_tready`` high, the check of a
       DAC beat finishes four cycles after the beat is presented, so the
       last beat checked is the one presented four cycles before the reset
   * - any other event of the path in the first cycle of a path soft
       reset: a beat offered on ``s_axis_tx``, the allocation of a CFR
       peak, a loaded working copy, a saturated pair of the actuator or the
       end of a meter window
     - the path takes no step in that cycle. The beat is not accepted, and
       a pending start of slot waits for the next start of symbol
       accepted. The peak is dropped without a miss count, the working
       copies keep their values until the forced token, ``DPD_SAT`` does
       not count the pair, and the window is abandoned without a snapshot
   * - snapshot and a write of one to ``METER_STATUS`` bit 0 in one cycle
     - the snapshot is taken and the ready bit stays set
   * - window end while the snapshot ready bit is set
     - the window is dropped and the overrun bit is set
   * - window dropped and a write of one to ``METER_STATUS`` bit 1 in one
       cycle
     - the overrun bit stays set
   * - ``METER_LEN`` written while a window runs or in the cycle it
       starts
     - the window keeps its length, and the write acts from the next
       window
   * - ``COEF_MAP`` write in the cycle processing of the antenna starts
     - the write is taken (``ENG_STATUS`` bit 0 rises in the next cycle)
       and the run uses the new table
   * - ``ENG_CTRL`` written in the cycle processing starts
     - the run keeps the mode from before the write
   * - path soft reset of the captured antenna whose first cycle is the
       capture's last busy cycle, in which a run would start, or, outside
       matrix-only mode, the antenna's ``ADAPT_CTRL`` bit 0 reading zero
       first in that cycle
     - no run starts and ``ENG_ABORTS`` does not count. The capture has
       finished and stays in the buffer (``CAP_DONE`` counts it). A run
       starts only in a cycle in which the antenna's path is out of reset
       and, outside matrix-only mode, the engine owns its banks with
       ``ADAPT_CTRL`` bit 0 set and the antenna is not halted
   * - abort of a run in the cycle in which one of its phases ends. The
       abort comes from a path soft reset of the antenna being processed
       (its first cycle) or, outside matrix-only mode, from the first cycle
       in which the antenna's ``ADAPT_CTRL`` bit 0 reads zero or software
       owns its banks
     - the abort wins, and the phase end has no effect. No alignment or
       accumulation register is loaded, ``ENG_STATUS`` bits 1, 2 and 15:12
       do not change, the iteration state and the adaptation status
       counters take nothing from the phase end, and ``IRQ_STATUS`` bits 26
       to 29 are not set for it. ``ENG_ABORTS`` counts the run. Matrix and
       coefficient entries that the phase wrote up to and including that
       cycle stay in the memory. A flip request
       that the builder makes in that cycle still reaches the commit
       engine, as given in the rows on engine flip requests above
   * - abort of a run after one of its phases has ended
     - the ended phase stands. An evaluation keeps ``ADAPT_ERR`` and its
       outcome, so a kept update stays live. An alignment keeps the
       alignment registers, an accumulation keeps ``ENG_STATUS`` bit 1,
       the accumulation registers, ``ENG_MAT_CYC``, the matrix entries and
       its ``IRQ_STATUS`` bit 27 event, and an accepted solve keeps the
       coefficients and the status word it wrote
   * - engine soft reset whose first cycle is the cycle in which a phase
       of a run ends
     - the run is aborted and ``ENG_ABORTS`` counts it. As in the abort
       by a path soft reset above, the phase end has no effect. The engine
       registers, ``ENG_STATUS``, ``IRQ_STATUS`` bits 26 to 29 and the
       per-antenna adaptation status registers take nothing from it, and no
       rollback is requested. The reset clears the iteration state, the
       halt and the consecutive counts of ``ADAPT_STAT`` and keeps the
       counters. A flip request that the builder makes in that cycle does
       not reach the commit engine, and the bank claim ends
   * - ``ADAPT_MARGIN``, ``ADAPT_CEIL`` or ``ADAPT_LIMITS`` bits 7:0
       written during a run or in the cycle it starts
     - the run keeps the values it took when it started, and the write
       acts from the next run (see `Adaptation engine registers`_)
   * - ``ADAPT_DELTA``, ``ADAPT_PIVOT``, ``ADAPT_MIN_E`` or
       ``ADAPT_MIN_N`` written in the cycle the solve starts (the first
       cycle in which ``ENG_STATUS`` bits 11:8 read 3) or later in the
       solve
     - the solve keeps the values from before the write, and the write
       acts from the next solve. A write in an earlier cycle of the run is
       used by the solve
   * - ``ADAPT_MU`` or ``ADAPT_LIMITS`` bits 31:16 written in the cycle the
       build starts (the cycle before ``ADAPT_STAT`` bit 5 of the antenna
       rises) or later in the build
     - the build keeps the values from before the write, and the write acts
       from the next build
   * - bus read of the capture buffer meeting the start of a capture or of
       processing
     - a beat is refused (SLVERR) if the cycle in which the buffer takes
       it (see `Memory window`_) is the start cycle c of a capture (the
       cycle whose time count ``CAP_TIME`` records) or a cycle in which
       ``OBS_STATUS`` bit 0 or ``ENG_STATUS`` bit 0 is set. A beat taken
       before cycle c answers OKAY with data from before the capture, so a
       burst that meets a start answers OKAY on its first beats and SLVERR
       on the rest. A run
       that processes the capture starts in the capture's last busy cycle
       c + D + 8192 (D the coarse observation delay), the cycle after its
       last sample cycle. ``OBS_STATUS`` bit 0 is still set in that cycle
       and falls as ``ENG_STATUS`` bit 0 rises, so the refusal does not
       pause between the two
   * - bus read of the matrix or coefficients in the cycle a run starts or
       later
     - a beat that the memory takes up to and including the start cycle
       (the cycle before ``ENG_STATUS`` bit 0 rises, which is the last busy
       cycle c + D + 8192 of the capture that the run processes) answers
       OKAY with both entries from before the run, which writes nothing
       before its accumulation.
       Every beat taken while ``ENG_STATUS`` bit 0 is set is refused
       (SLVERR)
   * - bus write to the capture buffer meeting the start of a capture
     - a write beat is refused (SLVERR) if the buffer takes it in the start
       cycle c of a capture or in a cycle in which ``OBS_STATUS`` bit 0 or
       ``ENG_STATUS`` bit 0 is set. A beat taken in any other cycle is
       written, and no capture starts in the two cycles after the buffer
       takes it, so a downlink symbol start in those cycles is passed over.
       The write clears ``OBS_STATUS`` bit 1
   * - bus access to the capture buffer around an engine soft reset
     - a beat that the buffer takes in a cycle in which the reset holds is
       refused (SLVERR). A beat taken in an earlier cycle is answered by
       the rules of that cycle, and a write that they let through is
       written, because the buffer's bus port is reset by ``rst_n`` alone
       (Humenne-DFE observation path, section Bus access)
   * - ``OBS_CTRL``, ``OBS_ANT_CTRL``, ``OBS_SETTLE``, ``DL_PATTERN`` or
       ``TDD_T0`` written while a capture runs
     - the capture runs on with the coarse delay that ``OBS_ANT_CTRL``
       reads in its start cycle, so a write in the start cycle itself acts
       from the next capture. Clearing continuous mode or the antenna's
       enable bit does not stop it, and hold acts when it finishes.
       ``OBS_SETTLE`` is taken at each pick and a ``DL_PATTERN`` word in
       the cycle before each symbol start at the tap, so a later symbol
       start of the capture that the new pattern makes not downlink
       discards it with reason 5. ``TDD_T0`` acts only until the slot
       counter is aligned (Humenne-DFE observation path, section Slot counter)
   * - single-shot request (``OBS_CTRL`` bit 1) and an engine soft reset
     - the reset clears a pending request. A request written between the
       ``SOFT_RESET`` write that sets bit 8 and the one that clears it is
       taken while the reset holds and is dropped as well, so software
       writes it again after the release
   * - ``TDD_CTRL`` written while the slot counter runs
     - a slot strobe in the cycle of the write or later counts with the new
       length N, and a strobe in an earlier cycle with the old one. The
       counter keeps its value up to the next strobe, so the slot that is
       open keeps its index, also one at or past the new N, and its symbols
       are judged by that slot's ``DL_PATTERN`` word. The next strobe wraps
       a counter at or past the new N - 1 to 0. The counter is not
       realigned to ``TDD_T0``, so after such a wrap pattern slot 0 starts
       at that strobe (Humenne-DFE observation path, section Slot counter). A
       capture that runs meanwhile goes on, and is discarded with reason 5
       at a later symbol start that the new slot indices make not downlink
   * - ``TDD_T0_LO`` or ``TDD_T0_HI`` written while the slot counter is
       not aligned
     - a slot strobe is compared with ``TDD_T0`` as it reads in the cycle
       of the strobe. A strobe in the cycle of the write is compared with
       the old value, and a strobe between the writes of the two halves
       with one old and one new half. ``TDD_T0`` is zero after ``rst_n``,
       so the first strobe after ``rst_n`` aligns the counter unless
       ``TDD_T0`` was written before it
   * - ``CAP_TAG``, ``CAP_TIME_LO`` and ``CAP_TIME_HI`` read while
       captures finish
     - the three registers and ``CAP_DONE`` change in the same clock edge
       when a capture finishes, so reads on both sides of a finish return
       parts of two tags. Software that needs one tag sets ``OBS_CTRL``
       bit 2 (hold) and waits for ``OBS_STATUS`` bit 1 before it reads them
   * - read beat and write beat waiting for the same memory in one cycle
     - the memory takes one of them, and the channels take turns at its
       pace (see `Memory window`_)
   * - bus read and bus write of the same word of a memory, a LUT entry for
       example
     - the order is free, per 32-bit word: the read returns the old or the
       new word. Software that needs the new word waits for the write
       response
   * - ``rst_n`` asserted during an APB access
     - the access does not complete in the reset, because ``pready`` is low
       from the second cycle of the reset to its end. The requester must
       be reset with the block and start again with a setup phase, as
       APB4 requires. An access phase held through the reset is not
       supported, and a write in it may act in part or not at all
   * - ``rst_n`` asserted while AXI bursts are in progress
     - every burst of both channels ends without a response, and a beat
       that the reset meets may be written in full, in part or not at all.
       No AXI handshake is taken while ``rst_n`` is low, so the master must
       be reset with the block, as AXI4 requires. An address presented in
       the first cycle after the reset is taken
