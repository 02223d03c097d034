# Humenne-DFE

Humenne-DFE is a transmit digital front end for 5G NR radio units. Each
antenna takes composite baseband at 368.64 Msps, passes it through two
peak-cancellation CFR stages, a 2x halfband interpolator, a polar clip and
a LUT-based predistortion actuator, and drives the DAC transport at
737.28 Msps, two samples a beat. One observation input, one capture
buffer and one adaptation engine, which learns each antenna's
predistorter on chip, are shared by all antennas. Every setting that affects samples is
changed through shadow and active register groups and lands on one known
sample. The RTL is Verilog-2005 for one 368.64 MHz clock, with
SystemVerilog checkers bound to it.

```
              APB4                          AXI4 (128-bit)
               |                                  |
        +--------------+                 +------------------+
        | hdfe_apb_regs|                 | hdfe_axi_window  |
        +--------------+                 +------------------+
          |  shadow/active groups          |  pulse, LUT, capture and matrix ports
        +--------------------+             |
        | hdfe_commit_engine | (one per antenna, software and engine slots)
        +--------------------+             |
          | tokens                         |
 s_axis_tx[a] --> ingress --> CFR 1 --> CFR 2 --> halfband 2x --> polar clip
                                                                     |
 m_axis_dac[a] <-- output (trim, ramps, <-- LUT actuator <-- basis front end
                   overpower, meters)      ^     | x, u taps
                                           |     v
 s_axis_obs --> observation schedule and capture --> capture buffer
                                           |             |
                        LUT builder <-- solver <-- accumulator <-- alignment
                                 (hdfe_adapt_engine, one for all antennas)
```

## Builds

| parameter | large build | small build |
| --- | --- | --- |
| antennas | 4 | 2 |
| LUTs per antenna | 12 | 8 |
| coefficients per antenna | 40 | 24 |
| Gram lanes | 64 | 32 |

Both builds are parameter sets of `hdfe_top`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, file list `rtl/hdfe.f`, shared definitions in `rtl/include/` |
| `rtl/check/` | bound SystemVerilog checkers, file list `rtl/check/check.f` |
| `dv/` | testbench, Python reference model, tests, mutant table |
| `doc/` | specification (`interface.rst`), design, datapath arithmetic, review, verification |
| `sw/` | C register header, generated from `rtl/include/hdfe_defs.vh` by `sw/gen_regs.py` |
| `syn/` | elaboration script, synthesis configuration, SDC and report reader |

## Test command

```
make test
```

`make lint` runs Verilator and slang on both builds, `make elab` checks the
elaborated design for latches, loops and driver faults, `make test` runs
every unit and top-level test once with line, branch and cover-point
counters, and `make coverage` merges what that run recorded and fails
below 90% of lines or branches or on a cover point never hit. `make
formal` runs the SymbiYosys proofs of the commit engine, the bank
ownership logic and the LUT builder's readiness, `make mutants` runs the
mutant table, and `make equiv` repeats the equivalence proofs of the
mutants that survive. `.ci/run` installs the Python packages in
`dv/requirements.txt` and ccache where it is missing, runs lint, test,
elab, coverage, formal, mutants and equiv, and prints the wall and CPU
time of each stage and in all. Every Verilator build compiles its C++
through ccache, with the cache in `build/ccache` for `make test` and in
`build/mutants/ccache` for the mutant copies, and both stages print its
hits and misses. `make papr`, `make
aclr` and `make aclr-loop` measure the targets below, and `make synth`
synthesizes with the OpenROAD flow and times the netlist with OpenSTA.
Verilator, slang, Yosys, SymbiYosys with yices, eqy, OpenSTA and the
OpenROAD flow's ASAP7 platform (for the macro views that `make elab`
reads) must be on the machine.

`make pnr` runs outside CI. It lays out each unit in `PNR_LAYOUTS` with
the OpenROAD flow from the same `syn/config.mk` and `syn/hdfe.sdc`, three
at a time (`PNR_JOBS`), and `syn/pnr_sta.tcl` times each routed design at the WC and
BC corners. A layout is named by its unit, or by unit.small for the
small-build parameters. `syn/pnr_report.py` then prints one line per
layout and fails on a missing report, an unrouted net, a router DRC
violation or negative setup or hold slack at either corner. `make
gate-units` takes the synthesized netlists of the seven layouts in
`GATE_UNIT_LAYOUTS` out of reset from X in Icarus and fails when an output stays unknown, except
the unreset payloads that the Makefile lists with a valid or start output
qualifying each.

