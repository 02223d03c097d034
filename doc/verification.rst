Verification
============

The block is verified against one Python reference model and the
Humenne-DFE interface specification. The model and the top-level tests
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
undriven or multiply driven nets, ``make coverage`` reports the coverage
that ``make test`` recorded, ``make formal`` runs the SymbiYosys proofs of
the commit engine, the bank ownership logic and the LUT builder, ``make
mutants`` runs the mutant table, and ``make equiv`` repeats the equivalence
proofs of surviving mutants. ``make papr`` measures the crest-factor target on the
RTL output, and ``make aclr-loop`` the closed-loop targets.
``make aclr`` measures the ACLR of the testbench PA model alone (see
`PA and observation models`_). ``make gate-synth``, ``make gate-rtl``, ``make gate``,
``make gate-engine-rtl`` and ``make gate-units`` run the gate-level tests
of `Gate-level test`_, and ``make regs`` writes the C register header
that ``test_regs_header.py`` checks.

Testbench
---------

``dv/tb/hdfe_tb.sv`` holds the design with its bound checkers and the
bus-functional models below. A run takes either a test task, named with
``+TEST``, or a script that the Python test writes (``+SCRIPT``). The
script operations and file formats are described in Humenne-DFE verification.
Every model counts its own protocol errors, and a run fails on any error,
any failed assertion or the cycle watchdog.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``hdfe_tb.sv``
     - the design instance, the models, the event log, the final verdict
       and the choice between a test task and a script
   * - ``hdfe_tb_pkg.sv``
     - response codes and helpers shared by the models
   * - ``hdfe_tb_clkrst.sv``
     - the clock, the cycle count and the power-up reset, with the
       assertions held off until the first clock edge
   * - ``hdfe_tb_apb.sv``
     - APB master with read, write and poll tasks, which fails on more
       than the specified wait states, on a missing ``pready`` and on a
       ``pslverr`` other than the one expected
   * - ``hdfe_tb_axi.sv``
     - AXI4 master with random gaps and random ready on B and R, which
       fails on a wrong ID, a misplaced ``rlast``, a response with no
       burst outstanding, a response code other than the one expected and
       read data other than the data expected
   * - ``hdfe_tb_src.sv``
     - per-antenna stream source with random ``tvalid`` gaps, from a file
       or generated, moved by exact sample counts, that logs the accepted
       samples
   * - ``hdfe_tb_sink.sv``
     - per-antenna DAC sink with random backpressure, which counts an
       error when a beat is dropped or changed before it is taken and
       writes the DAC beats to a file
   * - ``hdfe_tb_obs.sv``
     - observation source from a file
   * - ``hdfe_tb_rfloop.sv``
     - PA and receiver models of `PA and observation models`_
   * - ``hdfe_tb_timing.sv``
     - timing-unit model with slot strobes and time-count jumps and holds
   * - ``hdfe_tb_watchdog.sv``
     - cycle watchdog, 2,000,000 cycles unless ``+WATCHDOG`` sets another
       limit
   * - ``hdfe_tb_engmon.sv``
     - monitors of the controller, the LUT builder and the solver that
       only time the stimulus (see `Directed transmit-path tests`_)
   * - ``hdfe_tb_branch.cpp``
     - Verilator main that forks the simulation for
       ``test_eng_coef_status.py``
   * - ``hdfe_tb_script.svh``
     - the script interpreter

The test tasks are held in nine files, each included by ``hdfe_tb.sv``.

.. list-table::
   :header-rows: 1

   * - file
     - tasks and checks
   * - ``tests_ctrl.svh``
     - 18 ``ctrl_`` tasks of ``test_ctrl_commit.py``, ``test_ctrl_irq.py``,
       ``test_ctrl_axi.py`` and ``test_ctrl_resets.py``: the time-count
       latch, the three landing modes, the tag lead, time-count steps with
       a tag armed, busy refusals, cancel, the epoch, flips and the owner
       change of adaptation, interrupts, window decode and error responses,
       LUT write ownership and each reset in mid-traffic. Each task checks
       registers, interrupt bits, responses and stream handshakes itself
   * - ``tests_path.svh``
     - ``path_flip_write`` of ``test_dir_lut_port.py``: 32 rounds of one-beat
       LUT writes to the idle bank against a flip request and a path reset,
       with ``EPOCH``, the bank, the flip-refused bit and the LUT word
       checked after every round
   * - ``tests_obs.svh``
     - seven ``obs_`` tasks of ``test_obs_top.py`` and ``test_obs_idle.py``:
       capture contents, a flip after a symbol start, one discard cause a
       run, round robin with muted and disabled antennas, a reset in slot 2
       of D D D S U, buffer reads racing a capture and idle capture taps.
       The tasks set up the schedule and place the disturbance, and the
       Python tests check the logged registers, buffer contents and port
       levels
   * - ``tests_eng.svh``
     - ``eng_run`` of ``test_eng_align.py``, ``test_eng_accum.py`` and
       ``test_eng_abort.py``: one processed capture a step with its coarse
       delay, mode and disturbance, logging the engine registers, the
       matrix and the responses to single beats to every region that the
       engine guards. The checks are in the Python tests
   * - ``tests_loop.svh``
     - ``loop_run`` of ``measure_loop.py`` and of the tests built on it
       (``test_loop_*.py``, ``test_eng_coef_status.py``,
       ``test_path_reset_placed.py`` and the adaptation cases of
       ``test_probe_spec.py`` and ``test_probe_spec2.py``): the closed loop
       step by step with the placed resets, held streams, settings writes
       and table loads of those tests, logging registers, LUT banks,
       captures and matrices. The checks are in the Python tests
   * - ``tests_meet.svh``
     - ``meet_cap_start`` and ``meet_pace`` of ``test_meet.py``, and the
       script operation that places an APB write on a DAC beat for
       ``test_meet.py`` and ``test_meet_ports.py``. Every window handshake
       is logged with its cycle, and the tests check the responses, data
       and cycles
   * - ``tests_probe_reset.svh``
     - ``probe_reset_hw``, ``probe_reset_path`` and ``probe_reset_engine``
       of ``test_probe_resets.py``: each reset alone with the port
       handshakes checked cycle by cycle, one log line a check with the
       cycles that broke it, which the test turns into its verdict
   * - ``tests_probe_spec.svh``
     - ``probe_irq_timing`` and ``probe_soft_reset_timing`` of
       ``test_probe_spec.py``: ``irq`` and the ``tready`` of a path and of
       the observation input cycle by cycle around the writes that the
       test places
   * - ``tests_probe_spec2.svh``
     - ``probe2_wlast``, ``probe2_slots`` and ``probe2_symbols`` of
       ``test_probe_spec2.py``: write bursts whose ``wlast`` is out of step
       with ``awlen``, capture starts under ``TDD_CTRL`` 63, 41 and 0, and
       slots longer than 14 symbols
   * - ``tests_probe_miss.svh``
     - ``probe_miss_reset`` of ``test_probe_miss_reset.py``: the cycle of
       every accepted sample, a ``SOFT_RESET`` write placed on a given
       cycle and both miss counters before and after
   * - ``tests_probe_slot.svh``
     - ``probe_slot_reset`` of ``test_probe_slot_reset.py``: a slot strobe
       and a path reset placed around the first start of symbol offered
       after it, with the capture registers read afterwards
   * - ``tests_probe_kept.svh``
     - ``kept_meter``, ``kept_ovp``, ``kept_counts`` and ``kept_capture`` of
       ``test_probe_reset_kept.py``: path resets placed on meter window
       ends, overpower fires, stall, gap, clip and saturation events and
       capture starts and ends, one verdict line a check

Unit tests
----------

Only the hardest units have a testbench of their own. Each one compares
the unit against a calculation written from its document.

