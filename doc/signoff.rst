Sign-off
========

The block is built for one clock of 2,712 ps (368.64 MHz) on the ASAP7
PDK. Synthesis and layout use the OpenROAD flow from one
``syn/config.mk`` and ``syn/hdfe.sdc``, timing uses OpenSTA, and the
gate-level test runs in Icarus Verilog. The targets of the requirements
and the results of the functional and measurement runs are listed in
``README.md``. Each table below names the make target that measured it,
and the text says on which release's RTL it was run and what was not
run.

Synthesis
---------

The whole large-build top did not finish synthesis on this machine, so
``make synth`` synthesizes each unit on its own at full size (large-build
parameters, per-antenna units once) from one ``syn/config.mk`` and
``syn/hdfe.sdc`` with the OpenROAD flow's synthesis for ASAP7, and times
each netlist with OpenSTA at the slow corner against 2,712 ps, data pins
only, before placement. Bus ports get 40% of the period as maximum input
and output delay, and stream, reset and timing ports 20%. The engine
register read path runs in one cycle from the APB address through the
read selects of ``hdfe_adapt_regs`` and ``hdfe_apb_regs``, so the SDC
splits that cycle between them. The read data leaves ``hdfe_adapt_regs``
with 20% of the period as output delay and reaches ``hdfe_apb_regs`` at
80%. The minimum input delay is 5% of the period and the minimum output
delay zero, with the reasons in the SDC. ``make synth`` exits with an
error while any unit does not finish, misses a report or one of its
lines, is timed at another period than 2,712 ps, has negative setup
slack or builds a writable memory of more than 4,096 bits from flops.

The table comes from one whole ``make synth`` run of all 17 units on
commit 78613b8, two at a time (``SYN_JOBS=2``), which took 41 min 45 s
wall at 3.3 GB peak beside a layout, a ``.ci/run`` on two cores and test
runs on the same machine, and exited without error. Since that commit
the RTL of ``hdfe_adapt_ctrl`` changed (the abort gating of its status
strobes and bank claim), and ``make synth`` of ``hdfe_adapt_ctrl`` alone
on commit 4a395df gave its row. The gating of the path's advance in the
first cycle of a path reset then changed ``hdfe_cfr_stage`` (with
``hdfe_cfr_detect``), ``hdfe_tx_output`` (its meter), ``hdfe_tx_ingress``
and ``hdfe_dpd_actuator``, and one ``make synth`` run of these four units
on commit 578606b, two at a time beside layouts, took 15 minutes, passed
the report's checks and gave their rows. The output stage's worst path
moved from 56.2 to 27.5 ps although its changed logic lies in the meter,
not on that path through the trim. The capture buffer's minimum input delay
in ``syn/hdfe.sdc`` also changed after the run. It is a hold constraint
of ports that only the capture buffer's own layout has, so it does not
enter these setup figures, and ``hdfe_obs_capture`` was not run again.
The LUT builder's worst path is the one from ``epoch`` through the tag
compare to ``built``, which the builder gates in the cycle of its flip
request. Every unit meets 2,712 ps. Paths from the ``rst_n`` port are not
timed before placement, and no other register is excluded. The glue
modules (``hdfe_tx_path``, ``hdfe_adapt_engine`` with its
register block and matrix memory, and ``hdfe_top``) are not synthesized
on their own.

.. list-table:: Synthesis by ``make synth``, slow corner, 2,712 ps
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - worst setup slack (ps)
   * - hdfe_ne_accum (kept hierarchy, 68 lanes mapped once)
     - 1,219,163
     - 149,380.6
     - 1,186.0
   * - hdfe_dpd_actuator (kept hierarchy, ABC area script; 25 macros)
     - 501,950
     - 65,818.3
     - 397.2
   * - hdfe_align (kept hierarchy)
     - 293,817
     - 37,300.2
     - 808.7
   * - hdfe_cfr_stage (3 macros)
     - 125,410
     - 19,480.9
     - 788.2
   * - hdfe_solver (7 macros)
     - 83,587
     - 12,919.9
     - 907.6
   * - hdfe_obs_capture (24 capture macros)
     - 61,604
     - 73,789.7
     - 200.8
   * - hdfe_tx_output
     - 54,435
     - 7,025.2
     - 27.5
   * - hdfe_dpd_basis
     - 46,215
     - 5,553.4
     - 193.0
   * - hdfe_lut_builder (3 macros)
     - 36,737
     - 5,897.8
     - 131.0
   * - hdfe_apb_regs
     - 30,233
     - 3,883.5
     - 118.1
   * - hdfe_polar_clip
     - 28,089
     - 3,466.2
     - 200.3
   * - hdfe_hb_interp
     - 14,308
     - 1,896.9
     - 1,319.5
   * - hdfe_adapt_ctrl
     - 12,409
     - 1,760.3
     - 232.7
   * - hdfe_axi_window
     - 12,376
     - 1,682.5
     - 351.1
   * - hdfe_obs_sched
     - 5,949
     - 719.4
     - 62.5
   * - hdfe_commit_engine
     - 1,531
     - 236.6
     - 224.8
   * - hdfe_tx_ingress
     - 701
     - 107.8
     - 417.8

