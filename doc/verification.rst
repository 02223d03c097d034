Verification
============

The block is verified against one Python reference model and the
specification in ``doc/interface.rst``. The model and the top-level tests
are written from the documents alone, never from the RTL, and expected
values come from the model or from an independent calculation in the
test. The testbench is module-based SystemVerilog with bus-functional
models and runs in Verilator with assertions on and random initial
state. Every test runs on fixed seeds.

Running
-------

``make test`` runs every unit and top-level test through pytest. ``make
lint`` runs Verilator and slang on both builds, ``make elab`` reads the
whole design into Yosys and checks for latches, combinational loops and
undriven or multiply driven nets, ``make mutants`` runs the mutant
table, and ``make equiv`` repeats the equivalence proofs of surviving
mutants. ``make papr`` measures the crest-factor target on the RTL output, and ``make aclr-loop`` the closed-loop targets.

Testbench
---------

``dv/tb/hdfe_tb.sv`` holds the design and the bus-functional models: an
APB master, an AXI4 master with random gaps and random ready on B and R,
per-antenna stream sources with random ``tvalid`` gaps, per-antenna DAC
sinks with random backpressure, an observation source, a timing-unit model
with slot strobes and time-count jumps, and a cycle watchdog. Tests are
either SystemVerilog tasks or scripts written by the Python tests. The
script operations and file formats are described in ``dv/README.rst``.

Unit tests
----------

Only the hardest units have a testbench of their own. Each one compares
the unit against a calculation written from its document.