.. list-table::
   :header-rows: 1

   * - unit
     - test
   * - commit engine
     - ``dv/tests/test_unit_commit.py``: directed cases (a tag reached in
       an input gap, time-count jumps on the landing sample and across the
       carry, engine flips refused for a changed epoch or bank or a
       software commit on the same sample, release of the banks with a
       flip pending, commits around the forced token) and random traffic
       with path resets, every output in every cycle against a reference
       model, on eight seeds
   * - memory window
     - ``dv/tests/test_unit_window.py``: every region edge each way,
       random traffic on both channels and on one target port, throughput,
       read and write responses held back against each other and a reset
       in mid-burst, against an address map and target models written from
       this document, and the final memory contents, on both builds
   * - ingress and CFR stage
     - ``dv/tests/test_unit_cfr.py``: the delay of a disabled stage, flow
       at full rate, pulse bank swaps with bus traffic (refusals by a
       generator, a token and the active bank) with and without stalls, a
       peak cluster with and without stalls that leaves four peaks without
       a generator, stage 2, the excess at both ends of its range
       (peaks of a zero threshold, one at the largest normalized power, and
       peaks just above a threshold) with and without stalls, and in both
       stages a path reset whose first cycle is one cycle before, on or
       after the allocation of a missed peak or a token that swaps the
       pulse bank, with the
       stage output, the generator allocation and every bus answer bit for
       bit against the stage's reference arithmetic
   * - interpolator, polar clip, output stage, overpower detector and
       power meter
     - ``dv/tests/test_unit_out.py``: the halfband include file current
       with its design script and the six coefficients at unity gain at
       DC, impulse and random
       (full-scale) samples through the interpolator, the polar clip under
       random committed ceilings and the bound of its table, the output
       stage, the overpower detector firing on bursts, ramping to zero and
       holding until cleared and unmuted (also with the fault cleared right
       after the fire), the running window sum of the detector against the
       direct sum, and every power meter snapshot with odd and short
       windows, all with and without stalls, and a path reset whose first
       cycle is one cycle before, on or after a window end
   * - basis front end and actuator
     - ``dv/tests/test_unit_dpd.py``: identity tables, one LUT, every LUT,
       bank flips, refused bus writes (active bank, owner, busy, partial
       strobe, missing LUT) and the index scale, on both builds, with and
       without stalls, every output word against the reference arithmetic,
       and ``DPD_SAT`` with a path reset whose first cycle is one cycle
       before, on or after a saturated pair
   * - observation schedule and capture
     - ``dv/tests/test_unit_obs.py``: random scenarios on three seeds, the
       idle counts of the capture taps, and a single-shot request two
       cycles before, one cycle before, in and one cycle after the last
       cycle of a capture (only the last two ask for another capture),
       with four and with two antennas, against the bench's reference of
       the schedule, the downlink labels and the bus port. The bench takes
       ``obs_single`` high in cycle t as a request taken in cycle t
   * - FP32 add and multiply
     - ``dv/tests/test_unit_fp.py``: every pair of the corner values and
       80,000 random pairs (40,000 on each of two seeds) of each operation
       bit for bit against NumPy float32 with subnormals flushed, and the
       latency of every result
   * - alignment
     - ``dv/tests/test_unit_align.py``: lags -32 and 31, fractions across a
       sample, gains, phases and noise against the injected delay and gain,
       aborts in every phase, failure cases (among them a first gain sum of
       exactly zero), delays beyond both ends of the correlation range that
       clamp both delay steps and the delay, a constant capture whose step
       sums are zero, and every result bit for bit against
       ``dv/model/hdfe_model_align.py``
   * - alignment window
     - ``dv/tests/test_unit_align_window.py``: taps after a load and after
       advances of one and two samples across word edges, and neither a
       read nor ready after a reset or an abort until the next load
   * - accumulator and matrix memory
     - ``dv/tests/test_unit_accum.py``: random, OFDM through the PA model,
       weak, hot and tiny captures (block exponents -5, 3 and -14), a
       clamped peak, ``z_peak`` with exponent field 0 or 255 and beyond both ends of
       the block-exponent clamp, stream gaps, abort and reset in mid-pass,
       every matrix word bit for bit against an independent implementation of
       Normal-equation accumulator and against float64 within its bound, the
       per-power shifts with ``z_peak`` on and just above every threshold
       for both exponent parities, a mantissa that rounds up to the clamp, the
       cycle formula, the entry order over the whole triangle, the same
       1,024 words from the engine-test model, and the checker's stop on a
       stream sample that no pass requested
   * - solver
     - ``dv/tests/test_unit_solver.py``: random well-conditioned and
       ill-conditioned problems against ``numpy.linalg.lstsq``, the pivot
       threshold on both sides, a collinear matrix, a constant-envelope
       tone, all-zero and zero-basis matrices, too few terms, a NaN or
       infinite energy entry, matrix words whose rounding to FP32 overflows,
       ties, carries and results just below 2^-126 in that rounding,
       negative, subnormal and tiny entries and settings against the
       refusal reasons and the FP32 model (a solve
       pivot below 2^-125 after the check passed, overflow in a trailing
       update and in the back substitution, an ``ADAPT_PIVOT`` whose eighth
       is flushed, infinite or NaN), ``ADAPT_MIN_N`` at every leading-one
       position, aborts in every phase, the reciprocal square root bit for
       bit, untouched memory after every refusal, every capture of the loop
       model accepted bit for bit at the reset values, the tone, copied
       function, empty capture and too few terms still refused at those
       values, and the stored captures equal to what the loop model gives.
       A model-only test holds the FP32 model of the check on the stored
       captures to the condition-check
       figures of Humenne-DFE solver (Condition check). Every
       modulated capture is accepted with a smallest p_i / eps at or above
       the table's, and every tone, and five copied-function pairs of every
       modulated capture, are refused at or below their figures. A NaN
       ``ADAPT_MIN_E`` refuses nothing, because both FP32 comparisons with
       it are false
   * - LUT builder
     - ``dv/tests/test_unit_builder.py``: random coefficient sets bit for
       bit against a NumPy FP32 evaluation, identity, saturation, infinite
       and NaN values, stale results, abort and engine reset, the claim,
       ``busy`` low in the flip request cycle with the other antenna's
       build started in the next, the cycle budget, and the real LUT port
       under bus traffic, also with a refused write, an abort, an engine
       reset and an epoch change in mid-build. An epoch change in the cycle
       after the first, a middle or the last write is taken ends the build
       while that write waits for its answer at the latest cycle of the port
       timing, so ``busy`` must fall exactly 7 cycles after ``done``. The
       middle and last cases also run on the real LUT port. The stand-in
       ports answer at the port
       timing of Humenne-DFE datapath arithmetic (Bus port), and a
       response jitter of n brings answers up to n cycles earlier, but never
       later. They check a write only when they take it, not again in the
       next cycle as the real port does
   * - commit engine and LUT builder where requests meet
     - ``dv/tests/test_unit_probe.py``: a cancel in the cycle in which a
       forward step, a backward step or a hold of the time count rejects an
       armed tag, an engine flip requested in the cycle the engine hands the
       banks back, pending in that cycle or landed one cycle before it, a
       software request with ``FLIP`` in the cycle the engine would take the
       banks, an engine flip requested in the first cycle of a path reset,
       and an engine flip that meets a sample while the LUT port holds a
       write. The engine runs in a bench that the test writes, with a path
       of fixed latency, and the owner, status bits, bank and epoch are
       checked in every cycle against the
       outcomes of Humenne-DFE interface specification (Where requests meet).
       Refusal, reject and landing events may come in the cycle of the
       sample or the next. On the builder bench an epoch change, a live bank
       change, an abort and an engine reset are placed in the cycle of the
       flip request and one cycle later. In the cycle of the request each
       of them withdraws the flip. An epoch or bank change then ends the
       build with ``done`` and a stale result, and an abort or engine reset
       ends it without ``done``. One cycle later the flip request stands and
       the result stays built. The builder is free and holds no claim at
       the end of every case
   * - adaptation controller
     - ``dv/tests/test_unit_adapt.py``: the controller with stand-ins for
       the datapath units (start rules, every abort cause, bus refusals,
       the matrix window, cycle counts), with real commit engines
       against an independent model of the iteration rules, the bank claim
       of a waiting flip, which holds up only its own antenna, through
       refusals and engine and path resets, and the run settings written
       during a run and between its end and its rollback landing, which act
       only from the next run. An engine soft reset whose first cycle is
       each kind of phase end (refused, solved, kept, rolled back, built,
       stale, saturated) changes no status register, and ``ADAPT_CTRL``
       bit 0 reading zero as the build starts sets no claim
   * - register file
     - ``dv/tests/test_unit_regs.py``: every word address of the APB space
       read and written with full, random and zero strobes, and written
       with random strobes and read once more at an address with bits 1:0
       set, against a table written from this document and
       ``hdfe_defs.vh`` that decodes such an address as its word, reset
       values, byte merges, unaligned reads and writes with zero, partial
       and full strobes (read-only words, holes, interrupt and status
       clears, single shot, a ``COMMIT_CTRL`` request without byte 0, byte
       0 alone and a cancel with byte 1 alone), the exact wait state,
       interrupt rules, commit requests and their refusals, exactly one
       engine select per access, random mixed traffic with a quarter of the
       addresses unaligned, gaps and a reset in mid-access, on both builds
   * - register header
     - ``dv/tests/test_regs_header.py``: ``sw/hdfe_regs.h`` equal to the
       output of ``sw/gen_regs.py``, marked as generated and equal define by
       define to ``hdfe_defs.vh``, and every table of the Registers chapter
       of Humenne-DFE interface specification (global,
       engine, observation, per-antenna,
       settings group, adaptation status, interrupt bits, default
       coefficient set, status codes, header names and prefixes), the
       memory window map, the matrix and coefficient entries, the complex
       block word, the coefficient status word and the widths of the bus
       and stream ports against the header: addresses, offsets, ranges,
       reset values, stored bits, field positions and codes. The AXI
       response and burst codes are compared with their AXI4 encodings. The phase, iteration, halt and refusal tables of
       Adaptation engine (Controller, Iteration, Halt) and
       Humenne-DFE solver (Refusal reasons) must give the same
       codes as the status code table. Every name of the prefix tables must
       exist in the header, and every compared define must fall under the
       prefix tables or the register naming rule, except the design widths
       and counts that the test lists. A
       table of Humenne-DFE interface specification
       that the test neither compares nor lists as holding no define
       fails, and so does a register-map define that is not compared,
       except the design constants the test lists. The test does not read
       the RTL. The access column, port directions, the widths of ports
       without a define and most values of the second prefix table are not
       compared, and a port that has no width define can be missing from
       the port table without a failure

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - file
     - covers
   * - ``test_ctrl_regs.py``
     - reset values and access rules of every register, computed from the
       tables of Humenne-DFE interface specification
       (Registers), ``COMMIT_CTRL`` reads, a request
       without byte 0, byte 0 alone and a request refused for two reasons,
       script landing and streams, the cycle watchdog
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
       strobes, the worst-of-burst write response, LUT write ownership and
       a script burst written to the idle LUT bank and read back
   * - ``test_ctrl_resets.py``
     - the hardware reset, each path soft reset and the engine soft reset
       in mid-traffic, with an APB and an AXI access right after each, and
       the other antennas' DAC streams unchanged beat for beat
   * - ``test_probe_resets.py``
     - the hardware reset, a path soft reset of the last antenna and the
       engine soft reset, each alone while every stream runs at full rate,
       with the port handshakes checked cycle by cycle. Every stream, the
       APB and both AXI address channels are offered a transfer in each
       cycle of the hardware reset, which meets a LUT read and a capture
       buffer write burst, and the addresses held through it must be taken
       in the first cycle after it. A LUT read burst spans the path reset,
       and capture buffer, matrix and LUT bursts span the engine reset,
       with each capture buffer beat's response computed from the cycle in
       which the buffer takes it. An APB read starts in the first cycle
       after each soft reset. ``s_axis_obs_tready`` must be low in the
       hardware reset and the engine reset and in the cycle after each, and
       high otherwise. The 22 checks are separate tests, run in both builds
   * - ``test_path_bitexact.py``
     - every DAC beat against the model on random and OFDM stimulus on
       several antennas at once, with gaps and backpressure, no sample
       lost or repeated across commits, and the stored cancellation pulse
       equal to the output of its generator script
   * - ``test_path_commits.py``
     - each landing mode seen at the DAC, every setting committed, pulse
       swap, LUT flip on an even sample, peak cluster, threshold raise
       after a peak, commits around the forced token
   * - ``test_path_dr.py``
     - DR-1, DR-4 (seven phases), DR-6 and DR-9 against the model
   * - ``test_obs_top.py``
     - captured x, u and y at three coarse delays, flips 1, 260, 436, 437, 438
       and 499 samples after a symbol start, every discard reason, round robin and settle,
       TDD alignment after resets in slot 2, bus reads racing a capture
   * - ``test_targets.py``
     - PAPR and EVM of the RTL output on the 100 MHz 256-QAM signal
       against the targets, and the RTL output equal to the model's
   * - ``test_prot_shutdown.py``
     - the firing sample, the ramp to exactly zero, zeros until the fault
       is cleared and an unmute lands, the sticky fault and its interrupt,
       the fault kept through a path reset (DR-11), tag, symbol and sample
       commits carrying a flip or an unmute landing one pair before, on and
       after the firing pair, unmutes 10 and 20 pairs after it, and sample
       commits accepted while the firing pair reaches the output. Each
       commit lands whole (epoch, active group and bank) and the output
       still reaches zero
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
       Humenne-DFE alignment, Accuracy
   * - ``test_eng_accum.py``
     - every matrix word bit for bit against the model on two captures
       with different block exponents, the fit solved from each matrix
       within 1.0 dB of float64, capture buffer and matrix window refused
       during processing and answered after it, and ``ENG_ACC_CYC`` and
       ``ENG_MAT_CYC`` within their budgets (DR-8, ``ENG_PASSES`` is only
       printed)
   * - ``test_eng_abort.py``
     - an engine soft reset and a path soft reset in alignment and in
       accumulation and adaptation disabled in alignment, each counted in
       ``ENG_ABORTS`` and followed by capture buffer, matrix and coefficient
       reads answered OKAY and a matrix write answered SLVERR, then a clean
       run equal to the model
   * - ``test_loop_dr.py``
     - DR-3, DR-4 (iteration part), DR-7, DR-13 and DR-14 at the top level
   * - ``test_loop_halts.py``
     - a rollback after a deliberately worse update, halt reasons 1 to 4,
       a re-enable that clears a halt, and banks that software takes back
       and flips in state 2, after which the engine starts a new iteration.
       Halt reason 5 is not tested, because no stimulus at the ports can
       reach it: only engine flips change the bank while the engine owns
       it, and giving the banks to software returns the iteration to
       state 0
   * - ``test_loop_settings.py``
     - ``ADAPT_MARGIN``, ``ADAPT_CEIL``, the rollback and refusal limits of
       ``ADAPT_LIMITS`` and the matrix-only bit of ``ENG_CTRL`` written
       during a run: that run decides, halts or stops as the values it took
       give, and the next run as the written values give, each outcome
       computed from the alignment and solver models on the dumped captures
       and matrices and shown to differ between the two values. Every
       setting is written once in the alignment and once late. The late
       writes are placed from the engine's phase and the phase lengths of
       the run before, and the test checks the cycles: the margin and the
       ceiling in the last cycle of the alignment, before the evaluation,
       and the matrix-only bit and the refusal limit in the last cycle of
       the accumulation, before the run solves or ends. The ceiling and the
       rollback limit are also written while the run's rollback waits on a
       stopped input, before the landing that decides the halt. Both builds
   * - ``test_loop_targets.py``
     - the closed loop of ``make aclr-loop`` on one antenna a build: the
       ACLR target after five updates, ``ADAPT_LAT`` and ``ADAPT_LAT_MAX``
       under the latency limit, no refusal, rollback or halt, each solve
       against ``numpy.linalg.lstsq``, the builder's LUT contents against
       the model bit for bit, and no engine register, coefficient table or
       delay written before adaptation starts
   * - ``test_loop_idle_ant.py``
     - antenna 0's input stopped, and in a second run its DAC side held,
       during the last LUTs of its build: its flip waits with the bank
       claim while each other antenna lands two updates, then lands on the
       first sample accepted after the stream resumes, with the DAC beats
       around it equal to the model. While the flip waits, a LUT write of
       either bank answers SLVERR and writes nothing, and a software request
       with ``FLIP`` gets ``pslverr`` and the flip-refused bit. In the first
       run the antenna's next flip waits too, and clearing its
       ``ADAPT_CTRL`` bit 0 in another antenna's accumulation drops it as
       refused and ends the claim without an ``ADAPT_STALE`` count. The idle
       bank then takes a bus write, nothing lands when the stream resumes,
       and the antenna's next build lands on the first sample after its
       resume. In the second run a path reset in the second wait ends the
       claim and counts ``ADAPT_STALE`` while the other antenna's run lands
       its update. The third flip waits through an engine reset, which
       clears the iteration state and keeps the claim and the flip, and
       lands on the first sample after the resume, leaving the antenna in
       state 0. The testbench takes each
       hold, release and reset on the first capture or step end that fits
       it, and the checks read the antenna of every capture from the log.
       Every solve of the first step after the hold is refused (``ADAPT_PIVOT``
       1.0 for that step), so its capture is taken again twice and the
       later actions come one step later than in an undisturbed run. Both
       builds, the small one with antenna 1 beside the held antenna
   * - ``test_loop_engine_reset.py``
     - an engine soft reset in a build after its first LUT, with the bank
       claim set: the claim and the iteration end, no flip is requested in
       the 8,000 cycles after, the next capture starts a new iteration whose
       bank equals the builder model, and the capture after it evaluates
       that update against the alignment model. In a second run antenna 0's
       input stops during the last LUT of its build, and the engine is reset
       while the flip waits: the claim and the flip are kept and the state
       returns to 0. The flip lands on the first sample after the resume,
       with the DAC beats around it equal to the model, and leaves the
       antenna in state 0, so its next capture is not evaluated
       (``ADAPT_ERR`` and ``ADAPT_ROLLBK`` unchanged) and starts a new
       iteration, which the capture after it evaluates. Both builds
   * - ``test_path_reset_placed.py``
     - a path reset that the engine sees in the first cycle of the
       evaluation (phase 6), and one cycle before, on and after the
       builder's flip request, each followed by a clean iteration
   * - ``test_eng_coef_status.py``
     - a path reset on every cycle of the coefficient writes, and an
       engine reset at their edges and middle, each followed by a read of
       the coefficient region and its status word through the window. The
       simulation is forked after the accepted solve of one capture
       (``dv/tb/hdfe_tb_branch.cpp``), and each copy takes one offset, so
       the capture and the processing before the writes run once
   * - ``test_obs_label_loss.py``
     - slot strobes one symbol apart, as a burst of six and for 4,000
       samples: the loss event and status bit, the discard of the running
       capture with reason 7, no capture finishing while labels are lost,
       and the label queue against its model
   * - ``test_obs_idle.py``
     - continuous captures while one antenna's input stops when it is
       picked or while the switch settles on it, its DAC side holds
       ``tready`` low, its input pauses for 1,023 and 1,024 cycles, its path
       is reset or the engine is reset, with ``obs_ant_sel`` and
       ``obs_settle`` cycle by cycle against the schedule model in
       ``dv/model/hdfe_model_obs_sched.py`` and a capture of the antenna
       after it resumes
   * - ``test_dir_lut_port.py``
     - one-beat LUT writes to the idle bank of the first and of the last
       antenna while a flip lands and the path is reset a cycle or a few
       after it, in 32 rounds that move the landing against the writes. A
       beat answered OKAY is written and a refused one is not, and the
       actuator's checker sees no write to the bank it reads
   * - ``test_meet.py``
     - window reads placed on the start of a capture (buffer beats taken at
       c - 2 to c + 1) and on the start of the matrix-only run that
       processes it, one cycle after the capture's last sample cycle r (matrix
       beats taken at r - 2 to r + 2, buffer beats from r - 2 to r + 3),
       with each beat's response, data and
       presentation cycle. The pace of each memory alone, with a read and a
       write burst on it and beside a burst on another memory, and one-beat
       writes meeting a streaming read from the first meeting after
       ``rst_n``. An overpower fire one cycle before, in the first and in
       the second cycle of a path reset, with the fault, the interrupt bit
       and the output kept at zero until a clear and an unmute
   * - ``test_meet_ports.py``
     - directed meetings placed on their cycle from the DAC and event logs,
       in both builds: request, shadow, tag and fault clear writes one
       cycle before, in and after a token's exit cycle, a software flip
       pending when ``ADAPT_CTRL`` hands the banks to the engine, a fault
       clear while a tag commit is pending and from its landing cycle, a
       request written while the path is held in reset, ``METER_LEN``
       written in a window and in its start cycle and both W1C bits in the
       cycle a window ends, a fault clear in the cycle of the last fire and
       a cycle later, single-shot writes around a capture's last busy cycle,
       ``ENG_CTRL`` written one cycle before and in a run's start cycle and
       ``COEF_MAP`` in it and the cycle after, and a label loss meeting the
       ``OBS_CTRL`` bit 3 write that clears ``OBS_STATUS`` bit 6
   * - ``test_probe_spec.py``
     - reset values and stored bits of the engine settings, ``IRQ_ENABLE``,
       ``SOFT_RESET`` and ``COEF_MAP`` (bit 7 of a byte, words beyond
       ``NUM_COEF`` / 4), writes refused by the read-only engine,
       observation and adaptation status registers, writes with ``pstrb``
       zero at read-only, refused and unlisted addresses, address bits 1:0
       ignored in every register block, the decode order of AXI write beats
       with a partial or empty strobe, ``irq`` cycle by cycle against a
       landing, a W1C and ``IRQ_ENABLE`` writes, also in the cycle of the
       event, ``tready`` of a path and of the observation input cycle by
       cycle around ``SOFT_RESET`` writes, ``METER_WINDOW`` after
       ``METER_LEN`` 0, 1 and 3, and 17 refused solves with the refusal
       limit off, after which ``ADAPT_REFUSE`` reads 17 and the consecutive
       count 15
   * - ``test_probe_spec2.py``
     - write bursts whose ``wlast`` comes early, on no beat, one beat late
       or mid-burst, each answered OKAY once after ``awlen`` + 1 beats and
       read back. The bound bus checker stops a run on such a burst, so
       every assertion is off while one runs. ``TDD_CTRL`` 63 and 41
       against 0 by the spacing of capture starts when slot 0 alone has a
       downlink symbol, slots of 20 symbols in which only symbols 0 to 13
       start a capture, ``OBS_CTRL`` writes without byte 0 that start no
       capture, ``OVP_CTRL`` 7 with a threshold that only a 64-sample mean
       separates, ``OUT_RAMP`` 0 and CFR half lengths 129 and 255 against
       the model, a saturated build with the saturation limit off that
       requests its flip, and 16 rollbacks with the rollback limit off,
       after which ``ADAPT_ROLLBK`` reads 16 and the consecutive count 15
   * - ``test_probe_loop.py``
     - a path reset in the accumulation of a run whose evaluation kept its
       update, after which ``ADAPT_ERR`` keeps the evaluated error power,
       the update stays live, the antenna is left in state 0 and its next
       capture is not evaluated again. Solver refusals with reason 2
       (``ADAPT_MIN_E`` 1e30) and reason 4 (``ADAPT_DELTA`` infinite), which
       write no coefficient, and the reason kept through the accepted solve
       that follows. ``ADAPT_CTRL`` bit 0 cleared in the alignment of a
       matrix-only run, which goes on to its matrix without an abort. A halt
       on one refusal cleared by the engine soft reset, which keeps
       ``ADAPT_REFUSE`` and the owner, after which the antenna is processed
       again. Placed on the last busy cycle L of a capture that a
       matrix-only run processes, an engine soft reset first holding in
       L - 1 to L + 2 and a path soft reset in L - 1 to L + 1, each checked
       for the discard or finish, the run and ``ENG_ABORTS``, and
       ``ADAPT_CTRL`` bit 0 reading zero from one cycle before, the cycle of
       and one cycle after the start of a full run. Single shots dropped by the engine
       soft reset, continuous captures under hold that one capture buffer
       write lets go for exactly one more capture, and a silent observation
       whose alignment fails at the correlation with ``ENG_STATUS`` bit 2,
       zero alignment registers and no accumulation. Both builds
   * - ``test_probe_abort.py``
     - an engine soft reset first holding one cycle before, in and one
       cycle after the end of an accumulation (its cycle taken from
       ``CAP_TIME`` and ``ENG_MAT_CYC``), of a solve refused with reason 2
       and of the evaluation of a landed update. The last two ends are
       taken as the cycle before ``ENG_STATUS`` first reads the next phase
       or idle, read in every cycle by three runs of one script. Each case
       checks ``ENG_ABORTS``, ``ENG_STATUS``, the alignment and
       accumulation registers, ``IRQ_STATUS`` bits 26 to 29, the bank and
       every per-antenna adaptation status register. ``ADAPT_CTRL`` bit 0
       reading zero from the cycle the builder starts (the cycle before
       ``ADAPT_STAT`` bit 5 rises) and from the cycle after, each leaving
       no claim and no flip, after which the bit is set again and the
       antenna's next capture starts a run. Both builds
   * - ``test_probe_data.py``
     - ``CLIP_CEIL`` 0, 1, 0x7FFF, 0x8000 and 0xFFFF on full-scale corners
       and on samples one LSB either side of a ceiling, with every DAC
       sample inside its ceiling and ``CLIP_COUNT`` equal to the model.
       ``TRIM`` at its signed limits, full-scale square waves that
       overshoot the interpolator, the LUT index scale at 0 and 0xFFFF
       with a LUT that saturates, ``DPD_SAT`` unchanged by samples that
       leave in bypass, and delays 0 and 7 in every ``DPD_DELAY`` word of
       the build. CFR thresholds 0, 0x8000 and 0xFFFF and half length 0 in
       both stages with both miss counters, a ninth peak one sample before
       and on the sample at which a generator is free again for half
       lengths 0, 20 and 128, and path resets just after and one sample
       before the allocation of a ninth peak, which counts as a miss only
       in the first case. Commits that reach the ramp in mid-ramp (a slope
       change, mutes and unmutes from an intermediate gain), an unmute
       ramp of 65,535 samples, a mean power equal to ``OVP_THRESH`` that
       fires and one LSB below it that does not, and a fire during an
       unmute ramp. These tests compare every DAC beat with the model.
       ``CCDF_THRESH`` writes placed on DAC beats inside a window, with the snapshots computed from the DAC log, and
       ``STALL_COUNT`` and ``GAP_COUNT`` counted cycle by cycle, zero
       before the first accepted sample and paused for the cycles of a
       path reset
   * - ``test_probe_miss_reset.py``
     - in each stage alone, input 100 with 30000 on every sixth sample so
       that every generator stays busy, and a path reset whose first cycle
       is one cycle before, on or after the allocation of a missed peak,
       placed from the cycles in which samples are accepted. The miss
       count must equal the model's misses among the peaks allocated before
       the reset. Both builds
   * - ``test_probe_slot_reset.py``
     - a slot strobe and a path reset whose first cycle is one cycle
       before, on or after the cycle in which the first start of symbol
       after the strobe is offered, the beat offered again after release,
       and a single-shot capture on pattern slot 0 with every symbol
       downlink. ``CAP_DONE``, ``CAP_DISCARDS`` and ``CAP_TIME`` show
       whether that beat carried the start of slot, against the model
       ingress. Both builds
   * - ``test_probe_reset_kept.py``
     - path resets whose first cycle is placed around a meter window end
       (with the ready bit clear and set), an overpower fire, stall and gap
       events, ``CLIP_COUNT`` and ``DPD_SAT`` events, and the first and
       last busy cycles of a capture, each checked against the meeting
       rows and the registers that a path reset keeps. Both builds
   * - ``test_probe_bus.py``
     - random APB and AXI traffic from fixed seeds, with the datapath idle,
       against a register and window model built from the tables of
       Humenne-DFE interface specification and ``sw/hdfe_regs.h``. Two seeds of 3,000 APB
       operations cover every mapped register and a sample of holes, with
       random strobes, address bits 1:0, idle cycles between accesses and
       setup phases without an access phase. Every read, ``pslverr``, the
       single wait state, ``TIME_LO`` against the time count, the
       ``TIME_HI`` latch across a 2\ :sup:`32` boundary, commit requests,
       cancels and refusals, the owner, path and engine soft resets, W1C
       and ``irq`` are compared, and ``prdata`` and ``pslverr`` must be zero
       outside the cycle with ``pready``. Two seeds of 600 segments mix this
       traffic with LUT, pulse, capture, matrix and coefficient bursts of 1
       to 256 beats, bad sizes and burst types, partial and empty strobes
       and unmapped addresses, run one after another, in three lanes at
       once (APB, AXI writes, AXI reads) or as batches whose addresses are
       issued without waiting for responses. Every beat's response and
       every read-back word is compared, except words that a write running
       at the same time may change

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

   * - file
     - test
     - covers
   * - ``test_dir_commit.py``
     - ``test_dir_bank_writes_refused_in_flight``
     - back-to-back bursts to both LUT banks and all four pulse banks from
       a flip landing until one sample before its token leaves, and again
       for a commit without a flip. Every burst answers SLVERR,
       the banks are unchanged afterwards, ``COMMIT_STATUS`` shows the
       flight up to the last sample and the inactive banks accept writes
       after it
   * - ``test_dir_commit.py``
     - ``test_dir_trim_commit_keeps_flipped_bank``
     - a flip, then a commit that changes only ``TRIM``. The active bank
       stays, as seen in ``COMMIT_STATUS`` bits 4 and 6 and at the DAC
   * - ``test_dir_commit.py``
     - ``test_dir_pulse_swap_in_flight``
     - both stages swap pulse banks while their generators play pulses
       that span the token
   * - ``test_dir_commit.py``
     - ``test_dir_lut_flip_pair_boundary``
     - LUT flips requested at an odd and at an even input sample. The pair
       before the flip comes from the old bank and the pair of the flip
       from the new bank
   * - ``test_dir_commit.py``
     - ``test_dir_active_group_at_landing``
     - the active group at offset 0x80 for sample, symbol and tag commits.
       It keeps the old value while a request is pending and shows the new
       one within one APB poll period (four cycles) after the landing
       cycle taken from the event log
   * - ``test_dir_reset.py``
     - ``test_dir_reset_during_commit``
     - path reset with a flip commit pending, just landed, in mid path and
       one sample before its exit. The commit is dropped while the active
       group, the bank and ``EPOCH`` keep what had landed, the banks answer
       SLVERR in reset, a request and a LUT write straight after release
       land on the forced-token sample and are accepted, and antenna 0
       runs undisturbed
   * - ``test_dir_reset.py``
     - ``test_dir_reset_leaves_muted``
     - an unmuted path is reset. The DAC output is exactly zero through the
       forced token and a commit that keeps the mute, and the unmute ramp
       of the next commit follows the model
   * - ``test_dir_cfr.py``
     - ``test_dir_threshold_commit_after_peak``
     - a threshold and pulse bank raise landing 0, 1, 2, 5, 12, 25 and 40
       samples after a peak that lies between the old and the new threshold, with later
       peaks below and above the new threshold
   * - ``test_dir_cfr.py``
     - ``test_dir_generator_overflow``
     - a cluster of sixteen peaks against eight generators. ``CFR1_MISS``,
       ``CFR2_MISS`` and ``CLIP_COUNT`` equal the model counts and no DAC
       sample exceeds the clip ceiling