`make gate-synth` synthesizes the top at one antenna, 8 LUTs, 24
coefficients and 4 lanes, the smallest parameter set that holds every
unit. It runs Yosys on `syn/gate_synth.tcl` instead of the flow, because
the flow's ABC mapping of the accumulator's basis runs out of memory. The
script reads the RTL with the flow's slang options, keeps the hierarchy,
builds Booth multipliers, maps the flip-flops with `dfflibmap` to the
flow's WC RVT libraries and maps the remaining Yosys gates one to one onto
ASAP7 cells with `syn/gate_cells.v`, without ABC. The RAM macros stay as
fakeram and fakeregfile instances. The run is stopped after 45 minutes
(`GATE_LIMIT`) or at 8 GiB (`GATE_MEMORY`), and `syn/gate_check.py`
fails it on an unknown or internal Yosys cell or a behavioural block
before the netlist is put in place. `make gate` runs one testbench
(`dv/gate/hdfe_gate_tb.v`) from X on the RTL and on that netlist in
Icarus, with the same memory limit for the netlist, and compares the
traces of every output with `dv/gate/trace_compare.py`. A trace digit
that the RTL leaves unknown matches any netlist value, because a Verilog
arithmetic operator makes its whole result unknown when one operand bit
is, while the gates compute every bit they can. Every other digit must
match exactly, an unknown one in the netlist included. The RTL half is
`make gate-rtl`, which also runs the RTL a second time with the unreset
excess registers of the CFR generators given known values and fails on
any unknown DAC sample while `tvalid` is high. Those registers are the
only cause of unknown DAC data in the first run (see `doc/verification.rst`).

Icarus ran out of its 8 GiB compiling the netlist with a vendor model
instance for every cell (on the release before, not run again on this
one), so `make gate` simulates a copy written by
`dv/gate/inline_cells.py`. In the copy every combinational cell is a
continuous assignment, the expression with the fewest operators that has
the same output as the cell's vendor model for every input of 0, 1 and
X. The flip-flops and macros stay instances of their models. Before the
compile, the target simulates each inlined cell type against its vendor
model on every such input. It fails on any difference, and on any cell
whose model is built neither from gate primitives nor on a flip-flop or
latch primitive and that is not a memory macro.
`make gate-engine-rtl` runs the same test on the original netlist with
the adaptation engine put back as RTL (`dv/gate/rtl_island.py`), which
covers the other 569,288 cells with the vendor models themselves. These
targets need Yosys with the slang plugin, Icarus Verilog, GNU time and
the ASAP7 platform of the OpenROAD flow. Their last results are listed
below.

| target | result |
| --- | --- |
| `make gate-synth` | finished in 735 s at 3.3 GiB peak, with other synthesis runs on the same 8 cores |
| netlist | 1,457,434 standard cells counting every module instance (113,750 flip-flops) and 61 macros, no unknown cell, internal cell or behavioural block |
| `make gate`, RTL | passes, 4,026 cycles with 3,000 DAC beats in 8 s |
| `make gate-rtl`, second run | passes in 8 s with every valid DAC sample known, and its trace matches the first run's, where it knows 47,200 digits that the first run leaves unknown |
| `make gate`, cell check | passes, the 9 combinational cell types of the netlist (AND2, AO22, INV, NOR2, OR2, TIEHI, TIELO, XNOR2 and XOR2) equal their vendor models on all 81 input combinations |
| `make gate`, netlist | passes. The inlined copy compiled in 144 s at 6.2 GiB and ran in 711 s at 2.1 GiB. Every control output is known from the last reset cycle on, and the trace matches the RTL on all 4,010 traced cycles, with 47,200 DAC digits known in the netlist where the RTL leaves them unknown |
| `make gate-engine-rtl` | passes. It compiled in 72 s at 5.9 GiB and ran in 989 s at 2.1 GiB, and its trace matches the RTL on all 4,010 traced cycles, with the same 47,200 DAC digits known |

## Features that work

- Four-antenna (large) and two-antenna (small) builds of one top, each
  path taking one sample a clock with no bubbles and a fixed latency of
  443 input samples, with stalls and input gaps counted.
- Shadow and active settings groups with commits at a time tag, at the
  next start of symbol or at the next accepted sample. Past tags and
  time-count jumps are rejected and flagged, one commit may be pending or
  in flight, and every commit is all or nothing on one sample.
- LUT bank flips owned by software or by the adaptation engine, with the
  engine's own request slot in the commit engine. A bus write to a LUT
  bank and a flip exclude each other, so the bank that the actuator
  reads is never written.
- Two CFR stages with eight pulse generators each, double-buffered pulse
  banks and a miss counter, a 23-tap halfband interpolator, a polar clip
  that never exceeds its ceiling, and a 12-LUT (small build 8) actuator
  with linear interpolation and leading and lagging cross terms.
- Output trim, mute and unmute ramps, egress with backpressure, an
  overpower shutdown that ramps the output to exactly zero within 64
  samples and holds it there until software clears the fault and commits
  an unmute, and per-antenna power meters (mean and peak) with eight CCDF
  counters and coherent snapshots.