The register file loads its commit request, its fault and meter clears
and the engine register select, address and write flag in the APB setup
phase. The SDC splits the commit request path between the commit
engine's flags (out by 25% of the period), the register file's gating
(to 50%) and the commit engine's request inputs (from 50%), the engine
register read between the register file's address flops (out by 20%),
the engine registers' select (to 80%) and the register file's response
select, and ``land_copy`` and the fault clear as given under Open points,
each with its reason in the SDC.

Timing between units
~~~~~~~~~~~~~~~~~~~~

A path that is combinational on both sides of a unit boundary is timed
by neither unit's own run, so ``make sta-top`` times the paths between
units on one netlist of the whole top. It uses the netlist of ``make
gate-synth`` (1,456,993 cells at one antenna, 8 LUTs, 24 coefficients and
4 lanes, hierarchy kept, generic gates mapped one to one onto ASAP7
cells), and it runs ``make gate-synth`` first when the netlist is missing
or older than the RTL or its synthesis script. ``syn/sta_top.tcl`` times
it with OpenSTA at the slow corner against 2,712 ps, before placement,
with ``syn/hdfe.sdc`` applied to ``hdfe_top``. As in the unit runs, the
paths from ``rst_n`` are false paths, and so are those from the top's two
soft reset registers, which no unit run holds.

The units are the modules of ``SYN_UNITS`` and the glue modules
``hdfe_top``, ``hdfe_tx_path``, ``hdfe_adapt_engine``,
``hdfe_adapt_regs``, ``hdfe_adapt_mat`` and ``hdfe_adapt_ctrl_mem``. A
cell belongs to the innermost unit instance that contains it, and the
netlist holds 23 unit instances. Every path between two units, or
between a unit and a top-level port, contains at least one wire whose
driver and load lie in different units. The slack at the load pin of
that wire is the worst slack of all paths through it, so the script
records it for every such wire, and a path between units can be no
worse than the worst of them. A unit output wired back to an input of
the same unit also counts (there are none). For the worst wire of every
pair of units the script then reports the whole path and the delay spent
in each unit. ``syn/sta_top_report.py`` prints the list and fails on
negative slack between units, on a missing or unparsed report, and when
the worst wire and the worst reported path disagree.

The netlist has no buffers, and the advance strobe of the transmit path
drives 25,242 pins from one gate. Before timing, the script therefore
gives every net with more than 16 loads at one level of the hierarchy a
tree of ``BUFx4f`` cells at that level (88,117 buffers on 15,753 nets),
much as the flow's repair does after placement. Wires have no load or
delay.

A top-level port that is wired straight to the port of the same name of
one unit has the same budget in that unit's own run, so its paths inside
that unit are signed off there. They are listed apart and do not fail
the target. A path from such a port that goes on into a second unit
crosses a wire between units and is checked with the others. The
registers of the glue modules belong to no unit run, so the report also
gives the worst path into the registers of each glue instance.

``make sta-top`` was run on commit 9ba2614, whose RTL and constraints
equal this release's. It took 199 s at 6.3 GB peak after its own run of
``make gate-synth`` (410 s at 3.5 GB), beside a layout and a ``.ci/run``.
Its report is the same as that of its run on 09ae3f0, before the reset
value of the engine's reset copy in ``hdfe_top.v`` changed, and its
paths are those of the release before. Every path between units
meets 2,712 ps. The worst of 12,302 wires between units has 323.3 ps of
slack, and 470 further wires carry no constrained path.

.. list-table:: Worst paths between units by ``make sta-top``, slow corner, 2,712 ps
   :header-rows: 1

   * - slack (ps)
     - start
     - end
     - delay in each unit (ps)
   * - 323.3
     - ``ready_q`` of the ingress
     - ``tap_word_reg`` of the TDD block of ``hdfe_obs_sched``
     - ``hdfe_tx_ingress`` 103, transmit path glue 293, ``hdfe_obs_sched`` 1,984
   * - 328.1
     - ``room_q`` of the egress
     - the same register
     - ``hdfe_tx_output`` 99, transmit path glue 292, ``hdfe_obs_sched`` 1,984
   * - 444.1
     - ``s_apb_psel``
     - ``compare_diff`` of ``hdfe_commit_engine``
     - input delay 1,085, ``hdfe_apb_regs`` 158, ``hdfe_commit_engine`` 1,015
   * - 676.2
     - ``sb_delay_reg`` of ``hdfe_dpd_actuator``
     - ``tap_word_reg`` of the TDD block of ``hdfe_obs_sched``
     - ``hdfe_dpd_actuator`` 90, ``hdfe_obs_sched`` 1,936
   * - 689.7
     - ``ant_reg`` of ``hdfe_lut_builder``
     - ``s_axi_wready``
     - ``hdfe_lut_builder`` 452, ``hdfe_dpd_actuator`` 263, ``hdfe_axi_window`` 222
   * - 730.2
     - ``time_count``
     - ``write_busy`` of the actuator's LUT port
     - input delay 542, ``hdfe_commit_engine`` 629, ``hdfe_tx_ingress`` 143, transmit path glue 41, ``hdfe_dpd_actuator`` 617

Among the ports of one unit, 13 wires lie on paths with negative slack,
all from ``s_apb_paddr`` into the address decode of ``hdfe_apb_regs``.
The worst of them has -285.3 ps, with 1,903 ps of its delay inside the
unit. ``make synth`` times the same path in ``hdfe_apb_regs`` with the
same 40% input delay and gives that unit 118.1 ps of slack, so the
difference lies in the unoptimized gates. The worst paths into the glue
registers have 1,173.0 ps of slack or more.