An APB read takes three cycles with its wait state, so
``test_dir_active_group_at_landing`` bounds the change to a window of four
cycles instead of one cycle.

Phases that bus polling cannot hit are reached through monitors that
``dv/tb/hdfe_tb_engmon.sv`` binds into the controller, the LUT builder and
the solver. They only time the stimulus. Before the first step the bench
measures how many cycles a ``SOFT_RESET`` write takes to reach the engine,
and a later reset is placed from the same event of the previous run (the
alignment length, the last LUT's first write to the flip request, or the
solve start to the first coefficient write). The outcome is checked at the
registers and the window only.

Model tests and measurement scripts
-----------------------------------

These files run the reference model alone or drive the top-level
testbench for a measurement.

.. list-table::
   :header-rows: 1

   * - file
     - checks
   * - ``test_eng_model.py``
     - the engine model without RTL: the reciprocal, the FP32 packing and
       the complex block matrix word, the per-power envelope shifts,
       the accumulator's entry order, the alignment model against every
       bound of the accuracy
       table of Humenne-DFE alignment (Accuracy) at four gains
       without noise and at 60, 40 and 30 dB, noise-free delays made by the
       receiver model, agreement with a floating-point alignment, failure
       on silence, matrices that solve within 0.05 dB of a float64 fit at
       three signal levels, the block exponent range, the NumPy closed loop
       from about -32 dBc to below -45 dBc in five iterations without a
       rollback, and the model's coefficient tables equal to the default
       coefficient set of Humenne-DFE interface specification
   * - ``measure_papr.py``
     - ``make papr`` and ``test_targets.py``: PAPR and EVM of antenna 0's
       DAC output (large build by default) on 14 symbols of the 100 MHz
       256-QAM signal with the tuned CFR settings, against the targets of
       ``README.md``, and the RTL DAC stream against the model's. It fails
       on a missed target or a difference, and exits with code 2 when it
       cannot run
   * - ``measure_loop.py``
     - ``make aclr-loop`` and the runs of ``test_loop_targets.py``: the
       closed loop described under Closed loop, with the ACLR of every LUT
       state, ``ADAPT_LAT`` and ``ADAPT_LAT_MAX``, each solve against
       ``numpy.linalg.lstsq`` and each built bank against the builder
       model. It fails when an antenna misses the ACLR target after five
       updates or the latency limit of 368,640 cycles, or when a solve or
       a build does not match