- Round-robin observation with settle time, TDD pattern alignment, and
  16,384-sample captures of x, u and y with tags and discard reasons, on
  downlink symbols labelled by the slot their samples belong to. An
  antenna whose stream has stopped for 1,024 cycles leaves the schedule
  until its samples flow again. A slot
  strobe that comes too often for the label queue is flagged (status bit
  and interrupt), and no capture overlapping it is kept.
- Adaptation engine: alignment (integer lag over 64 lags, parabolic
  fraction refined by two least-squares delay-gradient steps, Farrow
  filter, gain, phase and error power), an output-stationary
  normal-equation accumulator with 64 lanes (32 in the small build) in wide
  fixed point, with a block exponent and a shift for each envelope power
  and its sums rounded to complex block words (a shared exponent and two
  28-bit mantissas), an FP32 complex Cholesky solver with a
  loaded condition check and diagonal loading, a LUT builder with damping
  against the live set, and a controller with evaluation, rollback and
  halts. The loop closes from the register reset values. Each antenna
  keeps its own claim on its idle bank until its flip has landed or been
  refused, and the shared builder is free for the next antenna from its
  flip request, so a flip that waits on a stopped stream holds up only its
  own antenna. The Gram
  matrix, cross vector and coefficients are readable through the AXI4
  window, with a status word that tells a coherent coefficient set from
  one cut short by an abort, and a matrix-only mode leaves the solve to
  software. The matrix is precise enough for software to solve it without
  loading: on the closed-loop captures of `test_eng_accum.py` the fit
  loses 0.22 dB (large) and 0.09 dB (small) against float64 least
  squares on the same stream.