Paths inside one unit are signed off by that unit's ``make synth`` only.
In this netlist they are much slower than in the unit runs (worst
-4,426.2 ps), because its gates are neither optimized nor sized, and the
same pessimism is in the part of each path between units that lies
inside a unit. The netlist is at the smallest parameter set, so a path
between units at the large build can be longer where it selects among
antennas or drives more lanes, and it has not been timed at that size.
Wire delay and clock skew between units are not modelled before
placement, and no run times the placed top. Hold is not checked, and
the paths from the reset sources are not timed, including those that
use the soft path reset as data (for example the ready and valid gating
of the stream ports).

Layout
------

``make pnr`` runs outside CI. It lays out each entry of ``PNR_LAYOUTS``
with the OpenROAD flow from the same ``syn/config.mk`` and
``syn/hdfe.sdc``, three at a time (``PNR_JOBS``), and ``syn/pnr_sta.tcl``
times each routed design at the WC and BC corners. A layout is named by
its module, or by module.small for the small-build parameters. The
sources are copied first (``make pnr-src``), so a layout started on its
own keeps the sources it began with. A finished layout records a digest
of its own sources: the RTL of its module and of every module named
there, the includes, the lines of ``syn/config.mk`` other than the
settings of other modules, ``syn/hdfe.sdc``, ``syn/pnr_sta.tcl`` and a
macro placement script that its settings name. ``make pnr`` runs again
only the layouts whose digest differs from that of the sources it
copies, so a whole run can be taken up again in the same ``PNR_DIR``
after a stop, and a change of one unit lays out only that unit again.
``syn/pnr_report.py`` then prints one line per layout and fails on a
layout of other sources, a missing report, an unrouted net, a router DRC
violation, a max-slew or max-capacitance violation at either corner or
negative setup or hold slack at either corner.

Layout is run at 2,712 ps. A unit under about 40,000 cells in ``make
synth`` is laid out whole. The register file is laid out at the small
build's parameters (``hdfe_apb_regs.small``), because its whole layout
passed 22 GB in the detailed route, and the basis front end at the small
build's 8 LUTs (``hdfe_dpd_basis.small``, 39,464 cells in synthesis),
which keeps every one of its sub-modules. The other units past 40,000
cells are laid out one sub-module at a time, each distinct sub-module
once with the parameters its parent gives it, or with fewer lanes or
macros where it repeats them. The LUT builder's hold repair keeps a
margin of 25 ps (``syn/config.mk``), because with the default margin its
macro write address failed hold at the BC corner by 11.7 ps after the
route. The capture buffer's six macros are placed by hand
(``syn/capbuf_macros.tcl``) and its hold repair keeps a margin of 20 ps.

.. list-table:: What the layouts of each unit past 40,000 cells hold
   :header-rows: 1

   * - unit
     - laid out
     - in no layout
   * - ``hdfe_tx_output``
     - every sub-module: ``hdfe_out_trim``, ``hdfe_out_step``,
       ``hdfe_out_ramp``, ``hdfe_out_egress``, ``hdfe_out_power``,
       ``hdfe_out_ovp`` and ``hdfe_out_meter``
     - nothing, the unit itself only wires its sub-modules
   * - ``hdfe_dpd_basis``
     - the whole unit at 8 LUTs, and ``hdfe_dpd_mag`` alone
     - nothing
   * - ``hdfe_cfr_stage``
     - ``hdfe_cfr_gen`` (one of 8), ``hdfe_cfr_detect``,
       ``hdfe_cfr_rsqrt`` with ``hdfe_cfr_newton``, ``hdfe_cfr_excess``,
       ``hdfe_cfr_pulse_mem`` and ``hdfe_cfr_delay``
     - the stage's own logic: allocation to the lowest free generator,
       the sum of the generators, the saturating subtraction and the miss
       counter
   * - ``hdfe_solver``
     - ``hdfe_solver_prep`` with ``hdfe_fp_add`` and ``hdfe_fp_mul``,
       ``hdfe_solver_factor`` with ``hdfe_solver_rsqrt``,
       ``hdfe_solver_subst`` and ``hdfe_solver_cmac``
     - the solver's own control, and ``hdfe_solver_dp`` around its
       complex MAC (operand registers and the pivot and vector arrays,
       58,379 cells in synthesis with the MAC) with the work memory
       wrapper ``hdfe_solver_mem``
   * - ``hdfe_dpd_actuator``
     - ``hdfe_dpd_lut_lane`` (one of 24), ``hdfe_dpd_lut_port`` and
       ``hdfe_dpd_lut_tree``
     - the actuator's own logic: bank select, the centre pair and sideband
       pipeline, rounding, saturation and bypass, and the saturation
       counter
   * - ``hdfe_ne_accum``
     - ``hdfe_ne_lane`` (one of 68), ``hdfe_ne_front`` with
       ``hdfe_ne_mul`` and ``hdfe_sqrt``, ``hdfe_ne_fp32`` and
       ``hdfe_ne_mat_word``
     - the accumulator's own logic, ``hdfe_ne_basis`` (two
       ``hdfe_ne_mul`` per coefficient) and the lane chain of
       ``hdfe_ne_grid``
   * - ``hdfe_align``
     - ``hdfe_align_corr`` (2 of 16 lanes), ``hdfe_align_farrow``,
       ``hdfe_align_peak``, ``hdfe_align_slope``, ``hdfe_align_solve``
       with ``hdfe_align_fpu``, ``hdfe_align_window`` (5 taps, the largest
       of its three instances) and ``hdfe_align_square``
     - the unit's own control, delay steps and results, and
       ``hdfe_align_fit`` (63,035 cells in
       synthesis) around its squarers
   * - ``hdfe_obs_capture``
     - ``hdfe_obs_capbuf`` (2 of the 8 macros of each signal)
     - the capture control: start, tap, discard checks and word assembly