Formal proofs
-------------

``make formal`` (``dv/formal/run_formal.py``) runs the SymbiYosys tasks
below, one task for every two cores that it may use and at most three at a
time, and fails when a task ends in any way other than the one listed,
including an error, an undecided proof or its 600 s limit. The harnesses
are read with the slang frontend of Yosys and proved with smtbmc and yices
by k-induction or, for the LUT builder, with abc pdr, so every pass is
unbounded. The tasks are ``prove`` and ``cover`` of
``dv/formal/commit/commit.sby``, ``pulse``, ``lut``, ``lut_write`` and
``cover`` of ``dv/formal/own/own.sby``, and ``ready``, ``release`` and
``cover`` of ``dv/formal/builder/builder.sby``. The induction depth or
engine and the run time of each proof task are given in the table. Lemmas
over the commit engine's registers (the ``inv_`` assertions of the
harness) close the induction and are proved with the properties.

The commit engine tasks hold one ``hdfe_commit_engine`` and a model of its
surroundings. The hardware reset is applied in the first cycle only. The
rules of the register file are assumed: no request with ``MODE`` 3, no
request together with a cancel and no flip request while the engine owns
the banks or the LUT port holds a write. The LUT port's busy flag is
free. Samples are accepted in any cycle out of path reset. The time count is free, so it can jump, hold or step back, but it
stays below 2\ :sup:`63` and never wraps. Engine flip requests carry any
epoch and bank, and the adaptation enable and the engine idle flag are
free. The path is a queue of marked samples (token, flip, forced token)
that leave in order at free times, at least one cycle after they enter,
and a path reset empties it.

