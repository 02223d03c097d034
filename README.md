# Humenne-DFE

Humenne-DFE is a transmit digital front end for 5G NR radio units, with
two-stage CFR, 2x interpolation and a LUT predistorter that adapts on chip.
Each antenna path runs from composite baseband at 368.64 Msps to the DAC
transport at 737.28 Msps, and one observation input, capture buffer and
adaptation engine serve all antennas. The RTL (`rtl/hdfe.f`) is
Verilog-2005 for one 368.64 MHz clock with bound SystemVerilog checkers
(`rtl/check/check.f`), and the
[Humenne-DFE interface specification](doc/interface.rst) specifies its
ports and registers.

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

| parameter of `hdfe_top` | large build | small build |
| --- | --- | --- |
| antennas (`NUM_ANT`) | 4 | 2 |
| LUTs per antenna (`NUM_LUT`) | 12 | 8 |
| coefficients per antenna (`NUM_COEF`) | 40 | 24 |
| Gram lanes (`NUM_LANES`) | 64 | 32 |

## Features

- 200 MHz of instantaneous bandwidth: composite baseband at 368.64 Msps
  in (16-bit I and Q, one sample a beat, start-of-symbol flag) and
  737.28 Msps out to the DAC transport (two samples a beat), on one
  368.64 MHz clock. A 64-bit time count and a slot strobe come from the
  radio's timing unit.
- Each path takes one sample a clock without bubbles at a fixed latency. A
  commit lands all or nothing on one sample, at a time tag, the next symbol
  start or the next accepted sample, and a past tag is rejected and flagged.
- LUT bank flips are owned by software or by the adaptation engine, land on
  an even-sample boundary, and the bank that the actuator reads is never
  written.
- Two CFR stages of eight pulse generators each, with pulses of up to 256
  taps in double-buffered memories, feed a 23-tap halfband interpolator, a
  polar clip that never exceeds its ceiling and an actuator of 12 (small
  build 8) magnitude-indexed LUTs of 64 entries with linear interpolation
  and lagging and leading cross terms.
- The output stage has trim, ramps, power meters with CCDF counters and an
  overpower shutdown to exactly zero within 64 samples.
- Round-robin observation captures 16,384 samples of x, u and y on downlink
  symbols, blanks the switch settle time, and tags each capture with the
  live bank and its discard reason.
- The adaptation engine aligns each capture, accumulates the normal
  equations in block-exponent fixed point, solves them in FP32 with a
  condition check and diagonal loading, and builds the idle bank damped
  against the live one. It evaluates every update, rolls back or halts, and
  closes the loop from the reset values. A matrix-only mode leaves the solve
  to software.

## Build and test

The test command is `make test`. The targets below need Verilator, slang,
Yosys, SymbiYosys with yices, eqy, OpenSTA and the ASAP7 platform of the
OpenROAD flow (`FLOW_HOME`), and the gate-level targets also need Yosys
with the slang plugin, Icarus Verilog and GNU time.

| command | what it does |
| --- | --- |
| `make lint`, `make elab` | Verilator and slang on both builds, and a Yosys check of the elaborated design for latches, loops and driver faults |
| `make test` | every unit and top-level test once, with cover-point counters, and line and branch counters on the unit benches and the three top-level tests of `LINE_TESTS` (`dv/tests/conftest.py`) |
| `make coverage` | merges what `make test` recorded, fails below 90% of lines or branches or on a cover point never hit |
| `make formal`, `make mutants`, `make equiv` | SymbiYosys proofs of the commit engine, the bank ownership and the LUT builder's readiness, the mutant table, and the equivalence proofs of the mutants that survive |
| `make ci`, `.ci/run` | lint, test, elab, coverage, formal, mutants and equiv. `.ci/run` also installs `dv/requirements.txt` and ccache where missing and prints the wall and CPU time of each stage |
| `make papr`, `make aclr`, `make aclr-loop` | PAPR and EVM of the RTL output, ACLR of the testbench PA alone, and the closed loop in RTL on every antenna of both builds |
| `make synth` | synthesizes each unit alone at full size, because the whole top does not finish synthesis on this machine, and times it with OpenSTA |
| `make sta-top` | times the paths between units on the netlist of `make gate-synth` at the slow corner, and fails on negative slack between units |
| `make pnr` | lays out each entry of `PNR_LAYOUTS` from one `syn/config.mk` and `syn/hdfe.sdc`, a unit whole below about 40,000 cells, the register file and the basis front end at the small build's size, and the other units one sub-module at a time, and times each at the WC and BC corners (outside CI) |
| `make gate-synth`, `make gate-rtl`, `make gate`, `make gate-engine-rtl`, `make gate-units` | netlist of the top at the smallest parameter set, the gate-level testbench on the RTL and then on the netlist with traces compared, the same with the adaptation engine as RTL, and the unit netlists of `GATE_UNIT_LAYOUTS` out of reset from X |
| `make regs` | writes `sw/hdfe_regs.h` from `rtl/include/hdfe_defs.vh` with `sw/gen_regs.py` |