The logic in no layout is part of the known issues. The glue modules
(``hdfe_top``, ``hdfe_tx_path`` and ``hdfe_adapt_engine``) are laid out
only in the parts that are units of their own.

The layouts below were made from one copy of this version's sources by
``make pnr-NAME``, up to six at a time with 1 to 4 cores each
(``PNR_CORES``), beside a ``.ci/run``, a ``make synth`` of four units and
test runs on the same machine, over about seven hours. Two of them ran
out of the machine's memory and were laid out again: the engine's matrix
memory from the start, and the basis front end from its global route,
which the flow resumes in its own work folder, so its minutes leave out
the first detailed route. The register file's detailed route was held for
about 34 minutes while the LUT builder routed, and its minutes include
that time. ``hdfe_solver_prep`` was laid out a second time with its setup
repair run to a 30 ps margin, and the row gives that layout. A final
``make pnr`` on this version found every layout current and ran none
again. Slack is given in ps, and cells are counted after layout without
fill and tap cells.

.. list-table:: Layouts by ``make pnr``
   :header-rows: 1

   * - layout
     - size
     - cells
     - macros
     - area (um2)
     - utilization
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - minutes
     - peak GB
   * - hdfe_tx_ingress
     - whole
     - 842
     - 0
     - 125.9
     - 47.5%
     - 388.6
     - 49.5
     - 467.6
     - 51.5
     - 4
     - 0.9
   * - hdfe_commit_engine
     - whole
     - 1,705
     - 0
     - 260.3
     - 44.7%
     - 161.2
     - 21.9
     - 310.4
     - 52.0
     - 6
     - 1.1
   * - hdfe_obs_sched
     - whole
     - 6,443
     - 0
     - 775.0
     - 43.5%
     - 28.3
     - 27.5
     - 309.0
     - 45.5
     - 40
     - 2.4
   * - hdfe_adapt_ctrl
     - whole
     - 13,982
     - 0
     - 1,955.0
     - 44.6%
     - 184.5
     - 29.4
     - 377.7
     - 26.4
     - 30
     - 4.8
   * - hdfe_adapt_ctrl_mem
     - whole
     - 1,378
     - 0
     - 178.9
     - 52.6%
     - 188.9
     - 27.9
     - 380.2
     - 47.0
     - 4
     - 1.1
   * - hdfe_adapt_regs
     - whole
     - 13,978
     - 0
     - 1,803.5
     - 35.2%
     - 464.0
     - 27.6
     - 799.4
     - 58.0
     - 54
     - 5.5
   * - hdfe_adapt_mat
     - whole
     - 24,632
     - 8
     - 5,928.1
     - 41.5%
     - 485.8
     - 60.2
     - 1001.9
     - 50.0
     - 42
     - 9.8
   * - hdfe_axi_window
     - whole
     - 14,005
     - 0
     - 1,891.0
     - 28.2%
     - 221.5
     - 31.9
     - 393.7
     - 50.3
     - 33
     - 5.7
   * - hdfe_apb_regs.small
     - small build
     - 18,870
     - 0
     - 2,502.3
     - 17.7%
     - 3.9
     - 58.7
     - 145.6
     - 51.4
     - 83
     - 9.9
   * - hdfe_lut_builder
     - whole
     - 41,135
     - 3
     - 6,462.8
     - 43.8%
     - 7.0
     - 59.7
     - 290.9
     - 21.0
     - 57
     - 12.8
   * - hdfe_polar_clip
     - whole
     - 26,989
     - 0
     - 3,481.0
     - 40.3%
     - 217.5
     - 36.2
     - 987.7
     - 49.2
     - 48
     - 7.8
   * - hdfe_hb_interp
     - whole
     - 13,539
     - 0
     - 1,907.9
     - 40.4%
     - 943.4
     - 37.2
     - 1285.4
     - 51.3
     - 24
     - 4.4
   * - hdfe_out_trim
     - sub-module
     - 17,764
     - 0
     - 2,155.9
     - 42.4%
     - 70.0
     - 69.3
     - 901.8
     - 51.6
     - 29
     - 5.2
   * - hdfe_out_step
     - sub-module
     - 680
     - 0
     - 101.8
     - 42.2%
     - 1039.6
     - 104.9
     - 1373.0
     - 50.7
     - 4
     - 0.9
   * - hdfe_out_ramp
     - sub-module
     - 8,369
     - 0
     - 1,067.7
     - 40.4%
     - 331.2
     - 62.1
     - 504.0
     - 51.5
     - 31
     - 2.8
   * - hdfe_out_egress
     - sub-module
     - 1,459
     - 0
     - 208.6
     - 43.3%
     - 423.0
     - 58.1
     - 487.1
     - 51.4
     - 5
     - 1.1
   * - hdfe_out_power
     - sub-module
     - 8,231
     - 0
     - 1,012.7
     - 40.8%
     - 191.5
     - 96.4
     - 975.4
     - 52.1
     - 28
     - 2.7
   * - hdfe_out_ovp
     - sub-module
     - 13,285
     - 0
     - 2,052.3
     - 41.2%
     - 200.1
     - 43.8
     - 380.0
     - 54.2
     - 29
     - 4.8
   * - hdfe_out_meter
     - sub-module
     - 7,089
     - 0
     - 957.2
     - 42.2%
     - 188.9
     - 42.6
     - 375.4
     - 51.1
     - 29
     - 2.5
   * - hdfe_cfr_gen
     - sub-module
     - 10,991
     - 0
     - 1,451.3
     - 41.1%
     - 94.9
     - 39.3
     - 325.1
     - 50.8
     - 17
     - 3.7
   * - hdfe_cfr_detect
     - sub-module
     - 7,084
     - 0
     - 929.0
     - 41.0%
     - 1038.1
     - 55.4
     - 1353.8
     - 47.9
     - 15
     - 2.6
   * - hdfe_cfr_rsqrt
     - sub-module
     - 13,351
     - 0
     - 1,875.5
     - 41.1%
     - 1015.2
     - 32.8
     - 1344.4
     - 49.2
     - 27
     - 4.3
   * - hdfe_cfr_excess
     - sub-module
     - 5,918
     - 0
     - 763.2
     - 40.8%
     - 521.9
     - 56.4
     - 1121.5
     - 50.0
     - 15
     - 2.0
   * - hdfe_cfr_pulse_mem
     - sub-module
     - 5,513
     - 2
     - 3,886.0
     - 41.0%
     - 280.8
     - 18.3
     - 422.3
     - 26.4
     - 42
     - 3.3
   * - hdfe_cfr_delay
     - sub-module
     - 4,649
     - 1
     - 1,039.0
     - 42.0%
     - 975.7
     - 26.6
     - 1312.3
     - 11.3
     - 22
     - 2.0
   * - hdfe_solver_prep
     - sub-module
     - 17,483
     - 0
     - 2,415.1
     - 41.9%
     - -2.4
     - 34.5
     - 272.7
     - 30.7
     - 24
     - 6.3
   * - hdfe_solver_factor
     - sub-module
     - 7,454
     - 0
     - 1,018.0
     - 41.7%
     - -469.7
     - 38.9
     - 81.7
     - 23.7
     - 18
     - 3.2
   * - hdfe_solver_subst
     - sub-module
     - 693
     - 0
     - 92.8
     - 48.0%
     - 430.4
     - 71.4
     - 489.7
     - 51.4
     - 3
     - 0.9
   * - hdfe_solver_cmac
     - sub-module
     - 23,968
     - 0
     - 3,419.4
     - 41.5%
     - 392.6
     - 51.7
     - 1075.4
     - 25.0
     - 41
     - 7.3
   * - hdfe_dpd_basis.small
     - small build
     - 37,694
     - 0
     - 4,867.3
     - 40.3%
     - 323.3
     - 61.4
     - 1046.2
     - 48.2
     - 48
     - 11.5
   * - hdfe_dpd_mag
     - sub-module
     - 6,631
     - 0
     - 864.5
     - 40.3%
     - 365.5
     - 89.7
     - 1061.2
     - 48.1
     - 20
     - 2.3
   * - hdfe_dpd_lut_lane
     - sub-module
     - 11,741
     - 1
     - 1,788.7
     - 41.2%
     - 1077.3
     - 8.9
     - 1330.5
     - 37.5
     - 19
     - 3.9
   * - hdfe_dpd_lut_port
     - sub-module
     - 5,287
     - 1
     - 3,543.8
     - 41.0%
     - 356.6
     - 23.0
     - 457.8
     - 16.6
     - 38
     - 3.3
   * - hdfe_dpd_lut_tree
     - sub-module
     - 5,084
     - 0
     - 716.9
     - 43.6%
     - 1054.5
     - 31.3
     - 1366.8
     - 49.8
     - 16
     - 1.9
   * - hdfe_ne_lane
     - sub-module
     - 10,792
     - 0
     - 1,396.1
     - 41.2%
     - 324.7
     - 48.5
     - 1033.7
     - 26.9
     - 24
     - 3.6
   * - hdfe_ne_front
     - sub-module
     - 24,322
     - 0
     - 3,885.3
     - 43.0%
     - 880.9
     - 48.6
     - 1317.6
     - 23.4
     - 40
     - 7.7
   * - hdfe_ne_fp32
     - sub-module
     - 1,415
     - 0
     - 216.9
     - 43.0%
     - 1134.4
     - 13.8
     - 1411.9
     - 32.7
     - 6
     - 1.1
   * - hdfe_ne_mat_word
     - sub-module
     - 2,802
     - 0
     - 432.4
     - 43.9%
     - 1177.3
     - 12.8
     - 1428.6
     - 25.9
     - 11
     - 1.4
   * - hdfe_align_corr
     - 2 of 16 lanes
     - 16,980
     - 0
     - 2,172.8
     - 40.5%
     - 959.5
     - 53.0
     - 1465.9
     - 47.3
     - 28
     - 5.2
   * - hdfe_align_farrow
     - sub-module
     - 35,248
     - 0
     - 4,493.8
     - 40.4%
     - 233.5
     - 61.4
     - 1001.1
     - 45.1
     - 28
     - 10.2
   * - hdfe_align_peak
     - sub-module
     - 7,762
     - 0
     - 1,021.6
     - 40.9%
     - 654.8
     - 32.2
     - 1192.3
     - 35.6
     - 17
     - 3.1
   * - hdfe_align_slope
     - sub-module
     - 17,968
     - 0
     - 2,510.6
     - 41.5%
     - 791.3
     - 38.6
     - 1253.0
     - 35.5
     - 29
     - 5.6
   * - hdfe_align_solve
     - sub-module
     - 15,481
     - 0
     - 2,099.7
     - 41.2%
     - 723.0
     - 39.7
     - 1351.4
     - 28.2
     - 30
     - 5.2
   * - hdfe_align_square
     - sub-module
     - 1,544
     - 0
     - 205.3
     - 41.6%
     - 1077.4
     - 78.0
     - 1379.6
     - 47.2
     - 6
     - 1.1
   * - hdfe_align_window
     - sub-module
     - 4,882
     - 0
     - 594.8
     - 40.9%
     - 256.5
     - 34.3
     - 417.2
     - 50.0
     - 23
     - 2.1
   * - hdfe_obs_capbuf
     - 2 of 8 macros a signal
     - 19,562
     - 6
     - 19,396.9
     - 41.4%
     - 238.0
     - 66.9
     - 888.2
     - 26.7
     - 67
     - 14.6