The ownership tasks add the LUT bus port (``hdfe_dpd_lut_port`` with two
LUTs) and the pulse memory of one CFR stage (``hdfe_cfr_pulse_mem``) to
that model, with the port's busy flag connected to the commit engine and
no rule of the register file assumed for it. Their RAM contents are left
out and read data is free. Bus, builder and generator requests are free.
A path reset can come in any cycle, also while the port writes. The
actuator's bank select loads ``act_bank`` when a flip sample passes it,
no sooner than 15 cycles after the landing, and follows ``act_bank``
during a path reset. The stage's
working pulse bank loads the active group's bank when a token passes it,
and the active group's bank takes any value when a commit lands.

The LUT builder tasks hold one ``hdfe_lut_builder`` with two antennas, two
LUTs and four coefficients. Its power table and datapath
(``hdfe_lut_builder_pow``, ``hdfe_lut_builder_dp``) are black boxes with
outputs that are free in every cycle, which stands for any values and any
timing of the FP32 units. The hardware reset is applied in the first cycle
only. Every input is free, including the engine reset, the abort, the
epochs and active banks and every LUT port handshake and response, except
that ``start`` is never given while ``busy`` is high. The ``release`` task
adds one rule for the LUT ports: an accepted request is answered within 8
cycles, the longest time of the port timing table (see Bus port in the
datapath chapter).