.. list-table::
   :header-rows: 1

   * - unit
     - test
   * - commit engine
     - ``dv/tests/test_unit_commit.py``
   * - memory window
     - ``dv/tests/test_unit_window.py``
   * - ingress and CFR stage
     - ``dv/tests/test_unit_cfr.py``
   * - interpolator, polar clip, output stage
     - ``dv/tests/test_unit_out.py``
   * - basis front end and actuator
     - ``dv/tests/test_unit_dpd.py``
   * - observation schedule and capture
     - ``dv/tests/test_unit_obs.py``
   * - FP32 add and multiply
     - ``dv/tests/test_unit_fp.py``: corner pairs and 400,000 random pairs
       of each operation bit for bit against NumPy float32 with subnormals
       flushed, and the latency of every result
   * - alignment
     - ``dv/tests/test_unit_align.py``: lags -32 and 31, fractions across a
       sample, gains, phases and noise against the injected delay and gain,
       aborts in every phase, failure cases, and every result bit for bit
       against ``dv/model/hdfe_model_align.py``
   * - accumulator and matrix memory
     - ``dv/tests/test_unit_accum.py``: random, OFDM through the PA model,
       weak, hot and tiny captures (block exponents from -4 up), a clamped
       peak, stream gaps, abort and reset in mid-pass, every matrix word
       bit for bit against an independent implementation of
       ``doc/accumulator.rst`` and against float64 within its bound, and
       the cycle formula
   * - solver
     - ``dv/tests/test_unit_solver.py``: random well-conditioned and
       ill-conditioned problems against ``numpy.linalg.lstsq``, the pivot
       threshold on both sides, a collinear matrix, a constant-envelope
       tone, all-zero and zero-basis matrices, too few terms, non-finite
       values, aborts in every phase, the reciprocal square root bit for
       bit, and untouched memory after every refusal
   * - LUT builder
     - ``dv/tests/test_unit_builder.py``: random coefficient sets bit for
       bit against a NumPy FP32 evaluation, identity, saturation and
       overflow, stale results, abort, the claim, the cycle budget, and
       the real LUT port under bus traffic
   * - adaptation controller
     - ``dv/tests/test_unit_adapt.py``: the controller with stand-ins for
       the datapath units (start rules, every abort cause, bus refusals,
       the matrix window, cycle counts), and with real commit engines
       against an independent model of the iteration rules
   * - register file
     - ``dv/tests/test_unit_regs.py``: every word address of the APB space
       read and written with full, random and zero strobes against a table
       written from this document and ``hdfe_defs.vh``, reset values, byte
       merges, the exact wait state, interrupt rules, commit requests and
       their refusals, exactly one engine select per access, random mixed
       traffic with gaps and a reset in mid-access, on both builds
   * - register header
     - ``dv/tests/test_regs_header.py``

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - file
     - covers
   * - ``test_ctrl_regs.py``
     - reset values and access rules of every register, computed from the
       tables of ``doc/interface.rst``, script landing and streams, the
       cycle watchdog
   * - ``test_ctrl_commit.py``
     - the three landing modes, the tag lead (at the lead and one cycle
       inside it), forward and backward time-count jumps and a hold with a
       tag armed, busy refusal, cancel, the epoch, the flip bit and the
       owner change of adaptation, with and without stream gaps
   * - ``test_ctrl_irq.py``
     - ``IRQ_STATUS``, ``IRQ_ENABLE``, ``irq``, W1C in the event cycle and
       the ``TIME_LO`` latch
   * - ``test_ctrl_axi.py``
     - DECERR for every hole and bound, SLVERR for size, burst and partial
       strobes, the worst-of-burst write response and LUT write ownership
   * - ``test_ctrl_resets.py``
     - the hardware reset, each path soft reset and the engine soft reset
       in mid-traffic, with an APB and an AXI access right after each, and
       the other antennas' DAC streams unchanged beat for beat
   * - ``test_path_bitexact.py``
     - every DAC beat against the model on random and OFDM stimulus on
       several antennas at once, with gaps and backpressure, and no sample
       lost or repeated across commits
   * - ``test_path_commits.py``
     - each landing mode seen at the DAC, every setting committed, pulse
       swap, LUT flip on an even sample, peak cluster, threshold raise
       after a peak, commits around the forced token
   * - ``test_path_dr.py``
     - DR-1, DR-4 (seven phases), DR-6 and DR-9 against the model
   * - ``test_obs_top.py``
     - captured x, u and y at three coarse delays, flips 1 to 499 samples
       after a symbol start, every discard reason, round robin and settle,
       TDD alignment after resets in slot 2, bus reads racing a capture
   * - ``test_targets.py``
     - PAPR and EVM of the RTL output on the 100 MHz 256-QAM signal
       against the targets, and the RTL output equal to the model's
   * - ``test_prot_shutdown.py``
     - the firing sample, the ramp to exactly zero, zeros until the fault
       is cleared and an unmute lands, the sticky fault and its interrupt,
       the fault kept through a path reset (DR-11), and tag, symbol and
       sample commits carrying a flip or an unmute landing one pair
       before, on and after the firing pair
   * - ``test_prot_meter.py``
     - meter windows on OFDM and a ramp to full scale, a commit inside a
       window, overrun, length and threshold changes, a path reset in mid
       window, and the CCDF counts against the PAPR measurement of ``make
       papr``
   * - ``test_prot_obs.py``
     - a capture of an antenna that shuts down is discarded with reason 2
       and the schedule moves to the other antenna
   * - ``test_obs_labels.py``
     - an input gap and a DAC stall longer than a symbol across slot
       edges, in a pattern with uplink symbols
   * - ``test_eng_align.py``
     - alignment against the receiver model at integer delays from -32 to
       31 beyond the coarse delay and fractions across a sample, with gain,
       phase and noise, every alignment register bit for bit against the
       model and the estimates within the tolerances of
       ``doc/alignment.rst``
   * - ``test_eng_accum.py``
     - every matrix word bit for bit against the model on two captures
       with different block exponents, and the pass and cycle registers
       (DR-8)
   * - ``test_eng_abort.py``
     - capture buffer and matrix window refused during processing and
       answered after it, engine soft reset, path soft reset and
       adaptation disabled in alignment and in accumulation, then a clean
       run equal to the model
   * - ``test_loop_dr.py``
     - DR-3, DR-4 (iteration part), DR-7, DR-13 and DR-14 at the top level
   * - ``test_loop_halts.py``
     - a rollback after a deliberately worse update and each halt reason
   * - ``test_loop_targets.py``
     - the closed loop against ``numpy.linalg.lstsq`` and the builder's
       LUT contents against the model
   * - ``test_path_reset_placed.py``
     - a path reset that the engine sees in the first cycle of the
       evaluation (phase 6), and one cycle before, on and after the
       builder's flip request, each followed by a clean iteration
   * - ``test_eng_coef_status.py``
     - a path reset on every cycle of the coefficient writes (small build)
       or at their edges and middle (large build), and an engine reset at
       the edges and the middle, each followed by a read of the coefficient
       region and its status word through the window
   * - ``test_obs_label_loss.py``
     - slot strobes one symbol apart, as a burst of six and for 4,000
       samples: the loss event and status bit, the discard of the running
       capture with reason 7, no capture finishing while labels are lost,
       and the label queue against its model
   * - ``test_dir_lut_port.py``
     - one-beat LUT writes to the idle bank while a flip lands and the path
       is reset a cycle or a few after it, in 32 rounds that move the
       landing against the writes. A beat answered OKAY is written and a
       refused one is not, and the actuator's checker sees no write to the
       bank it reads