No layout has an unrouted net, a router DRC violation or a max-slew or
max-capacitance violation at the WC or BC corner, and every hold slack is
positive. Two layouts fail setup at the WC corner, each on a path to an
output port, which the SDC gives 40% of the period as output delay:
``hdfe_solver_factor`` by 469.7 ps on the combinational path from its
``thresh`` input to its ``refuse`` output, and ``hdfe_solver_prep`` by
2.4 ps from ``word_reg`` to ``load_data`` (Known issues). Among the
others the worst setup slack is the register file's 3.9 ps and the worst
hold slack the LUT lane's 8.9 ps, both at the WC corner. The layouts that
ran before gave the same cells, area and slack as on their earlier
commits, apart from the ingress, whose RTL changed (842 cells against
910).

Gate-level test
---------------

``make gate-synth`` synthesizes the top at one antenna, 8 LUTs, 24
coefficients and 4 lanes, the smallest parameter set that holds every
unit. It runs Yosys on ``syn/gate_synth.tcl`` instead of the flow,
because the flow's ABC mapping of the accumulator's basis runs out of
memory. The script reads the RTL with the flow's slang options, keeps the
hierarchy, builds Booth multipliers, maps the flip-flops with
``dfflibmap`` to the flow's WC RVT libraries and maps the remaining Yosys
gates one to one onto ASAP7 cells with ``syn/gate_cells.v``, without ABC.
The RAM macros stay as fakeram and fakeregfile instances. The run is
stopped after 45 minutes (``GATE_LIMIT``) or at 8 GiB (``GATE_MEMORY``),
and ``syn/gate_check.py`` fails it on an unknown or internal Yosys cell or
a behavioural block before the netlist is put in place.