.. list-table:: Properties proved by ``make formal``
   :header-rows: 1

   * - property
     - task, depth, time
     - bound checker assertion
   * - a landing, a flip and an engine flip need an accepted sample
       (``land_on_accept``)
     - ``prove``, 6, 4 s
     - ``land_needs_accept``, ``rule_eng_on_accept``
   * - the active copy is taken exactly with the token, the token carries
       the flip of its request, and a request lands at most once
       (``copy_with_token``, ``token_carries_flip``, ``land_once``)
     - ``prove``
     - ``rule_copy_with_token``, ``rule_token_carries_flip``,
       ``rule_land_once``
   * - the epoch steps by one on a landing, an engine flip or a path reset
       and holds otherwise, and the bank toggles exactly on a flip
       (``epoch_counts``, ``bank_on_flip_only``)
     - ``prove``
     - ``epoch_steps``, ``epoch_holds``, ``bank_toggles_on_flip``,
       ``bank_holds``
   * - a tag lands only at or after its time with no jump since it was
       armed, a tag less than 4 cycles ahead is rejected in the next
       cycle, a tag 4 or more cycles ahead is armed, a jump, hold or step
       back while armed is rejected and flagged in that cycle, and a
       rejection never lands (``tag_lands_due``, ``tag_lead_rejected``,
       ``tag_lead_armed``, ``tag_jump_rejected``, ``reject_not_landed``,
       ``reject_only_tag``)
     - ``prove``
     - ``rule_tag_lands_due``, ``rule_tag_lead_rejected``,
       ``rule_tag_lead_armed``, ``rule_tag_jump_rejected``,
       ``reject_never_lands``, ``rule_reject_only_tag``
   * - at most one software commit is pending or in flight, at most one
       engine flip is pending or in flight, the flight bits follow the
       marked samples in the path, and a request while busy changes
       nothing (``pending_or_flight``, ``eng_pending_or_flight``,
       ``busy_bits``, ``flight_tracks_token``, ``eng_flight_tracks_flip``,
       ``path_no_overflow``, ``busy_keeps_request``)
     - ``prove``
     - ``rule_pending_or_flight``, ``rule_eng_pending_or_flight``,
       ``rule_busy_bits``, ``rule_flight_tracks_token``,
       ``rule_eng_flight_tracks_flip``, ``rule_path_no_overflow``,
       ``busy_blocks_request``
   * - a pending commit lands on the first eligible accepted sample: the
       next accepted sample (mode 2), the next accepted start of symbol
       (mode 1), or the first sample accepted at or after the tag (mode
       0), unless the path is in reset or the forced token is in flight
       (``sw_lands_when_due``)
     - ``prove``
     - ``rule_sw_lands_when_due``
   * - nothing lands while the forced token is in flight, and a tag that
       comes due then is rejected (``nothing_behind_forced``,
       ``tag_behind_forced_rejected``)
     - ``prove``
     - ``no_landing_behind_forced``, ``rule_nothing_behind_forced``,
       ``rule_tag_behind_forced_rejected``
   * - an engine flip lands only with the epoch and bank it carries,
       under engine ownership, never with a software landing and never
       while the LUT port holds a write, a stale one is refused at the
       sample, and every pending flip is answered at an accepted sample
       (``eng_done_matches``, ``eng_waits_for_lut``,
       ``eng_stale_refused``, ``eng_answered``, ``eng_needs_owner``)
     - ``prove``
     - ``rule_eng_done_matches``, ``no_engine_flip_while_lut_writes``,
       ``rule_eng_stale_refused``, ``engine_flip_answered``,
       ``engine_pending_needs_owner``
   * - the engine becomes owner exactly when the enable is set, the engine
       is idle and no software flip is pending, in flight or requested,
       software becomes owner exactly when the enable is clear and no
       engine flip is in flight, a pending engine flip is then refused,
       and no software flip is busy under engine ownership
       (``owner_grab_rule``, ``owner_grab_taken``, ``owner_release_rule``,
       ``owner_release_taken``, ``owner_release_refuses``,
       ``owner_excludes_sw_flip``)
     - ``prove``
     - ``rule_owner_grab``, ``rule_owner_release``,
       ``rule_owner_release_refuses``, ``owner_excludes_sw_flip``
   * - a pulse bank is written only when neither the active group nor the
       working copy selects it, no generator reads it, no token is in
       flight and the path is out of reset (``pulse_write_idle_bank0``,
       ``pulse_write_idle_bank1``, ``pulse_write_no_flight``)
     - pulse, 8, 2 s
     - ``bank_write_idle``
   * - the LUT port takes a bus or builder write only from the owner, to
       a bank that neither ``act_bank`` nor the actuator selects, with no
       token in flight, no software flip pending or in flight and out of
       path reset, and it checks the same again in the next cycle before
       its first write (``lut_take_*``, ``lut_held_*``)
     - lut, 12, 3 s
     - ``busy_write_refused``, ``late_busy_write_refused``,
       ``builder_write_refused``
   * - a LUT write never reaches the bank the actuator reads
       (``lut_write_not_read``)
     - lut
     - ``no_write_to_active_bank``
   * - every LUT datapath write goes to a bank that neither ``act_bank``
       nor the actuator selects, and no flip lands while the port writes,
       through path resets and ownership changes
       (``lut_write_not_read``, ``lut_write_idle_bank``,
       ``lut_write_no_flip``)
     - lut_write, 12, 2 s
     - ``no_write_to_active_bank``, ``no_write_to_live_bank``,
       ``no_flip_while_writing``,
       ``no_sw_flip_request_while_lut_writes``
   * - the LUT builder's ``busy`` is low in every cycle with a flip
       request and in the cycle of ``done``, except after a stale end with
       a LUT port request still unanswered, and between ``done`` and the
       next ``start`` it is high only while that request is unanswered
       (``ready_at_flip``, ``ready_at_done``, ``ready_after_done``)
     - ready, pdr, 2 s
     - ``free_at_flip``, ``free_at_done``, ``free_after_done``
   * - the LUT builder requests a flip only while the antenna's epoch and
       live bank equal ``flip_epoch`` and ``flip_bank`` in that cycle, and
       ``done`` with ``built`` high comes only with a flip request
       (``flip_on_tag``, ``built_with_flip``)
     - ready
     - ``flip_at_tag``, ``built_needs_flip``
   * - the LUT builder's ``busy`` is low at the latest 7 cycles after
       ``done`` (``busy_after_done``)
     - release, pdr, 2 s
     - ``free_within_bound``, which does not apply the bound while a LUT
       port answer takes more than 8 cycles from acceptance, as the proof
       assumes. No port of the benches answers that late.

The cover tasks reach, within 16 and 14 cycles, a tag and a symbol
landing, a lead and a jump rejection, an engine flip landing while a
software token is in flight, a stale engine flip refused, a landing on
the forced sample, an owner release with a pending engine flip, bus and
builder writes of a whole LUT word, a bus write refused at its second
check because a flip was requested in the cycle it was taken, a flip
request refused while the port writes, a LUT write that goes on through
a path reset, a pulse write and a refused pulse write. The builder's cover
task reaches a flip request in step 215 and a new ``start`` in the cycle
after it. It runs with one LUT, ports that are always ready and answer in
the next cycle, tags that never move and the datapath at its fastest,
because a build of two LUTs takes over 400 cycles and a free search to that
depth takes several minutes. In the ``.ci/run`` runs listed in
Sign-off (Continuous integration) the formal
stage took 30 s of wall time (46 s of CPU
time) on four cores, 44 s on eight cores and 60 s on two, most of it in
the builder's cover task.

The exclusion of LUT writes and flips has three parts in the RTL: the
port's second check, the refusal of a software flip request while the
port writes, and the hold on engine flip landings. With any one of them
taken out of a copy of the RTL, the ``lut_write`` task fails with a flip
that lands while the port writes. These runs were made by hand and are
not part of ``make formal``. The bound checker assertions in the third
column run in every simulation.

Coverage
--------

``make test`` builds every unit bench with Verilator line and user
coverage (``--coverage-line --coverage-user``, toggle coverage off), and
every run writes its own data file under ``build/coverage/data``, one
folder per bench, named after the test that wrote it. Line and branch
counters double the time of a top-level simulation, so the top-level
tests run on builds that keep the assertions and the cover points but
have no line or branch counters, except the tests listed in
``LINE_TESTS`` of ``dv/tests/conftest.py``. The list was taken from a run
with every top-level test on counters (pytest option ``--hdfe-lines
all``) by ``dv/coverage/report.py --by-test``: it drops tests, longest
first, while the rest and the unit benches still hit every line and
branch point of that run, and each listed test hits a point that no
other listed test or unit bench hits. The closed-loop tests hit no point
of their own. A new top-level test runs without line counters until it
is listed, so the list must be taken again when the tests change. ``dv/coverage/coverage.vlt``
turns the line counters off in the testbench, the unit benches and the
checkers, so only the files of ``rtl/hdfe.f`` carry them, while the
checkers keep their cover points. The instrumented run is the test run,
so CI runs the suite once. ``make test`` sets ``HDFE_COVERAGE=1`` for
this, and pytest started without it builds plain benches, which the
mutant runner uses. ``make coverage`` (``dv/coverage/report.py``)
merges the data with ``verilator_coverage``, writes annotated sources to
``build/coverage/annotated`` and prints the figures of every RTL file,
the total and the hits of every cover point. It fails when a bench has no
data, when the total line or branch coverage is below 90%, when a cover
point was never hit without being listed, or when an exclusion no longer
matches.