Directed transmit-path tests
----------------------------

These tests drive one antenna through scripts in both builds, with random
input gaps and DAC backpressure. Every source starts stopped and is moved
by exact sample counts, so a sample-mode request lands on a sample that is
known when the script is written. Each test compares every DAC beat of the
antenna with the model, segment by segment across path resets, using the
path latency of 443 samples given by the stage latencies. Memory contents
are read back over the window where the specification allows a read.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``test_dir_bank_writes_refused_in_flight``
     - back-to-back bursts to both LUT banks and all four pulse banks from
       a flip landing until one sample before its token leaves, and again
       for a commit without a flip. Every burst answers SLVERR,
       the banks are unchanged afterwards, ``COMMIT_STATUS`` shows the
       flight up to the last sample and the inactive banks accept writes
       after it
   * - ``test_dir_reset_during_commit``
     - path reset with a flip commit pending, just landed, in mid path and
       one sample before its exit. The commit is dropped while the active
       group, the bank and ``EPOCH`` keep what had landed, the banks answer
       SLVERR in reset, a request and a LUT write straight after release
       land on the forced-token sample and are accepted, and antenna 0
       runs undisturbed
   * - ``test_dir_trim_commit_keeps_flipped_bank``
     - a flip, then a commit that changes only ``TRIM``. The active bank
       stays, as seen in ``COMMIT_STATUS`` bits 4 and 6 and at the DAC
   * - ``test_dir_threshold_commit_after_peak``
     - a threshold and pulse bank raise landing 0 to 40 samples after a
       peak that lies between the old and the new threshold, with later
       peaks below and above the new threshold
   * - ``test_dir_reset_leaves_muted``
     - an unmuted path is reset. The DAC output is exactly zero through the
       forced token and a commit that keeps the mute, and the unmute ramp
       of the next commit follows the model
   * - ``test_dir_pulse_swap_in_flight``
     - both stages swap pulse banks while their generators play pulses
       that span the token
   * - ``test_dir_lut_flip_pair_boundary``
     - LUT flips requested at an odd and at an even input sample. The pair
       before the flip comes from the old bank and the pair of the flip
       from the new bank
   * - ``test_dir_generator_overflow``
     - a cluster of sixteen peaks against eight generators. ``CFR1_MISS``,
       ``CFR2_MISS`` and ``CLIP_COUNT`` equal the model counts and no DAC
       sample exceeds the clip ceiling
   * - ``test_dir_active_group_at_landing``
     - the active group at offset 0x80 for sample, symbol and tag commits.
       It keeps the old value while a request is pending and shows the new
       one within one APB poll period (four cycles) after the landing
       cycle taken from the event log

An APB read takes three cycles with its wait state, so the last test
bounds the change to a window of four cycles instead of one cycle.

Phases that bus polling cannot hit are reached through monitors that
``dv/tb/hdfe_tb_engmon.sv`` binds into the controller, the LUT builder and
the solver. They only time the stimulus. Before the first step the bench
measures how many cycles a ``SOFT_RESET`` write takes to reach the engine,
and a later reset is placed from the same event of the previous run (the
alignment length, the last LUT's first write to the flip request, or the
solve start to the first coefficient write). The outcome is checked at the
registers and the window only.