``make gate`` runs one testbench (``dv/gate/hdfe_gate_tb.v``) from X on
the RTL and on that netlist in Icarus, with the same memory limit for the
netlist, and compares the traces of every output with
``dv/gate/trace_compare.py``. A trace digit that the RTL leaves unknown
matches any netlist value, because a Verilog arithmetic operator makes its
whole result unknown when one operand bit is, while the gates compute
every bit they can. Every other digit must match exactly, an unknown one
in the netlist included. The RTL half is ``make gate-rtl``, which also
runs the RTL a second time with the unreset excess registers of the CFR
generators given known values and fails on any unknown DAC sample while
``tvalid`` is high. Those registers are the only cause of unknown DAC data
in the first run (see Verification, Gate-level test).

Icarus ran out of its 8 GiB compiling the netlist with a vendor model
instance for every cell (on the release before), so ``make gate``
simulates a copy written by ``dv/gate/inline_cells.py``. In the copy
every combinational cell is a continuous assignment, the expression with
the fewest operators that has the same output as the cell's vendor model
for every input of 0, 1 and X. The flip-flops and macros stay instances
of their models. Before the compile, the target simulates each inlined
cell type against its vendor model on every such input. It fails on any
difference, and on any cell whose model is built neither from gate
primitives nor on a flip-flop or latch primitive and that is not a memory
macro. ``make gate-engine-rtl`` runs the same test on the original
netlist with the adaptation engine put back as RTL
(``dv/gate/rtl_island.py``), which covered the other 569,288 cells of the
netlist of its commit with the vendor models themselves. The engine stays
idle in both runs, so its cells are simulated out of reset but not while
the engine learns.

``make gate-units`` takes the synthesized netlists of the seven layouts in
``GATE_UNIT_LAYOUTS`` out of reset from X in Icarus and fails when an
output stays unknown, except the unreset payloads that the Makefile lists
with a valid or start output qualifying each.

These targets need Yosys with the slang plugin, Icarus Verilog, GNU time
and the ASAP7 platform of the OpenROAD flow. Their last results are
listed below.