Verilator counts blocks, not source lines. Here a line is one line
point of Verilator, which is a statement block (the body of an always
block, a function or a procedural branch) or a case item. A branch is
one branch point, which is one arm of an ``if`` (the implicit ``else``
included) or of a ``?:`` operator. Continuous assignments without a
condition carry no point, so ``hdfe_axi_window.v`` and
``hdfe_tx_output.v``, which hold only instances and assignments, have no
figure of their own. A point is counted once over every instance, build
and bench, and it is hit when any run executed it.

``dv/coverage/exclusions.txt`` lists every exclusion, one a line, with
its location, text that must appear on its first line and the reason. A
location is a line or a range of lines, and it can name one kind of
point on the line (``else``, for example), otherwise every point there is
excluded. The report fails when the text is no longer there, when an
exclusion names no point or when an excluded point is hit. Files and folders are
never excluded as a whole. The same file lists the cover points that no
test reaches, each with its reason, and these are known issues.

Cover points
~~~~~~~~~~~~

``rtl/check/hdfe_cover_check.sv`` binds most of the cover points below
to the commit engine, the overpower detector, the CFR stage, the solver,
the iteration controller of each antenna and the top. Cover properties are
reported as module and property name, covergroup bins as covergroup,
coverpoint or cross, and bin. Hits are counted from the coverage data,
because ``get_coverage()`` returns 0 in Verilator. The cover points of the
bank claim, the shared LUT builder and the idle capture taps are placed in
the checkers of those units (``hdfe_adapt_check.sv``,
``hdfe_builder_ready_check.sv`` and ``hdfe_obs_check.sv``), so they are
reached by the unit benches that read these files as well as by the
top-level tests.

.. list-table::
   :header-rows: 1

   * - cover point
     - event
   * - ``commit_landing_cg.kind.<mode>_x_<kind>``
     - a software commit, settings only (``settings``) or with a LUT bank
       flip (``bank_flip``), lands on its tag (``tag``), on a symbol start
       (``symbol``) or on the next accepted sample (``sample``)
   * - ``hdfe_cover_commit.engine_flip_lands``, ``engine_flip_refused``
     - an engine flip lands on the next accepted sample, or is refused
   * - ``hdfe_cover_commit.tag_in_past``
     - a tag request that is already past or inside the tag lead is
       rejected
   * - ``hdfe_cover_commit.time_jump_forward``, ``time_hold``,
       ``time_jump_backward``
     - a time-count jump forward, a time count that holds, and a jump
       backward each reject an armed tag
   * - ``hdfe_cover_commit.tag_due_behind_forced_token``
     - a tag comes due while the forced token of a path reset is in
       flight and is rejected
   * - ``discard_cg.reason.<reason>``
     - a capture is discarded for each reason (``epoch``, ``mute``,
       ``stall``, ``obs_gap``, ``uplink``, ``reset``, ``label``)
   * - ``solver_refusal_cg.reason.<reason>``
     - the solver refuses for each reason (``few``, ``empty``,
       ``singular``, ``nonfinite``)
   * - ``halt_cg.reason.<reason>``
     - adaptation halts for each reason that the ports can reach
       (``rollbacks``, ``refusals``, ``saturation``, ``ceiling``). Reason
       5 has no bin, because only engine flips move the bank while the
       engine owns it
   * - ``hdfe_cover_iter.rollback``
     - an evaluation rolls back
   * - ``hdfe_cover_iter.rollback_refused``, ``rollback_retried_lands``
     - the undo flip of a rollback is refused, and the retried undo flip
       lands
   * - ``hdfe_cover_ovp.commit_on_shutdown_sample``
     - an overpower shutdown fires on the pair that carries a commit
       token
   * - ``hdfe_cover_top.bank_swap_during_capture``
     - the observed antenna's LUT bank flips while its capture runs
   * - ``hdfe_cover_cfr.peak_cluster_wider_than_generators``
     - a peak is found while all eight generators of a stage are busy
   * - ``hdfe_cover_top.muted_antenna_observed``,
       ``muted_antenna_skipped``
     - a capture runs while its antenna is muted, and a capture starts on
       another antenna while an enabled antenna is muted
   * - ``hdfe_cover_top.<reset>_reset_then_<bus>``
     - the hardware reset (``hardware``), a path soft reset (``path``) or
       the engine soft reset (``engine``) is asserted alone while a stream
       it stops is valid, and an APB access starts (``apb``) or an AXI
       address or write channel is valid (``axi``) in the first cycle
       after it ends
   * - ``hdfe_cover_claim.build_beside_waiting_flip``
     - the builder starts for one antenna while another antenna holds its
       claim with a builder flip that has neither landed nor been refused
   * - ``hdfe_builder_ready_check.start_after_flip_request``
     - the builder starts in the cycle after its flip request
   * - ``hdfe_adapt_ant_check.claim_ends_at_actuator``,
       ``claim_ends_by_refusal``, ``claim_ends_by_disable``,
       ``claim_ends_by_path_reset``
     - a claim whose flip was requested ends when the actuator shows the
       written bank, when the commit engine refuses the flip, when the
       flip is dropped because the engine no longer owns the antenna, and
       when the antenna's path soft reset is asserted
   * - ``hdfe_adapt_ant_check.claim_ends_with_build``,
       ``claim_ends_by_engine_reset``
     - a claim without a flip request ends with a stale or saturated build
       or an abort, and with the engine soft reset
   * - ``hdfe_adapt_ant_check.claim_kept_through_engine_reset``
     - the engine soft reset is asserted while a claim whose flip was
       requested is held, and the claim is kept
   * - ``hdfe_obs_sched_check.armed_idle_tap_given_up``,
       ``settling_idle_tap_given_up``
     - the schedule gives up an armed or a settling antenna only because
       its tap idle count has reached ``HDFE_OBS_TAP_IDLE``
   * - ``hdfe_obs_sched_check.idle_tap_skipped``
     - a capture starts while an enabled antenna that is neither quiet nor
       in reset is left out because its tap is idle
   * - ``hdfe_obs_sched_check.idle_tap_beat_resumes``
     - a tap beat arrives on such an antenna, which is eligible again
       from the next cycle
   * - ``hdfe_obs_sched_check.armed_tap_beat_at_last_count``
     - the armed antenna's tap beats with its idle count one below the
       limit, so the antenna stays armed

The five corner cases of the requirements are
``commit_on_shutdown_sample``, ``bank_swap_during_capture``,
``peak_cluster_wider_than_generators``, ``muted_antenna_observed`` and
``tag_in_past``.

.. list-table:: Coverage, measured by ``make coverage``
   :header-rows: 1

   * - figure
     - target
     - measured
   * - lines of the shipped RTL
     - 90%
     - 99.8% (1,448 of 1,451 points)
   * - branches of the shipped RTL
     - 90%
     - 99.8% (1,580 of 1,583 points)
   * - cover points hit
     - every one
     - 61 of 61
   * - exclusions
     -
     - 24

These figures come from the ``.ci/run`` of commit 8fe8973 on a clean
clone, with every unit and top-level test of both builds (1,019 tests on
16 benches), among them the directed unit tests of the alignment's delay
and step clamps, the solver's non-finite, subnormal and tiny inputs, the
accumulator's block-exponent limits and the CFR excess limits. The unit
benches and the top-level tests of ``LINE_TESTS`` count lines and
branches. Three lines and three branches stay unhit: two
lines and a branch of ``hdfe_align_solve.v``, a case item (one line) of
``hdfe_solver_prep.v``, a branch of ``hdfe_ne_accum.v`` and a branch of
``hdfe_tx_ingress.v``. Three ranges of Humenne-DFE alignment cannot be
reached with its own arithmetic (the clamp of the first fractional lag,
an inverse-gain shift above 32 and a zero W at a gain solve after a
correlation peak), and the other points were not traced to a range of
the specification.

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

The copies compile through one ccache folder, ``build/mutants/ccache``.
Without coverage the benches name their sources relative to the root, so
a copy generates the same C++ text as any other, and only the files whose
text the fault changed are compiled again. The cache key holds the
compiler, its flags and the text of every file read, and a failed compile
is never stored, so the cache cannot pass a stale build. The first mutant
of each unit test runs before the others of that test to fill the cache,
and ``make mutants`` prints the hits and misses of the run.
``HDFE_MUTANTS`` runs a list of rows (``HDFE_MUTANTS=M07,M24``) and
``HDFE_MUTANT_JOBS`` sets the number of jobs.