Mutants
-------

``dv/mutants/mutants.tsv`` is a table of deliberate test bugs. Each row is
a one-line fault that is applied to a copy of the RTL, never to the
product, and run against the unit test of its file and then the test
named in the row, stopping at the first failure. The lines were drawn
once with ``shuf`` from a fixed random source by
``dv/mutants/draw_mutants.py``, half in control logic, and each fault was
picked from a fixed list of operators. A mutant is killed only when a
check of the testbench fires: an assertion, a compare against the model
or the specification, a bound checker or the cycle watchdog. A build
error, a crash, a wall-clock time-out or a failure that names no check is
not a kill, and ``make mutants`` prints for every kill the test and the
check that fired. ``dv/mutants/active_units.txt`` lists the units whose
own tests pass, and only their rows run in CI. A survivor needs a new
test or a proof of equivalence (``dv/mutants/proven.tsv``). At most two
rows are waived, each with its reason in ``dv/mutants/waivers.tsv``, and
a survivor without either stays in ``dv/mutants/known_survivors.tsv``
with its reason as a known issue.

.. list-table:: Mutant results, measured by ``make mutants`` and ``make equiv``
   :header-rows: 1

   * - result
     - mutants
   * - killed by a check
     - M01, M03 to M10, M12, M13, M15, M17 to M20, M23 to M32, M34 to
       M40, M42, M44, M45
   * - survived, proved equivalent
     - M02, M11, M22, M33, M43, M46
   * - waived
     - M21 (the fault makes a constant loop endless, so the simulator runs
       out of memory at time zero and Yosys rejects the loop)
   * - surviving, listed as known issues
     - M16, M41
   * - removed because its line is gone
     - M14 (the LUT port's ready line gained the builder requester)

M07 fails at cycle 18 on the ingress sideband compare, and M24 ends in
the output bench's cycle watchdog after 801,001 cycles with no pair
taken, so neither depends on a wall-clock limit. M16 drives a second
value onto the leaf of LUT 0 in lane 1. ``make lint`` and ``make elab``
reject the mutated copy, but the mutant run does not run them, and in
Verilator the original driver wins, so no simulation sees the fault.
M41 is believed equivalent at ``hdfe_align``, but neither proof method
below ends within its limit.

Rows M01 to M30 were drawn over the transmit path, the register file,
the window and the observation units, and rows M31 to M46 later, by the
same script and seed, over the adaptation engine and protection units.
Where an edit moved a drawn line, its row follows the line to its new
number. The register file's rows run against its unit bench.

Equivalence of surviving mutants
--------------------------------

``make equiv`` (``dv/formal/equiv/run_equiv.py``) proves every row of
``dv/mutants/proven.tsv`` again and fails on a counterexample, an error
or a time-out. A bounded pass is never accepted. A proof covers the unit
of the row, or the smallest enclosing module whose ports see the change,
at the large and small build parameters where the unit takes them. The
original RTL and a mutated copy are each flattened with the Yosys Verilog
frontend. Where only logic that no output depends on differs, eqy proves
every matched partition with SAT. Otherwise a miter drives both copies
with the same inputs, holds reset in the first cycle and compares every
output from then on, and is proved with abc pdr or k-induction. Registers
of the two copies with identical inputs are merged, so both start from
the same power-up state. Rows M02 and M33 are proved by induction over
one clock with an invariant (``<id>.inv``). Registers not named free
share one value in both copies and must have equal next states, and the
invariant must hold one reset clock after any shared power-up state and
be kept, with equal outputs, by every clock.

PA and observation models
-------------------------

With ``+RFLOOP=<file>`` the observation stream comes from
``hdfe_tb_rfloop`` instead of the file source. Every antenna drives its own
PA model with its DAC beats (``+RFLOOP_PA<a>=<file>`` gives antenna a its
own parameters, and a test can switch an antenna to another PA while it
runs), one sample pair a cycle, and a cycle without a
DAC beat feeds zeros. The receiver takes the PA output of the antenna on
``obs_ant_sel`` and offers one beat a cycle, the earlier sample in bits
31:0. A beat that is not taken is held, and the pair made meanwhile is
lost. ``dv/model/pa_model.py`` is the NumPy twin of both models and writes
the parameter file, so the testbench and the twin use the same numbers.

The PA is a generalized memory polynomial over lags 0 to 3 and orders 1 to
7, odd and even. Cross terms pair the signal at lag l with the envelope at
lag l + 1 (lagging, l from 0 to 2) and at lag l - 1 (leading, l from 1 to
3), so the model stays causal. The coefficients of order k are scaled by
s to the power k - 1, and s (1.448) was found by a search for the ACLR
below. The PA noise is 60 dB under the PA output power on the test signal.

.. list-table:: Observation receiver
   :header-rows: 1

   * - stage
     - setting
   * - integer delay
     - 7 samples (``rx_delay``)
   * - fractional delay
     - 0.3 sample, cubic Lagrange interpolator, which adds one sample
   * - gain and phase offset
     - 0.85 and 0.4 rad
   * - noise
     - complex, 1e-4 rms
   * - quantization
     - 16 bits with 15 fraction bits, rounded half up and saturated

Both noise sources are complex Gaussian samples made from a hash of the
seed, the stream (antenna a for its PA, 8 for the receiver) and the sample
index 2 t + h of half h of cycle t. The twin can therefore rebuild any
stretch of the stream without replaying the rest. With ``+RFLOG=<file>``
the model writes one line a cycle: cycle, time count, selected antenna, the
DAC beat of that antenna taken in the cycle (zero if none), the observation
beat offered and 1 if it was taken. ``pa_model.replay`` recomputes the
offered beats from this log, and the two agree bit for bit.

ACLR is measured with the 100 MHz NR test signal of ``dv/model/ofdm.py``
(256-QAM on 3276 subcarriers at 30 kHz, rms 0.2) after the model
halfband interpolator, at 737.28 Msps. The power spectral density is a
Welch estimate (Hann window of 8192 points, half overlap). The carrier and
the adjacent channels centred at -100 MHz and +100 MHz are each integrated
over the occupied 98.28 MHz, and the worse adjacent channel is reported.

.. list-table:: ACLR, measured by ``make aclr``
   :header-rows: 1

   * - signal
     - ACLR
   * - DAC stream at the PA input
     - -42.1 dBc
   * - PA output, uncorrected
     - -32.0 dBc

``python3 dv/model/pa_model.py --tune`` repeats the search for s.

Closed loop
-----------

``make aclr-loop`` runs the adaptation loop in RTL at the top level of both
builds: five updates per antenna on the 256-QAM signal after a 50 MHz
channel filter, with the coefficient tables, delays and engine settings of
``dv/model/hdfe_model_adapt.py``. After each landing the next 131,072 DAC
beats of the antenna go through the NumPy twin of its PA, and ACLR is
measured as above. The small build gives antenna 1 a second PA model.
``ADAPT_LAT_MAX`` is read after the run. ``test_loop_targets.py`` runs the
same loop in ``make test``, checks the ACLR and latency targets, checks
each solve against ``numpy.linalg.lstsq`` of the captured basis, and
compares the LUT contents that the builder writes with the model's bit
for bit. The figures below were measured on this release's RTL.

.. list-table:: Closed loop, measured by ``make aclr-loop``
   :header-rows: 1

   * - run
     - uncorrected
     - after updates 1 to 5
     - ``ADAPT_LAT_MAX``
   * - large build, antenna 0
     - -32.38 dBc
     - -38.57, -44.67, -50.26, -55.28, -58.57 dBc
     - 276,871
   * - small build, antenna 0
     - -32.40 dBc
     - -38.74, -44.54, -50.01, -54.80, -58.10 dBc
     - 203,020
   * - small build, antenna 1 (second PA)
     - -33.57 dBc
     - -39.72, -45.53, -50.36, -55.11, -58.06 dBc
     - 203,020
