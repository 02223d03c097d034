Known issues
============

This version of Humenne-DFE has every feature of the requirements. Every
open point of its design, verification and sign-off is listed below with
its reason. The synthesis, layout, gate-level and CI figures behind these
points are given in Sign-off.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - issue
     - reason
   * - Matrix window reads sustain one beat every two cycles.
     - The matrix memory's read port is shared with the engine.
   * - The write mask of the 1R1W macro is tied high.
     - The PDK states neither its polarity nor the read-during-write
       behaviour, and the platform's Verilog model of the macro has no mask
       port. Every write of the design is a whole word.
   * - The LUT bus port serves one request at a time, about 8 cycles a
       16-byte write.
     - Loading is not throughput-critical.
   * - The slot counter aligns once after ``rst_n``, at the first slot
       strobe at or after ``TDD_T0``, so software must write ``TDD_T0``
       before the timing unit's first strobe, and a later change of
       ``TDD_T0`` or ``TDD_CTRL`` on air does not realign the pattern until
       the next ``rst_n``.
     - ``TDD_T0`` resets to zero and the alignment is cleared only by
       ``rst_n`` (Humenne-DFE observation path, Slot counter).
       A realignment on a
       register write is not specified.
   * - ``ADAPT_MARGIN`` resets to 4.0, a wide margin for rollback.
     - In the four-antenna closed loop of ``make aclr-loop`` a good update
       raised the error power by a factor of 1.54, so 1.25 rolls back good
       work and 2.0 leaves 1.1 dB of headroom. An update that raises the
       error power by up to 6 dB is kept at the reset value.
   * - The solver rounds every Gram and cross entry to FP32 as it reads it,
       so an on-chip solve without loading (``ADAPT_DELTA`` 0) does not
       gain from the block words.
     - On 16 requantized copies of the first closed-loop capture the
       unloaded FP32 solve loses 0.16 to 28.0 dB (large) and 0.03 to
       1.96 dB (small) against float64. With ``ADAPT_DELTA`` at 1e-6 or
       1e-5 it stays within 0.02 dB of the loaded float64 fit. The block
       words serve the software solve of the matrix-only mode.
   * - The condition check refuses a constant-envelope tone only by a
       factor of 1.08 at its first failing pivot, and a copied function by
       a margin of 2.8.
     - In the FP32 model of the check on the block-word matrices, a tone's
       pivot 1 reaches 7.43 eps against ``ADAPT_PIVOT`` 3e-6 (8 eps) at an
       rms level of 0.1 with the second PA model, and its later pivots
       fall to 1.2 to 3.3 eps, so the tone is still refused there if
       pivot 1 passes. A scaled, rotated copy of another function reaches
       2.83 eps. Healthy captures keep margins of 2.7 (K = 40) and 4.4
       (K = 24) (Humenne-DFE solver, Condition check,
       ``test_unit_solver.py::test_solver_check_margins``).
   * - Halt reason 5 (rollback to a bank that is no longer a valid target)
       cannot be reached from the ports.
     - Only engine flips change the bank while the engine owns it, and
       disabling adaptation returns the iteration to idle.
       ``test_loop_halts.py::test_bank_changed_while_disabled`` checks the
       specified outcome instead, and its line is excluded from coverage
       with this reason.
   * - A path reset's clearing of the tap idle count cannot be seen at the
       ports.
     - The path leaves reset muted, and the tap beats that follow clear the
       count anyway. ``test_unit_obs.py::test_obs_tap_idle`` checks it in
       the unit bench.
   * - ``hdfe_align.v`` (621 lines of logic) and ``hdfe_apb_regs.v`` (607)
       are past the split point of about 600 lines, counted as lines that
       are neither blank nor comment.
     - The equivalence proof of mutant M33 (``dv/formal/equiv/M33.vh``)
       names the peak registers of ``hdfe_align.v`` by their hierarchy, so
       the file was left whole. ``hdfe_apb_regs.v`` grew from 581 lines
       with the setup-phase clears and engine register select of this
       release and has not been split.
   * - An accumulation takes 212,834 cycles in the large build against
       about 210,000 in the requirements.
     - 13 passes of 16,256 samples need 211,328 cycles before fill and
       hand-over.
   * - ``ADAPT_MARGIN``, ``ADAPT_CEIL`` and ``ADAPT_LIMITS`` bits 7:0
       written in the exact cycle a run starts are checked only in the
       controller's unit bench (``test_unit_adapt.py::test_adapt_settings``),
       which changes them in the cycle after the run starts.
     - ``test_meet_ports.py::test_run_start_meets_writes`` places writes on
       the start cycle from a probe run of a single-shot capture, which
       starts only a matrix-only run while software owns the banks. It
       checks ``ENG_CTRL`` in the start cycle and the cycle before, but the
       other three settings act only in runs that evaluate an update.
       ``test_loop_settings.py`` writes all four early in the alignment of
       a run, in the last cycle of the alignment or the accumulation, and
       while a rollback waits to land, in both builds.
   * - An engine soft reset is placed at the top level only on the end of
       an accumulation, of a refused solve and of an evaluation
       (``test_probe_abort.py``). The ends of an alignment, of an accepted
       solve and of a build meet the reset only in the controller's unit
       bench (``test_unit_adapt.py::test_adapt_reset_on_phase_end``), with
       the engine reset and the done inputs driven directly.
     - The end of a solve or of an evaluation is not visible to the cycle
       at the ports. The top-level test takes it as the cycle before
       ``ENG_STATUS`` first reads the next phase or idle and places the
       reset on that cycle and on both sides of it. The bench also lets a
       build end through the reset, which the LUT builder never gives, so
       that the controller is seen to take nothing from it either.
   * - No cycle is specified for ``ENG_STATUS`` bit 1. At the top level it
       reads one from d + 2, d being the cycle in which the accumulation
       writes its last entry, one cycle after the phase field reads the
       solve, and it reads zero from the second cycle of the next
       accumulation.
     - Seen in the reads of ``test_probe_abort.py``. The bit still stands
       for an engine soft reset whose first cycle is d + 1, as the meeting
       rule requires. Software that polls the phase field can see the
       solve one cycle before the bit.
   * - The meeting rows on aborts by a path soft reset or an ownership
       change and phase ends, and on shadow, tag and ``OVP_STATUS`` writes
       during an engine flip, are read from the RTL and have no test of
       their own.
     - They were added to Humenne-DFE interface specification (Where
       requests meet) after the suite of this version was run.
   * - The top-level refusal of a waiting flip by a software commit on the
       same sample (``test_loop_dr.py::test_dr3_claim_through_flip``) does
       not read the claim bit (``ADAPT_STAT`` bit 5), and its checks do not
       tell this refusal apart from one because the epoch or live bank
       moved.
     - The test checks the flip-refused bit, the bank, ``EPOCH`` and
       ``ADAPT_STALE`` only. The claim bit is read at the top in
       ``test_loop_idle_ant.py`` (claim ended by a landing, a disable and a
       path reset), and ``test_loop_engine_reset.py`` checks the claim's
       end by an engine reset, in both builds. The controller's unit bench
       checks the claim through refusals with real commit engines.
   * - An idle-antenna run has room for one round of captures more than its
       actions need in round robin, so a build of the held antenna that
       fails twice (a refused solve or a rollback) ends the run with an
       action not taken, and a rollback of another antenna while the flip
       waits fails the wait checks.
     - The loop at reset values has neither refusals nor rollbacks
       (``test_loop_targets.py``), and a capture step simulates about
       330,000 cycles. Each run refuses every solve of its first step after
       the hold, so its captures are taken again on the next antennas and
       the later steps shift.
   * - The DR-1 tests keep the bus busy through a token's flight but do not
       write in every single cycle.
     - The window refuses LUT beats at about 16 beats in 38 cycles. The
       formal proofs of ``make formal`` cover every cycle for one antenna.
   * - The write bursts of ``test_probe_spec2.py::test_wlast_not_checked``
       whose ``wlast`` is out of step with ``awlen`` run with every
       assertion of the simulation off, those of the design's checkers
       included.
     - AXI4 forbids such a burst, so the bound bus checker stops the run on
       it. Verilator 5.052 ignores the scope argument of ``$assertoff``
       (a scoped call also silenced an assertion outside its scope in a
       trial), so the bus checker cannot be switched off alone. The test's
       own checks of the responses and the data stay on.
   * - The setup phases without an access phase of
       ``test_probe_bus.py`` run with every assertion of the simulation off
       for three cycles.
     - The bound APB checker stops a run on such a setup phase, and
       ``$assertoff`` cannot be scoped to it (see the row above). The
       test's own checks of every later access stay on.
   * - ``test_probe_bus.py`` keeps the datapath idle, so no commit or flip
       lands and no token is in flight. The active LUT bank and the pulse
       bank that each stage selects stay at their reset values, and the
       random tags are not aimed at the lead of 4 cycles.
     - The model of the test follows only states that no sample changes.
       Landings, tokens in flight and the tag lead are checked by the
       directed tests (``test_ctrl_commit.py``, ``test_ctrl_axi.py``,
       ``test_meet_ports.py``).
   * - The formal proof of the LUT port assumes that a flip takes at least
       15 cycles from its landing to the actuator, and every proof assumes
       that the time count never wraps.
     - The path from the commit engine to the actuator is hundreds of
       cycles long, and a 64-bit count of 368.64 MHz cycles wraps after
       about 1,600 years.
   * - No test brings ``STALL_COUNT``, ``GAP_COUNT``, ``CFR1_MISS``,
       ``CFR2_MISS``, ``CLIP_COUNT`` or ``DPD_SAT`` to its saturation at
       2\ :sup:`32` - 1, at the top or in a unit bench.
     - These counters step at most twice a cycle, so saturation needs at
       least 2\ :sup:`31` cycles (5.8 s of traffic). The small build
       simulates about 55 us a second with one stream running, so this
       would take more than a day, and no bench can preload a counter. A
       CCDF count cannot pass 2\ :sup:`32` - 1, because ``METER_LEN`` is
       32 bits.
   * - The stand-in LUT ports of the builder's unit bench refuse a write
       only when they take it, never at the second check in the next cycle
       as the LUT port does, so they give no 3-cycle refusal.
     - The second check runs only where the real LUT port is used
       (``test_unit_builder.py::test_builder_real_port_release`` and the
       top-level tests). The stand-in stale tests' check of ``refused`` 0
       holds partly because of this gap.
   * - The solver bench does not feed infinite or NaN Gram and cross
       entries.
     - The block words cannot hold them. Words whose rounding to FP32
       overflows take their place and refuse with reason 4, and the energy
       entry, still FP32, keeps its NaN and infinity cases.
   * - Three lines and three branches stay unhit in the last whole
       ``.ci/run``: two lines and a branch of ``hdfe_align_solve.v``, a case
       item of ``hdfe_solver_prep.v``, a branch of ``hdfe_ne_accum.v`` and a
       branch of ``hdfe_tx_ingress.v``.
     - Three ranges of Humenne-DFE alignment cannot be reached with its own
       arithmetic: the clamp of the first fractional lag (its quotient
       never exceeds 32,768 in magnitude), an inverse-gain shift above 32
       (at most 29 with 16-bit samples) and a zero W at a gain solve after
       a nonzero correlation peak. The other points were not traced to a
       range of the specification. None is excluded, so they count against
       the coverage figure.
   * - Four of the six surviving mutants (M02, M22, M33 and M46) are
       proved equivalent by SymbiYosys on a miter of the original and the
       mutated unit, not by eqy or mcy as the requirements name.
     - Their changes reach registers, so eqy's partitions do not match
       and its SAT check on each partition cannot close them. The miter
       proofs are unbounded (k-induction or abc pdr) and run in
       ``make equiv`` like the two eqy proofs (Verification, Equivalence
       of surviving mutants).
   * - Only 16 mutant rows were drawn for the engine and protection units.
     - Their 8,700 lines would warrant about 32 at the density of the first
       table. The draw was held at 16 to keep the mutant run inside the CI
       time.
   * - Only three top-level tests run with line and branch counters, so a
       line or branch that only a new or changed top-level test reaches is
       not counted until ``LINE_TESTS`` in ``dv/tests/conftest.py`` is taken
       again, and a point that only one of the three reaches is lost
       quietly if that test changes, because ``make coverage`` enforces 90%
       and not the set of points.
     - The counters double a top-level simulation, and the closed-loop
       tests hit no point of their own. The list is taken with pytest's
       ``--hdfe-lines all`` and ``dv/coverage/report.py --by-test``
       (Verification, Coverage). It was not taken again after
       the top-level probe tests of this release were added, and they run
       without counters.
   * - The order in which ``make test`` hands out tests comes from a fixed
       table of durations in ``dv/tests/conftest.py``, measured once.
     - As tests change, the order gets worse but never wrong.
   * - ``.ci/run`` misses the requirements' aim of half an hour. On two
       cores it takes about an hour and a half.
     - On clean clones with an empty HOME on this 8-core machine, a run on
       two cores (commit 78613b8, beside a layout and test runs on the
       other cores) took 88 min 12 s and 2.47 hours of CPU time, of which
       the test stage took 77 min. Runs on four cores, the number
       ``.ci/run`` keeps to, took 45 min 20 s and 2.67 hours (commit
       8fe8973), 59 min 18 s and 3.03 hours on the version before and
       61 min 58 s and 3.36 hours on this version (commit 578606b, beside
       two to four layouts), over the 3 hours of CPU time that CI is held
       to (Sign-off, Continuous integration). The closed-loop tests of both
       builds simulate hundreds of thousands of cycles each and set the
       wall time.
   * - Part of six units is in no layout, which misses the requirement
       that ``make pnr`` take each block whole, at reduced sizes or unit
       by unit: the own logic of ``hdfe_cfr_stage``, ``hdfe_solver`` with
       ``hdfe_solver_dp`` and ``hdfe_solver_mem``, ``hdfe_dpd_actuator``,
       ``hdfe_ne_accum`` with ``hdfe_ne_basis`` and the lane chain of
       ``hdfe_ne_grid``, ``hdfe_align`` with ``hdfe_align_fit``, and
       ``hdfe_obs_capture`` (Sign-off, Layout). Its timing comes from
       ``make synth`` alone, before placement.
     - These units have no size parameter that keeps every sub-module and
       brings the unit under about 40,000 cells, and the parts left out
       are larger than that or exist only around their sub-modules
       (``hdfe_solver_dp`` has 58,379 cells and ``hdfe_align_fit`` 63,035
       in synthesis). The alignment's Farrow filter (35,248 cells) took
       10.2 GB to lay out, and a layout of 60,000 cells needs about 18 GB,
       which does not fit beside the other layouts in this machine's
       23 GB.
   * - ``make pnr`` fails on two of its 46 layouts, the two below.
     - Every other layout is routed clean at both corners (Sign-off,
       Layout).
   * - ``hdfe_solver_factor`` fails setup at the WC corner by 469.7 ps
       in its layout, on the combinational path from its ``thresh`` input
       to its ``refuse`` output.
     - The one SDC gives every port of a module laid out alone 40% of the
       period as input and output delay, so a path from port to port keeps
       20% of the period, where inside ``hdfe_solver`` the same path meets
       2,712 ps in ``make synth``. A budget of its own for these ports would
       change the SDC of every layout and was not tried. No RTL change was
       made for it.
   * - ``hdfe_solver_prep`` fails setup at the WC corner by 2.4 ps in its
       layout (2.1 ps with the default repair margin), on the path from
       ``word_reg`` to its ``load_data`` output.
     - The output has the SDC's 40% of the period as output delay, so the
       path from the register keeps 60%. With its setup repair run to a
       30 ps margin (``syn/config.mk``) the second layout came out no
       better, and no change of the RTL was tried.
   * - The slew check lists no violation at the macros' clock pins, whose
       Liberty tables end at 227 ps. Those pins reached 596 ps in the
       capture buffer's old placement and reach 295 ps at the right-hand
       column of the new one, both after global route, and were not read
       after the detailed route.
     - OpenSTA reports no slew limit at these pins, and
       ``syn/pnr_report.py`` does not check the macro clock slew on its
       own.
   * - The unit SDC counts input delays from the ideal clock edge while each
       layout's registers capture on the propagated clock, so the setup
       checks of input paths are optimistic by the capturing register's
       clock insertion delay (240 to 440 ps in the capture buffer's
       layout).
     - The capture buffer's minimum input delay includes 200 ps for the
       launching register's insertion delay, because its hold repair ran
       out of buffers without it, and the other units keep the plain 5%.
       The flow makes every clock propagated, so a virtual I/O clock is not
       used.
   * - Synthesis of the alignment unit took 26 minutes and the accumulator
       23 minutes in the last whole ``make synth``, against limits of 60
       minutes, and up to 60 minutes on a more loaded machine in an earlier
       run. The actuator's lanes are about 1.4 times larger than with the
       default mapping.
     - ABC does not finish these units flattened, so they are kept
       hierarchical, and the actuator, also kept hierarchical, is mapped
       with ABC's area script.
   * - Before placement 888 pins of the accumulator (13 in each of its 68
       lanes) exceed the 320 ps slew limit at 878.7 ps.
     - They are driven by the per-lane control registers, and the netlist
       is not buffered before placement. Setup slack is 1,186.0 ps with no
       endpoint within 10% of the period.
   * - The full-size design is not synthesized or timed as one netlist.
       ``make synth`` times each unit alone, the glue modules are not
       synthesized on their own, and ``make sta-top`` times the paths
       between units only at the smallest parameter set, before placement,
       for setup and without the paths from the reset sources. In that
       netlist 13 wires from ``s_apb_paddr`` into ``hdfe_apb_regs`` lie on
       paths of down to -285.3 ps.
     - The whole large-build top does not finish synthesis on this machine.
       The negative paths lie inside one unit, whose own ``make synth`` run
       gives them 118.1 ps, and the difference is put down to the
       unoptimized gates of the small netlist. Paths between units at the
       large build, where they select among more antennas or drive more
       lanes, have not been timed (Sign-off, Timing between
       units). Found by reading the sign-off document, no run was made.
   * - The gate-level test of the top is a single test at the smallest
       parameter set, the adaptation engine stays idle in it, and the whole
       netlist is simulated only as a copy with its combinational cells
       written as assignments.
     - Icarus needed about 11 GB to compile the netlist with a vendor model
       instance for every cell (on the release before) and stopped at the
       8 GiB limit, because the cost lies in each cell instance and net.
       ``make gate`` therefore compiles a copy in which every combinational
       cell is the shortest expression that matches its vendor model on
       every input of 0, 1 and X (6.5 GB for the 1,456,993 cells), and the
       same target checks each expression against the vendor model. The
       engine's cells are simulated out of reset and idle, not while the
       engine learns. ``make gate-engine-rtl`` covers the other cells with
       the vendor models themselves, on the commit before the register
       file's last change. The RTL run leaves DAC data unknown from cycle
       1,073, because an idle CFR generator multiplies its unreset excess
       register by a zero tap, and the second run of ``make gate-rtl`` with
       those registers known finds every valid DAC sample known.
   * - No make target checks that the RTL is formatted with Verible, and
       ``verible-verilog-format --verify`` with its default options reports
       3 of the 81 files of ``rtl/`` (``hdfe_adapt_ctrl_ant.v``,
       ``hdfe_top.v`` and ``hdfe_tx_path.v``) as not formatted.
     - The project records no Verible options. The check was run on each
       file with the installed formatter's defaults, and the differences
       were not read.