- APB4 register file (every access takes exactly one wait state, and a
  commit request is decoded from the access's setup phase) and a
  128-bit AXI4 window with the ownership rules of `doc/interface.rst`.

## Results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| PAPR at 0.01% of the CCDF, 100 MHz 256-QAM OFDM, RTL output | 7.5 dB or less | 7.34 dB | `make papr` |
| EVM after CFR, same signal | 3.5% or less | 2.77% | `make papr` |
| ACLR of the testbench PA, uncorrected | near -32 dBc | -32.00 dBc | `make aclr` |
| ACLR at the PA output after five adaptation iterations, large build, antennas 0 to 3 (four PA models), all adapting round robin | better than -45 dBc | -58.5, -60.4, -60.2 and -57.4 dBc (from -32.4, -33.6, -32.9 and -32.8) | `make aclr-loop` |
| same, small build, antennas 0 and 1 (two PA models) | better than -45 dBc | -57.8 and -59.4 dBc (from -32.4 and -33.5) | `make aclr-loop` |
| end of capture to flip request (`ADAPT_LAT_MAX`), large build, K = 40 | under 368,640 cycles | 301,491 | `make aclr-loop` |
| same, small build, K = 24 | under 368,640 cycles | 227,640 | `make aclr-loop` |
| accumulation, large build (`ENG_ACC_CYC`, 13 passes) | about 210,000 cycles | 212,834 | `make test` (`test_eng_accum.py`) |
| accumulation, small build (10 passes) | | 163,401 | `make test` (`test_eng_accum.py`) |
| alignment, both builds | | 49,443 cycles | `make test` (`test_unit_align.py`) |
| fit of the matrix solved in float64 without loading, first closed-loop capture, against float64 least squares on the same stream | 1.0 dB or less (the test's limit) | 0.22 dB large, 0.09 dB small (1.45 and 0.63 dB with the FP32 entries before) | `make test` (`test_eng_accum.py`) |
| solver, K = 40 and K = 24 | | 33,735 and 10,903 cycles | `make test` (`test_unit_solver.py`) |
| alignment error power without noise, through the receiver model, gains 0.25 to 1.5 | -65 dB or less (`doc/alignment.rst`) | -66.0 to -68.2 dB | `make test` (`test_eng_model.py`) |
| condition check at reset values: captures accepted, degenerate cases refused | every one | 24 of 24 captures a build accepted, every tone, copy, collinear, empty and too-few case refused | `make test` (`test_unit_solver.py`) |
| input-to-DAC latency across every commit kind | fixed | 443 input samples | `make test` (`test_path_commits.py`) |
| line and branch coverage of the RTL, both builds, unit and top-level tests | 90% each | 99.8% (1,423 of 1,426 points) of lines and 99.8% (1,542 of 1,545) of branches, 24 exclusions with reasons | `make coverage` |
| cover points of the test plan | every one hit | 61 of 61 | `make coverage` |
| formal proofs of commit and bank ownership (one antenna) and of the builder's readiness after its flip request (two antennas) | every property | 9 of 9 tasks pass, every property unbounded (k-induction at depths 6 to 12, abc pdr for the builder) | `make formal` |
| mutants | every one killed or proved equivalent, at most two waived | 45 rows: 37 killed by a testbench check, 6 proved equivalent, 2 waived (M16, M21), no survivor left | `make mutants`, `make equiv` |
| `.ci/run` on a clean clone with an empty HOME, 8 cores | 30 minutes and under 3 hours of CPU time | 73 min 6 s and 5.34 hours, with layouts on the same machine (miss, listed) | `.ci/run` |

PAPR and EVM are measured at the 737.28 Msps DAC output of the large
build, on one slot of 14 symbols, and the RTL output matches the model
bit for bit. The closed-loop figures come from the RTL DAC beats of the
running loop, put through the NumPy twin of the testbench PA, on the
256-QAM signal after a 50 MHz channel filter (the unfiltered test signal
itself leaks -41.6 dBc into the adjacent channel). The loop writes no
engine register, coefficient map or delay: it runs at the reset values,
with no refusal and no rollback, and every built LUT bank equals the
builder model bit for bit and every solve is within 1e-6 times the
condition number of `numpy.linalg.lstsq`. `make aclr-loop` adapts every
antenna of both builds. `test_loop_targets.py` checks the same targets on
every `make test` with one antenna a build, so that CI stays within its
time. Its figures before the matrix format changed were -58.8 dBc for
large antenna 0 with the first PA model and small antenna 1 with the
second. `make aclr` (the PA model alone) was run on this release. `make
papr` was run on the commit before this release's changes to the register
file's commit decode, the accumulator and the solver. None of these
touches the transmit path, and the run checks that the RTL's DAC stream
equals the model's. `make aclr-loop` was not run on this release or the
two before it, so its figures above come from RTL that has changed since
in the builder, the controller (claims and run settings taken at the
start of a run), the solver's comparison with a NaN threshold and its
reading of the matrix, the observation schedule, the capture buffer (a
macro-count parameter whose default keeps the design as it was) and the
accumulator's envelope shifts and matrix words. `test_loop_targets.py`
passed on this release in the final `.ci/run`.

The whole large-build top did not finish synthesis on this machine, so
`make synth` synthesizes each unit on its own at full size (large-build
parameters, per-antenna units once) from one `syn/config.mk` and
`syn/hdfe.sdc` with the OpenROAD flow's synthesis for ASAP7, and times
each netlist with OpenSTA at the slow corner against 2,712 ps, data pins
only, before placement. Bus ports get 40% of the period as maximum input
and output delay and stream, reset and timing ports 20%. The engine
register read path runs in one cycle from the APB address through the
read selects of `hdfe_adapt_regs` and `hdfe_apb_regs`, so the SDC splits
that cycle between them: the read data leaves `hdfe_adapt_regs` with 20%
of the period as output delay and reaches `hdfe_apb_regs` at 80%. The minimum
input delay is 5% of the period and the minimum output delay zero, with
the reasons in the SDC. `make synth` exits with an error while any unit
fails or does not finish. The figures below come from `make synth` runs
of one to eight units at a time (`SYN_UNITS`). The column "RTL" says
whether the run was made on this release's RTL of the unit or on an
earlier release whose RTL of that unit is unchanged. The whole `make synth` has not been run in
one go, so its wall time is not measured.

| unit | cells | area (um2) | worst setup slack (ps) | RTL | make target |
| --- | --- | --- | --- | --- | --- |
| hdfe_ne_accum (kept hierarchy, 68 lanes mapped once) | 1,216,840 | 148,970.9 | 1,237.0 | two releases before; its front end and write-back converter changed since (below) | `make synth` |
| hdfe_dpd_actuator (kept hierarchy, ABC area script; 25 macros) | 501,858 | 65,812.7 | 363.3 | this release | `make synth` |
| hdfe_align (kept hierarchy) | 293,817 | 37,300.2 | 808.7 | this release | `make synth` |
| hdfe_cfr_stage | 125,005 | 19,466.9 | 812.9 | unchanged since its run | `make synth` |
| hdfe_solver (7 macros) | 81,839 | 12,683.7 | 348.3 | release before; the matrix word conversion of `hdfe_solver_prep` was added since | `make synth` |
| hdfe_obs_capture (24 capture macros) | 62,736 | 73,860.2 | 245.7 | this release | `make synth` |
| hdfe_tx_output | 54,507 | 7,036.7 | 56.2 | unchanged since its run | `make synth` |
| hdfe_dpd_basis | 46,215 | 5,553.4 | 193.0 | this release | `make synth` |
| hdfe_lut_builder (3 macros) | 36,414 | 5,880.4 | 287.6 | this release | `make synth` |
| hdfe_apb_regs | 29,681 | 3,808.0 | 131.5 | this release, before its setup-phase registers were also loaded in reset | `make synth` |
| hdfe_polar_clip | 28,089 | 3,466.2 | 200.3 | unchanged since its run | `make synth` |
| hdfe_hb_interp | 14,308 | 1,896.9 | 1,319.5 | unchanged since its run | `make synth` |
| hdfe_axi_window | 12,376 | 1,682.5 | 351.1 | this release | `make synth` |
| hdfe_adapt_ctrl | 12,535 | 1,775.0 | 203.0 | this release | `make synth` |
| hdfe_obs_sched | 7,265 | 852.9 | 62.3 | this release | `make synth` |
| hdfe_commit_engine | 1,531 | 236.6 | 224.8 | this release, with the commit request path's split | `make synth` |
| hdfe_tx_ingress | 778 | 111.8 | 412.5 | unchanged since its run | `make synth` |

Two modules of this release's accumulator were synthesized on their own
with `make synth` (`SYN_UNITS`): `hdfe_ne_front` with the envelope shifts
(22,993 cells, 3,621.5 um2, +920.7 ps, from 22,663 cells and +1,209 ps
before) and the matrix word converter `hdfe_ne_mat_word` (2,594 cells,
398.0 um2, +1,155.1 ps). The whole accumulator and the solver were not
synthesized again, because their runs take 30 minutes and more and need
more memory than was free beside the layouts. The register file's commit
request now comes from registers loaded in the APB setup phase, and the
SDC splits the commit request path between the commit engine's flags
(out by 25% of the period), the register file's gating (to 50%) and the
commit engine's request inputs (from 50%), with the reason in the SDC.
Every unit in the table meets 2,712 ps. The glue modules (`hdfe_tx_path`,
`hdfe_adapt_engine` with its register block and matrix memory, and
`hdfe_top`) are not synthesized on their own.

Layout by `make pnr`, at 2,712 ps, each routed design timed at the WC
and BC corners (slack in ps, cells after layout without fill and tap
cells). `PNR_LAYOUTS` lists 20 layouts that cover every unit, whole where
it is under about 40,000 cells and otherwise as its repeated sub-unit or
with fewer lanes or macros. `make pnr` as a whole has not been run. The
rows below come from `make pnr` runs of one to six layouts at a time on
copies of the sources whose RTL and constraints of that unit equal this
release's, some continued from their last finished step after a stop,
and `syn/pnr_report.py` prints each row. The AXI window, the LUT lane and
the magnitude sub-unit were routed on the release before, whose RTL of
those units is unchanged.

| layout | size | cells | macros | area (um2) | utilization | setup WC | hold WC | setup BC | hold BC | state |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| hdfe_tx_ingress | whole | 910 | 0 | 129.1 | 47.0% | 321.6 | 47.1 | 445.2 | 51.1 | routed, 0 DRC |
| hdfe_commit_engine | whole | 1,703 | 0 | 260.9 | 44.8% | 162.8 | 23.8 | 374.9 | 51.9 | routed, 0 DRC |
| hdfe_adapt_ctrl_mem (of hdfe_adapt_engine) | whole | 1,378 | 0 | 178.9 | 52.6% | 188.9 | 27.9 | 380.2 | 47.0 | routed, 0 DRC |
| hdfe_obs_sched | whole | 7,413 | 0 | 884.8 | 41.8% | 23.0 | 58.5 | 307.6 | 44.1 | routed, 0 DRC |
| hdfe_adapt_ctrl | whole | 14,098 | 0 | 1,965.6 | 44.4% | 135.6 | 28.8 | 352.5 | 29.3 | routed, 0 DRC |
| hdfe_hb_interp | whole | 13,539 | 0 | 1,907.9 | 40.4% | 943.4 | 37.2 | 1,285.4 | 51.3 | routed, 0 DRC |
| hdfe_out_trim (of hdfe_tx_output) | sub-unit | 17,764 | 0 | 2,155.9 | 42.4% | 70.0 | 69.3 | 901.8 | 51.6 | routed, 0 DRC |
| hdfe_cfr_gen (one of a CFR stage's 8 pulse generators) | sub-unit | 10,991 | 0 | 1,451.3 | 41.1% | 94.9 | 39.3 | 325.1 | 50.8 | routed, 0 DRC |
| hdfe_ne_lane (one of the accumulator's 68 lanes) | sub-unit | 10,792 | 0 | 1,396.1 | 41.2% | 324.7 | 48.5 | 1,033.7 | 26.9 | routed, 0 DRC |
| hdfe_adapt_regs (of hdfe_adapt_engine) | whole | 13,982 | 0 | 1,804.9 | 35.2% | 32.7 | 29.3 | 548.9 | 57.3 | routed, 0 DRC |
| hdfe_align_corr (2 of the correlator's 16 lanes) | reduced | 16,980 | 0 | 2,172.8 | 40.5% | 959.5 | 53.0 | 1,465.9 | 47.3 | routed, 0 DRC |
| hdfe_solver_cmac (of hdfe_solver) | sub-unit | 23,968 | 0 | 3,419.4 | 41.5% | 392.6 | 51.7 | 1,075.4 | 25.0 | routed, 0 DRC |
| hdfe_polar_clip | whole | 26,989 | 0 | 3,481.0 | 40.3% | 217.5 | 36.2 | 987.7 | 49.2 | routed, 0 DRC |
| hdfe_axi_window | whole | 14,005 | 0 | 1,891.0 | 28.2% | 221.5 | 31.9 | 393.7 | 50.3 | routed, 0 DRC, release before |
| hdfe_dpd_lut_lane (one of the actuator's 24 LUT lanes) | sub-unit | 11,741 | 1 | 1,788.7 | 41.2% | 1,077.3 | 8.9 | 1,330.5 | 37.5 | routed, 0 DRC, release before |
| hdfe_dpd_mag (of hdfe_dpd_basis) | sub-unit | 6,644 | 0 | 863.4 | 40.4% | 319.2 | 96.0 | 1,036.0 | 48.2 | routed, 0 DRC, release before |

The other layouts did not finish. The table gives the cells after
synthesis and the worst WC slack after the last step that finished.

| layout | size | cells | macros | last step finished | setup WC | why it stopped |
| --- | --- | --- | --- | --- | --- | --- |
| hdfe_apb_regs | whole | 30,124 | 0 | global route | -0.3 | stopped in detailed route to free memory; the worst path runs from the bus ports to `req_valid` and the shadow-to-active copy |
| hdfe_lut_builder | whole | 36,414 | 3 | clock tree | 43.9 | not continued, no memory for it |
| hdfe_adapt_mat (of hdfe_adapt_engine) | whole | 25,089 | 8 | clock tree | 435.7 | not continued, no memory for it |
| hdfe_obs_capbuf (2 of the 8 macros of each signal, of hdfe_obs_capture) | reduced | 14,967 | 6 | detailed placement | 512.2 | the clock tree step stops at the resizer's buffer limit after 4,246 hold buffers, with -229.0 ps hold left at the macros' write-data pins and at the registers fed from the bus ports |

## Known issues

| issue | reason |
| --- | --- |
| Layout is incomplete. 15 of the 20 layouts of `make pnr` are routed with no unrouted net, no router DRC violation and positive setup and hold slack at both corners, and the others did not finish (tables above), so the polar clip, the LUT builder, the matrix memory, the register file and the capture buffer have no routed layout. `make pnr` as a whole has not been run, and it fails while a layout in `PNR_LAYOUTS` does not finish. This was the third attempt at most of them, so they are listed as misses. | A detailed route here needs about 1.2 GB plus 0.25 GB for every 1,000 cells, so at most three or four of the larger layouts fit in the machine's 23 GB beside a regression, and a route of 10,000 to 24,000 cells took 75 to 210 minutes with other jobs on the same 8 cores. The kernel killed the polar clip's route once for memory, and the register file's and the polar clip's routes were stopped to keep memory for the others and for the final `.ci/run`. The engine registers' read path (-210.7 ps after the clock tree before) now has its cycle split between the two register blocks in the SDC, as it runs at the top level, and the engine registers route with 32.7 ps. The register file keeps -0.3 ps after global route. The capture buffer's clock tree step fails on hold, not setup. Its minimum input delay of 5% of the period (136 ps) does not cover the clock tree latency at the six macros' clock pins and the input registers, and the resizer stops at its buffer limit. The SDC does not yet model that latency (for example with a source latency or a larger minimum input delay for the capture ports). |
| The gate-level test of the top is a single test at the smallest parameter set, the adaptation engine stays idle in it, and the whole netlist is simulated only as a copy with its combinational cells written as assignments. | Icarus needed about 11 GB to compile the netlist of the release before with a vendor model instance for every cell and stopped at the 8 GiB limit, because the cost lies in each cell instance and net. Compact cell models with one assignment per output saved only about 3%. `make gate` therefore compiles a copy in which every combinational cell is the shortest expression that matches its vendor model on every input of 0, 1 and X, which takes 6.2 GiB for the 1,457,434 cells, and the same target checks each of those expressions against the vendor model. Mapping with ABC gives no smaller netlist to fall back on, because the flow's area script ran out of memory at 8.8 GB on the accumulator's basis and a plain liberty mapping of that module took 3.5 GB and doubled its cells against the generic gates. The engine's 888,146 cells are simulated out of reset and idle, not while the engine learns. `make gate-engine-rtl` covers the other 569,288 cells with the vendor models themselves. From cycle 1,073 the RTL leaves the DAC data unknown, because an idle CFR generator multiplies its unreset excess register by a zero tap, which Verilog makes unknown although the product is zero in hardware. The netlist computes known values there, and the second RTL run of `make gate-rtl` gives those registers known values and finds every valid DAC sample known. `make gate-units` passes on the netlists of seven units. |
| Synthesis of the alignment unit takes about 60 minutes on a loaded machine, at `make synth`'s limit for it, and the accumulator and actuator 28 to 54 minutes. | Flattened, ABC does not finish them. Kept hierarchical, the actuator is mapped with ABC's area script, which makes its lanes about 1.4 times larger. |
| Before placement 888 pins of the accumulator (13 in each of its 68 lanes) exceed the 320 ps slew limit at 878.7 ps. | They are driven by the per-lane control registers, and the netlist is not buffered before placement. Setup slack is 1,237.0 ps with no endpoint within 10% of the period. |
| `hdfe_align.v` has about 620 lines of logic, just past the split point. | The equivalence proof of M33 names its peak registers, and the file was left whole. |
| `.ci/run` misses its targets of 30 minutes on 8 cores and 3 hours of CPU time, and at 5.3 hours of CPU time a 2-core machine would need over 2 hours. | The last whole `.ci/run`, on a clean clone with an empty HOME on this 8-core machine, took 73 min 6 s and 5.34 hours of CPU time (stage wall and CPU: setup 4 s and 4 s, lint 62 s and 63 s, test 3,651 s and 16,595 s with 822 passed and 1 expected failure, elab 73 s and 93 s, coverage 22 s and 22 s, formal 47 s and 76 s, mutants 527 s and 2,369 s with 8 jobs). Its mutant stage failed, because the capture buffer's new parameter had moved M08's line, and so it stopped before equiv. With M08's line corrected, `make mutants` and `make equiv` passed on a clean clone of the final commit (mutants 507 s and 2,313 CPU seconds, 37 killed by a testbench check, 6 proved equivalent, 2 waived; equiv 135 s, 6 rows proved). The other stages ran on the commit before, which differs only in that table row and in documents. Two layouts shared the machine during the run, which stretches both wall and CPU time. The release before took 71 min 12 s and 5.07 hours. The test stage grew with the top-level settings test (ten closed-loop runs, about 25 CPU minutes). Every Verilator build compiles through ccache and the mutant copies share one cache. The test stage is bound by the large-build top compile and the longest closed-loop runs after it. |
| An accumulation takes 212,834 cycles in the large build against about 210,000 in the requirements. | 13 passes of 16,256 samples need 211,328 cycles before fill and hand-over. |
| A run's settings written in the exact cycle the run starts, and a write between a run's rollback request and the rollback landing, are checked only in the controller's unit bench (`test_unit_adapt.py::test_adapt_settings`). | `test_loop_settings.py` writes `ADAPT_MARGIN`, `ADAPT_CEIL`, `ADAPT_LIMITS` bits 7:0 and `ENG_CTRL` during the alignment phase of a run in both builds and checks that the run keeps its values and the next run takes the new ones. Its writes come early in the run, so a design that took the setting at some cycle between the start and the write would pass it. Reaching the start cycle itself from the bus needs a cycle-placed action that the testbench does not have. |
| `ADAPT_MARGIN` resets to 4.0, a wide margin for rollback. | In the four-antenna run a good update raised the error power by a factor of 1.54, so 1.25 rolls back good work and 2.0 leaves 1.1 dB of headroom. |
| Three lines and three branches stay unhit in the final `.ci/run`: two lines and a branch of `hdfe_align_solve.v`, a case item of `hdfe_solver_prep.v`, a branch of `hdfe_ne_accum.v` and an ingress fill state. | Three ranges of `doc/alignment.rst` cannot be reached with its own arithmetic: the clamp of the first fractional lag (its quotient never exceeds 32,768 in magnitude), an inverse-gain shift above 32 (at most 29 with 16-bit samples) and a zero W at a gain solve after a nonzero correlation peak. The other points were not traced to a range of the specification. None is excluded, so they count against the coverage figure. |
| Halt reason 5 (rollback to a bank that is no longer a valid target) cannot be reached from the ports. | Only engine flips change the bank while the engine owns it, and disabling adaptation returns the iteration to idle. `test_loop_halts.py::test_bank_changed_while_disabled` checks the specified outcome instead, and its line is excluded from coverage with this reason. |
| Matrix window reads sustain one beat every two cycles. | The matrix memory's read port is shared with the engine. |
| The write mask of the 1R1W macro is tied high. | The PDK does not state its polarity or the read-during-write behaviour. |
| The LUT bus port serves one request at a time, about 8 cycles a 16-byte write. | Loading is not throughput-critical. |
| The DR-1 tests keep the bus busy through a token's flight but do not write in every single cycle. | The window refuses LUT beats at about 16 beats in 38 cycles. The formal proofs of `make formal` cover every cycle for one antenna. |
| The formal proof of the LUT port assumes that a flip takes at least 15 cycles from its landing to the actuator, and every proof assumes that the time count never wraps. | The path from the commit engine to the actuator is hundreds of cycles long, and a 64-bit count of 368.64 MHz cycles wraps after about 1,600 years. |
| The bank claim's end by the engine reset before the flip request is reached only by the controller's unit bench (`test_unit_adapt.py::test_adapt_claim`), and the top-level refusal of a waiting flip by a software commit on the same sample (`test_loop_dr.py::test_dr3_claim_through_flip`) does not read the claim bit. The iteration state after a flip that lands once an engine reset has cleared its iteration (state 0 in `doc/adaptation.rst`) is not checked by a test. | `test_loop_idle_ant.py` ends a waiting flip's claim by its landing, a path reset and a disable, and keeps it through an engine reset, in both builds. An engine reset in the held antenna's build would add a round of captures to runs that are already among the longest of `make test`. `doc/adaptation.rst` does not say whether that landing moves the antenna to state 2, and the runs read state 0. A refusal because the epoch or live bank moved is not told apart from one because a software commit landed on the same sample. |
| An idle-antenna run has room for one round of captures more than its actions need in round robin, so a build of the held antenna that fails twice (a refused solve or a rollback) ends the run with an action not taken, and a rollback of another antenna while the flip waits fails the wait checks. | The loop at reset values has neither refusals nor rollbacks (`test_loop_targets.py`), and a capture step simulates about 330,000 cycles. Each run refuses every solve of its first step after the hold, so its captures are taken again on the next antennas and the later steps shift. |
| A path reset's clearing of the tap idle count cannot be seen at the ports. | The path leaves reset muted, and the tap beats that follow clear the count anyway. `test_unit_obs.py::test_obs_tap_idle` checks it in the unit bench. |
| The observation schedule grew by 781 cells (45 flip-flops) with the idle-tap counts, and its worst setup slack fell from 100.7 to 62.3 ps on a path the change did not touch. | The four 11-bit counters should need fewer cells. The cause was not found. |
| Four outputs of the register file (`ovp_clear`, `meter_ready_clear`, `meter_overrun_clear` and `eng_reg_sel`) are still decoded from the APB pins in the access cycle, and the shadow-to-active copy `land_copy` reaches the register file from the commit engine's 64-bit time compare in the same cycle. | With 40% of the period as input and as output delay, the register file gets 20% for the first four, and they are its worst paths in `make synth` (+131.5 to +173.6 ps). The unit budgets of `land_copy` (704 ps of logic in the commit engine at synthesis, then the register file's copy into `active_reg`) add up to more than one cycle, so a top-level path may fail although both units meet their own constraints. Neither was changed. |
| The unit SDC counts input delays from the ideal clock edge while each layout's registers capture on the propagated clock, so the setup checks of input paths are optimistic by the capturing register's clock insertion delay (250 to 480 ps in the capture buffer's layout). | The capture buffer's minimum input delay includes 240 ps for the launching register's insertion delay, below the earliest register clock of its own layout, because its hold repair ran out of buffers without it. The other units keep the plain 5% minimum. A virtual I/O clock with the expected latency would be consistent for both checks, but the flow makes every clock propagated. |
| The capture buffer's layout passes the clock tree step and global route but has not been routed in detail, and it has 40 max-slew violations after global route (worst 508 ps against 320 ps), which `syn/pnr_report.py` does not check. | Its macros' clocks arrive 100 to 150 ps after its registers' at the BC corner, and 1,764 hold buffers pay for it. Its detailed route passed 11.9 GB and was stopped to keep memory for the final `.ci/run` and the other layouts. |
| The solver rounds every Gram and cross entry to FP32 as it reads it, so an on-chip solve without loading (`ADAPT_DELTA` 0) does not gain from the block words. | On 16 requantized copies of the first closed-loop capture the unloaded FP32 solve loses 0.16 to 28.0 dB (large) and 0.03 to 1.96 dB (small) against float64. With `ADAPT_DELTA` at 1e-6 or 1e-5 it stays within 0.02 dB of the loaded float64 fit. The block words serve the software solve of the matrix-only mode. |
| The solver bench no longer feeds infinite or NaN Gram and cross entries. | The block words cannot hold them. Words whose rounding to FP32 overflows take their place and refuse with reason 4, and the energy entry, still FP32, keeps its NaN and infinity cases. |
| `doc/solver.rst`'s condition-check table was measured with FP32 entries and powers without shifts. | Its modulated row was measured again with the block words (smallest p_i / eps 21.86 and 35.12, margins 2.7 and 4.4), the tone and copy rows were not. |
| The leading-zero count of `hdfe_ne_fp32` appears again in `hdfe_ne_mat_word`. | The two converters were kept apart to keep the change small. A shared include like `hdfe_merge.vh` would serve both. |
| The order in which `make test` hands out tests comes from a fixed table of durations in `dv/tests/conftest.py`, measured once. | As tests change, the order gets worse but never wrong. |
| Only 16 mutant rows were drawn for the engine and protection units. | Their 8,700 lines would warrant about 32 at the density of the first table. The draw was held at 16 to keep the mutant run inside the CI time. |