.. list-table:: Gate-level runs
   :header-rows: 1

   * - target
     - result
   * - ``make gate-synth``
     - finished in 410 s at 3.5 GB peak
   * - netlist
     - 1,456,993 cells in Yosys's count of every module instance, 61 of
       them macros, no unknown cell, internal cell or behavioural block
   * - ``make gate``, RTL
     - passes, 4,026 cycles with 3,000 DAC beats in 6 s
   * - ``make gate-rtl``, second run
     - passes with every valid DAC sample known, and its trace matches
       the first run's, where it knows 47,200 digits that the first run
       leaves unknown
   * - ``make gate``, cell check
     - passes, the 9 combinational cell types of the netlist (AND2, AO22,
       INV, NOR2, OR2, TIEHI, TIELO, XNOR2 and XOR2) equal their vendor
       models on all 81 input combinations
   * - ``make gate``, netlist
     - passes. The inlined copy compiled in 111 s at 6.5 GB and ran in
       562 s at 2.2 GB. Every control output is known from the last
       reset cycle on, and the trace matches the RTL on all 4,010 traced
       cycles, with 47,200 DAC digits known in the netlist where the RTL
       leaves them unknown
   * - ``make gate-engine-rtl`` (commit before the register file's last
       change)
     - passes. It compiled in 72 s at 5.9 GiB and ran in 989 s at 2.1
       GiB, and its trace matches the RTL on all 4,010 traced cycles, with
       the same 47,200 DAC digits known

``make gate-synth`` and ``make gate`` were run on this release's RTL
(commit 9ba2614),
``make gate-engine-rtl`` on the commit before the register file's
setup-phase strobes and the observation TDD label change.

Continuous integration
----------------------

``.ci/run`` installs the Python packages in ``dv/requirements.txt`` and
ccache where it is missing, runs lint, test, elab, coverage, formal,
mutants and equiv, and prints the wall and CPU time of each stage and in
all. Every Verilator build compiles its C++ through ccache, with the cache
in ``build/ccache`` for ``make test`` and in ``build/mutants/ccache`` for
the mutant copies, which share one cache. Both stages print its hits and
misses.

CI aims at half an hour, and the run is held to about 3 hours of CPU
time so that a 2-core machine finishes within two hours. Every run below
was made on a clean clone with an empty HOME on this 8-core machine, and
every one passed. Eight test workers doubled the CPU time of a test for
little wall time, so ``.ci/run`` uses at most four cores (``CI_CORES``).
The run on two cores (commit 78613b8, ``CI_CORES=2``, beside a layout, a
whole ``make synth`` and test runs on the other cores) took 88 min 12 s
and 2.47 hours of CPU time for 1,019 tests. The run of this version
(commit 578606b, four cores, beside two to four layouts and a ``make
synth`` of four units on the other cores) took 61 min 58 s and 3.36 hours
for 1,145 tests. The run of the version before (commit 406cab2, four
cores, beside two layouts and ``make papr``) took 59 min 18 s and 3.03
hours for 1,095 tests. An earlier
run on four cores (commit 8fe8973, beside a layout) took 45 min 20 s and
2.67 hours for 1,019 tests. The CPU time of a test grows with the load of
the machine and with the number of workers, and the 76 tests added since
78613b8 took about 900 CPU seconds in their own runs.

.. list-table:: Stages of ``.ci/run``, wall and CPU time in s
   :header-rows: 1

   * - stage
     - 2 cores, 78613b8
     - 4 cores, 578606b
     - 4 cores, 406cab2
     - 4 cores, 8fe8973
   * - setup
     - 2 / 1
     - 4 / 4
     - 1 / 1
     - 2 / 2
   * - lint
     - 26 / 26
     - 23 / 23
     - 25 / 25
     - 26 / 26
   * - test
     - 4,637 / 7,803
     - 3,240 / 10,837
     - 3,074 / 9,626
     - 2,276 / 8,392
   * - elab
     - 35 / 37
     - 41 / 50
     - 33 / 39
     - 33 / 40
   * - coverage
     - 2 / 2
     - 3 / 3
     - 3 / 3
     - 2 / 2
   * - formal
     - 32 / 33
     - 24 / 33
     - 21 / 33
     - 27 / 40
   * - mutants
     - 442 / 822
     - 305 / 972
     - 311 / 996
     - 287 / 945
   * - equiv
     - 116 / 163
     - 78 / 189
     - 90 / 201
     - 67 / 182
   * - all
     - 5,292 / 8,887
     - 3,718 / 12,110
     - 3,558 / 10,924
     - 2,720 / 9,629

No test failed or was marked to fail in these runs. In each, where only
the top-level tests of ``LINE_TESTS`` and the unit benches count lines
and branches, coverage was 1,448 of 1,451 lines and 1,580 of 1,583
branches with 61 of 61 cover points. The run of this version counted
from 1,332 runs of 16 benches.

The test stage is bound by simulation. Line and branch instrumentation
doubles the time of a top-level simulation (a closed-loop step of the
small build takes 28.0 s instrumented and 14.3 s without), and the unit
benches compile their run-once code at -O0. The test workers run NumPy
with one BLAS thread, because a thread per core in every worker only
spins.

Open points
-----------

Synthesis
~~~~~~~~~

Synthesis of the alignment unit took 26 minutes and the accumulator 23
minutes in the last whole ``make synth``, against limits of 60 minutes,
and up to 60 minutes on a more loaded machine before. Flattened, ABC does
not finish them. Kept hierarchical, the actuator is mapped with ABC's
area script, which makes its lanes about 1.4 times larger.