.. list-table:: Mutant results, measured by ``make mutants`` and ``make equiv``
   :header-rows: 1

   * - result
     - mutants
   * - killed by a check
     - M01, M03 to M10, M12, M13, M15, M17 to M20, M23 to M32, M34 to
       M42, M44, M45
   * - survived, proved equivalent
     - M02, M11, M22, M33, M43, M46
   * - waived
     - M21 (the fault makes a constant loop endless, so the simulator runs
       out of memory at time zero and Yosys rejects the loop), M16 (a
       second driver on a driven net, which no simulation can see)
   * - surviving, listed as known issues
     - none
   * - removed because its line is gone
     - M14 (the LUT port's ready line gained the builder requester)

M07 fails at cycle 18 on the ingress sideband compare, and M24 ends in
the output bench's cycle watchdog after 801,001 cycles with no pair
taken, so neither depends on a wall-clock limit. M16 drives a second
value onto the leaf of LUT 0 in lane 1. In Verilator the original driver
wins, so no simulation sees the fault, and it is waived because ``make
lint`` and ``make elab`` reject the mutated copy on every commit. M41
sets the alignment window's next-word flag on a reset or abort. Inside
``hdfe_align`` every use of a window starts with a load, so no test of
the unit sees it, and ``test_unit_align_window.py`` kills it at the
window's own ports (ready without a load after a reset). That test is the
unit test of ``hdfe_align_window.v`` in the mutant run and also kills
M35, M36, M40 and M44.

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
the same power-up state.

Rows M02 and M33 differ in registers that do not reach the outputs while
an invariant holds, written as assertions in ``<id>.vh``. For them every
register of both copies is turned into a current-state input and a
next-state output, and the miter holds the registers. A register that
the file does not name free is one register for both copies, and its two
next states are asserted equal in every cycle, so the unchanged logic of
the copies merges. A free register is one register in each copy, and
both start from one power-up value. The invariant and equal outputs are
asserted from the cycle after the reset cycle, and SymbiYosys proves the
miter by k-induction at depth 2.

Row M22 uses the same miter with a ``M22.vh`` that holds no assertion, so
every register of the schedule is shared and only the pick is compared,
and it is proved with abc pdr. With a register in each copy, the tap idle
counts made the proof of the large build run past the time limit.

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
builds, with every antenna adapting round robin: five updates per antenna
on the 256-QAM signal after a 50 MHz channel filter, at the reset values
of every engine register, coefficient map and delay. Antennas 0 to 3 have
PA models of their own, which differ in memory and gain. After each
landing the next 131,072 DAC beats of the antenna go through the NumPy
twin of its PA, and ACLR is measured as above. ``ADAPT_LAT_MAX`` is read
after the run. ``test_loop_targets.py`` runs the same loop in ``make
test`` on one antenna a build (large antenna 0, small antenna 1), checks
the ACLR and latency targets, checks each solve against
``numpy.linalg.lstsq`` of the captured basis, compares the LUT contents
that the builder writes with the model's bit for bit, and fails on a
refusal or rollback. The figures below were measured by ``make
aclr-loop`` on this release's RTL (commit 9ba2614), in 929 s at 3.1 GB
peak beside two layouts.

.. list-table:: Closed loop, measured by ``make aclr-loop``
   :header-rows: 1

   * - run
     - uncorrected
     - after five updates
     - ``ADAPT_LAT_MAX``
   * - large build, antenna 0
     - -32.40 dBc
     - -58.51 dBc
     - 301,491
   * - large build, antenna 1 (second PA)
     - -33.57 dBc
     - -60.41 dBc
     - 301,491
   * - large build, antenna 2 (third PA)
     - -32.89 dBc
     - -60.24 dBc
     - 301,491
   * - large build, antenna 3 (fourth PA)
     - -32.76 dBc
     - -57.35 dBc
     - 301,491
   * - small build, antenna 0
     - -32.35 dBc
     - -57.82 dBc
     - 227,640
   * - small build, antenna 1 (second PA)
     - -33.52 dBc
     - -59.38 dBc
     - 227,640

Gate-level test
---------------

``dv/gate/hdfe_gate_tb.v`` runs the top at one antenna, 8 LUTs, 24
coefficients and 4 lanes in Icarus Verilog, where every register
without reset starts unknown. The memory macro models start at zero. The testbench reads the identification registers, writes and
reads back pulse bank 1 of both CFR stages and then streams 3,000 samples
at the reset settings, so both CFR stages are disabled. Every control
output must be known from the last reset cycle on. ``make gate-rtl`` runs
the testbench twice on the RTL, and ``make gate`` then runs it on the
netlist of ``make gate-synth`` and compares the traces.

The first RTL run writes the trace of every output that the netlist runs
are compared with. In this run the DAC data is unknown from cycle 1,073
on while ``m_axis_dac_tvalid`` is high. This is simulator pessimism in
``hdfe_cfr_gen``, not a read of unwritten state. The excess registers
(``excess_i_reg`` and ``excess_q_reg``) have no reset and are loaded only
when the generator takes a peak. An idle generator loads zero into its tap
registers on every advance, so its four products are zero in hardware
whatever the excess registers hold. A Verilog multiplication with one
unknown operand bit gives an unknown result even when the other operand
is zero. The products, the correction sum of the stage and, from its first
live sample at cycle 1,019, the output register of the first CFR stage
are therefore unknown in simulation. In hardware the correction sum is
zero five advances after a path reset, long before the first live sample
of the stage.

The second RTL run is compiled with ``HDFE_GATE_XCHECK``. It gives the
excess registers of every generator of both stages a fixed pseudo-random
value at time zero and fails on any unknown bit of an antenna's DAC data
while its ``tvalid`` is high. Its trace must also match the first run
wherever the first run is known, which ``dv/gate/trace_compare.py``
checks. An unknown from any other cause, such as a register without reset
or an unwritten memory word reaching a valid sample, therefore fails
``make gate-rtl``. Because the macro models start at zero, a read of an
unwritten macro word is seen only when it changes a known value.

.. list-table:: RTL runs of the gate-level testbench
   :header-rows: 1

   * - run
     - result
   * - first run
     - passes, DAC data unknown on 2,755 of the 3,000 valid beats
   * - second run
     - passes, every valid DAC sample known, 47,200 trace digits known
       that the first run leaves unknown
   * - second run without the known excess registers
     - fails on the same 2,755 beats
   * - second run, output register of the CFR stage without reset (copy
       of the RTL)
     - fails on 24 beats from cycle 881
   * - second run, macro models starting unknown
     - passes

The netlist of ``make gate-synth`` holds 1,456,993 cells, 61 of them
macros, when every module instance is counted. Icarus ran out of its 8 GiB
limit compiling the netlist of the release before with an instance of the
vendor model for every cell, because it spends several kilobytes on each
instance, its port nets and the gates of its model.
``dv/gate/inline_cells.py`` therefore writes a simulation copy in which
every combinational cell becomes one continuous assignment per output. The
flip-flops and the macros stay instances of their models. The script reads
the gate primitives of each vendor model, computes the output for every
input combination of 0, 1 and X, and writes the expression with the fewest
operators that gives the same output on all of them. The vendor models are
sums of products, and Icarus builds one gate for each operator, so an XOR
cell costs five gates as written and one as ``^``. ``make gate`` then
simulates every inlined cell type next to its vendor model on all input
combinations and fails on any difference, and the script fails on a cell
that is neither built from gate primitives, a flip-flop or latch of the
library nor a memory macro.

.. list-table:: Peak memory of Icarus on the CFR stage synthesized by the same script (99,277 cells)
   :header-rows: 1

   * - netlist
     - compile
     - vvp without stimulus
   * - vendor model instances
     - 881 MiB
     - 373 MiB
   * - sums of products inline
     - 545 MiB
     - 196 MiB
   * - fewest operators inline
     - 401 MiB
     - 147 MiB

.. list-table:: Netlist runs of the gate-level testbench
   :header-rows: 1

   * - run
     - result
   * - cell check of ``make gate``
     - passes, the 9 combinational cell types of the netlist equal their
       vendor models on all 81 input combinations
   * - ``make gate``, inlined copy of the whole netlist
     - passes, compiled in 111 s at 6.5 GB and ran in 562 s at 2.2 GB,
       every control output known from the last reset cycle on, trace
       equal to the first RTL run on 4,010 cycles, 47,200 digits known
       that the RTL leaves unknown

``make gate-engine-rtl`` runs the same testbench on the original netlist
with the adaptation engine put back as RTL (``dv/gate/rtl_island.py``) and
compares its trace with the first RTL run, so the other cells are
simulated with the vendor models themselves. It passed on the commit
before the register file's last change, where 569,288 cells of that
commit's netlist were simulated this way. ``make gate-units`` takes the
synthesized netlists of the layouts in ``GATE_UNIT_LAYOUTS`` out of reset
from X and fails when an output stays unknown, except the payloads without
reset that the Makefile lists, each qualified by a valid or start output.
``dv/gate/unit_reset_tb.py`` writes the testbench of each unit, which
holds every input at zero and every ``*rst_n`` port low for 16 cycles and
checks the outputs in the 32 cycles after the reset.