## Results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| PAPR at 0.01% of the CCDF, 100 MHz 256-QAM OFDM, RTL output | 7.5 dB or less | 7.34 dB | `make papr` |
| EVM after CFR, same signal | 3.5% or less | 2.77% | `make papr` |
| ACLR at the output of the testbench PA (memory depth 4, odd and even orders to 7, noise at -60 dB), uncorrected, 100 MHz 256-QAM OFDM | near -32 dBc | -32.00 dBc | `make aclr` |
| ACLR at the PA output after five adaptation iterations, large build, antennas 0 to 3 (four PA models of that form), all adapting round robin at the reset values (CFR off), signal after a 50 MHz channel filter | better than -45 dBc | -58.5, -60.4, -60.2 and -57.4 dBc (from -32.4, -33.6, -32.9 and -32.8) | `make aclr-loop` |
| same, small build, antennas 0 and 1 (two PA models) | better than -45 dBc | -57.8 and -59.4 dBc (from -32.4 and -33.5) | `make aclr-loop` |
| end of a capture to the commit request (`ADAPT_LAT_MAX`, the engine's flip request), large build, K = 40 | under 368,640 cycles (1 ms) | 301,491 | `make aclr-loop` |
| same, small build, K = 24 | under 368,640 cycles (1 ms) | 227,640 | `make aclr-loop` |
| accumulation, large build (`ENG_ACC_CYC`, 13 passes) | about 210,000 cycles | 212,834, 1.3% over (listed) | `make test` (`test_eng_accum.py`) |
| accumulation, small build (10 passes) | | 163,401 | `make test` (`test_eng_accum.py`) |
| alignment, both builds | | 49,443 cycles | `make test` (`test_unit_align.py`) |
| fit of the matrix solved in float64 without loading, first closed-loop capture, against float64 least squares on the same stream | 1.0 dB or less (the test's limit) | 0.22 dB large, 0.09 dB small (1.45 and 0.63 dB with the FP32 entries before) | `make test` (`test_eng_accum.py`) |
| solver, K = 40 and K = 24 | | 33,735 and 10,903 cycles | `make test` (`test_unit_solver.py`) |
| alignment error power without noise, through the receiver model, gains 0.25 to 1.5 | -65 dB or less (Humenne-DFE alignment) | -66.0 to -68.2 dB | `make test` (`test_eng_model.py`) |
| condition check at reset values: captures accepted, degenerate cases refused | every one | 24 of 24 captures a build accepted, every tone, copy, collinear, empty and too-few case refused | `make test` (`test_unit_solver.py`) |
| input-to-DAC latency across every commit kind | fixed | 443 input samples | `make test` (`test_path_commits.py`) |
| line and branch coverage of the RTL, both builds, unit benches and the three top-level tests of `LINE_TESTS` | 90% each | 99.8% (1,448 of 1,451 points) of lines and 99.8% (1,580 of 1,583) of branches, 24 exclusions with reasons | `make coverage` |
| cover points of the test plan | every one hit | 61 of 61 | `make coverage` |
| clock at the slow corner, no negative setup or hold slack at the slow and fast corners | 368.64 MHz (2,712 ps) | every unit of `make synth` meets 2,712 ps at the slow corner before placement (worst setup slack +27.5 ps, `hdfe_tx_output`). Of the 46 layouts of `make pnr`, made from this version's sources, 44 are routed with positive setup and hold slack (worst +3.9 ps, the two-antenna register file `hdfe_apb_regs.small`, at WC) and no DRC, slew or capacitance violation at the WC and BC corners. `hdfe_solver_factor` (-469.7 ps, a port-to-port path) and `hdfe_solver_prep` (-2.4 ps) miss setup at WC (listed). Parts of six units are in no layout (listed). `make sta-top` times the paths between units on the gate-synth netlist (smallest parameter set, before placement, setup only, no paths from the reset sources) at +323.3 ps or better, apart from 13 port-only wires into the register file at down to -285.3 ps. The unit SDC counts input delays from the ideal clock, so input paths are optimistic by the capturing clock's insertion delay. The whole large-build top is neither synthesized nor laid out as one netlist (all listed) | `make synth`, `make pnr`, `make sta-top` |
| formal proofs of commit and bank ownership (one antenna) and of the builder's readiness after its flip request (two antennas) | every property | 9 of 9 tasks pass, every property unbounded (k-induction at depths 6 to 12, abc pdr for the builder) | `make formal` |
| mutants | 30 one-line RTL faults, half in control logic, each killed by a test or proved equivalent by eqy or mcy, at most two waived | 45 rows (22 in control logic): 37 killed by a testbench check, 6 proved equivalent (2 by eqy, 4 by SymbiYosys on a miter, listed), 2 waived (M16, M21), no survivor left | `make mutants`, `make equiv` |
| `.ci/run` on a clean clone with an empty HOME | about half an hour | missed (listed): 61 min 58 s and 3.36 h of CPU time on four cores (the default) for this version (commit 578606b), beside two to four layouts. On two cores (commit 78613b8, 126 fewer tests) 88 min 12 s and 2.47 h. Stages in Sign-off | `.ci/run` |

PAPR and EVM are taken at the 737.28 Msps DAC output of the large build
on one slot of 14 symbols, where the RTL matches the model bit for bit.
The closed-loop figures put the RTL DAC beats of the running loop through
the NumPy twin of the testbench PA, on the 256-QAM signal after a 50 MHz
channel filter (the unfiltered signal leaks -41.6 dBc into the adjacent
channel). The loop runs at the reset values, writes no engine register,
coefficient map or delay, and has no refusal or rollback.
`test_loop_targets.py` checks the same targets in `make test` on one
antenna a build. `make aclr-loop` (16 min 27 s with its testbench
builds), `make papr` and `make aclr` ran on the RTL of the version before
and were not run again. This version changes only what the path does in
the first cycle of a path reset, and `test_loop_targets.py` and the
bit-exact path tests passed on it in `make test`.

## Release state

This version is not a release. It has every feature of the requirements
and no known data corruption or hang, passes every stage of `.ci/run`
(commit 578606b, after which only layout settings and documents
changed), and meets the PAPR, EVM, ACLR, latency, coverage and mutant
targets. It is held back by `make pnr`, in which the layout of
`hdfe_solver_factor` misses setup on one port-to-port path and parts of
six units are in no layout, and by a CI time that misses the
requirements' half hour. The synthesis, layout, gate-level and CI
methods and results are given in [Sign-off](doc/signoff.rst), and every
open point is listed with its reason in
[Known issues](doc/known_issues.rst).

What was run on this version: `.ci/run` on four cores; `make synth` of
the four units whose RTL changed, the others on earlier commits with
the same RTL (Sign-off, Synthesis); and every layout of `make pnr`, with a final `make pnr`
that found each layout current. `make papr`, `make aclr` and
`make aclr-loop` ran on the version before. `make sta-top` and the
gate-level targets last ran on commit 9ba2614 and were not run again.