Before placement 888 pins of the accumulator (13 in each of its 68 lanes)
exceed the 320 ps slew limit at 878.7 ps. They are driven by the per-lane
control registers, and the netlist is not buffered before placement.
Setup slack is 1,186.0 ps with no endpoint within 10% of the period.

The register file decodes the fault and meter clears and the engine
register select, address and write flag in the APB setup phase, so the
access cycle needs only their gating with ``psel`` and ``penable``, which
keeps a setup phase without an access phase from acting. The engine
select leaves the register file by 50% of the period and only enables a
write in the engine registers. The shadow-to-active copy
``land_copy`` cannot come from a flop, because a commit lands in the
cycle in which its sample is accepted and a time-count jump in that cycle
wins over the landing. The SDC therefore splits its cycle: ``land_copy``
leaves the commit engine by 55% of the period and the register file takes
it there, and the fault clear, gated with ``land_copy``, leaves the
register file by 80% and reaches the output stage's fault flop there. The
engine register read runs from the register file's address flop and gets
60% of the period in ``hdfe_adapt_regs``. The reasons are in the SDC.

The observation schedule's label logic keeps only the bit of the head
label word that a start of slot reads (symbol 0), because synthesis kept
most of the unread bits of the whole word, each with a 40-to-1
multiplexer. The schedule went from 7,265 to 5,949 cells and from 852.9
to 719.4 um2 in ``make synth``, with its worst slack at 62.5 ps, on the
same path from the capture sideband to the downlink flag as before.

Layout
~~~~~~

The detailed route bounds what runs on this machine. It took 12.8 GB
for the LUT builder (41,135 cells, 3 macros), 11.5 GB for the basis front
end at the small build's parameters and 14.6 GB for the capture buffer,
so two such routes do not fit beside a test run in its 23 GB, and the
layouts of this version were started by their expected peak memory. Two
routes that met other peaks were stopped by the kernel and run again
(Layout).

The unit SDC counts input delays from the ideal clock edge while each
layout's registers capture on the propagated clock, so the setup checks
of input paths are optimistic by the capturing register's clock insertion
delay (240 to 440 ps in the capture buffer's layout). The capture
buffer's minimum input delay includes 200 ps for the launching register's
insertion delay, below the earliest register clock of its own layout,
because its hold repair ran out of buffers without it. The other units
keep the plain 5% minimum. A virtual I/O clock with the expected latency
would be consistent for both checks, but the flow makes every clock
propagated.

Each macro of the capture buffer has its 523 signal pins on one 84 um
edge. The macro placer turned two of them to face the back of the next
macro across a 4 um channel, in which no cell can be placed, and spread
the six over the whole core. Their write data muxes and hold buffers were
placed up to 80 um from the pins, and those nets failed the slew limit.
The macros' clock net ran 349 um of wire on average to each macro with no
buffer near it, so the macro clocks reached up to 596 ps of slew and came
up to 123 ps after the earliest register clock at the BC corner, and
1,764 hold buffers were inserted. The macros are now placed in two side columns and
a centre pair with every pin edge facing a channel of standard cells about
40 um wide. The table gives the layout up to global route on this
release's RTL, run with ``NUM_CORES=2`` one layout at a time. Latency,
margin, slack and clock arrival are given in ps. The detailed route of
the new placement, with the slew margin of 30%, is the row of the
capture buffer in the layout table above.

.. list-table:: Capture buffer after global route
   :header-rows: 1

   * - macros
     - capture latency
     - hold margin
     - cells
     - hold buffers
     - slew violations
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - macro clock BC
     - register clock BC
     - peak GB
     - minutes
   * - macro placer
     - 240
     - 0
     - 20,127
     - 1,783
     - 40
     - 66.4
     - 15.7
     - 721.3
     - 0.2
     - 212 to 375
     - 252 to 280
     - 1.4
     - 21
   * - by hand
     - 200
     - 20
     - 18,871
     - 1,724
     - 0
     - 249.2
     - 20.0
     - 842.8
     - 20.5
     - 196 to 309
     - 243 to 281
     - 1.3
     - 14

The second row reused the placement of a run with the default hold
margin, which took 13.6 minutes to global route and left 0.7 ps of hold
slack at the WC corner. Global route of the new placement has 573 mm of
wire against 682 mm, and the placer's congestion map marks 10 regions
against 419.

Gate-level test
~~~~~~~~~~~~~~~

The gate-level test of the top is a single test at the smallest
parameter set, the adaptation engine stays idle in it, and the whole
netlist is simulated only as a copy with its combinational cells written
as assignments. Compact cell models with one assignment per output saved
only about 3% of Icarus's memory, because the cost lies in each cell
instance and net. Mapping with ABC gives no smaller netlist to fall back
on, because the flow's area script ran out of memory at 8.8 GB on the
accumulator's basis and a plain liberty mapping of that module took 3.5
GB and doubled its cells against the generic gates. From cycle 1,073 the
RTL leaves the DAC data unknown, because an idle CFR generator multiplies
its unreset excess register by a zero tap, which Verilog makes unknown
although the product is zero in hardware. The netlist computes known
values there, and the second RTL run of ``make gate-rtl`` gives those
registers known values and finds every valid DAC sample known. ``make
gate-units`` passes on the netlists of seven units.
