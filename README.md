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
| `doc/` | specification (`interface.rst`), design, datapath arithmetic, review, verification, sign-off (`signoff.rst`) |
| `sw/` | C register header, generated from `rtl/include/hdfe_defs.vh` by `sw/gen_regs.py` |
| `syn/` | elaboration script, synthesis configuration, SDC and report reader |

## Test command

```
make test
```

| command | what it does |
| --- | --- |
| `make lint` | Verilator and slang on both builds |
| `make test` | every unit and top-level test once, with line, branch and cover-point counters |
| `make elab` | checks the elaborated design for latches, loops and driver faults |
| `make coverage` | merges what `make test` recorded, fails below 90% of lines or branches or on a cover point never hit |
| `make formal` | SymbiYosys proofs of the commit engine, the bank ownership logic and the LUT builder's readiness |
| `make mutants` | runs the mutant table |
| `make equiv` | repeats the equivalence proofs of the mutants that survive |
| `make ci` | lint, test, elab, coverage, formal, mutants and equiv |
| `.ci/run` | installs `dv/requirements.txt` and ccache where missing, runs the stages of `make ci` and prints the wall and CPU time of each and in all |
| `make papr` | PAPR and EVM of the RTL output |
| `make aclr` | ACLR of the testbench PA model alone |
| `make aclr-loop` | the closed loop in RTL, every antenna of both builds |
| `make synth` | synthesizes each unit with the OpenROAD flow and times the netlist with OpenSTA |
| `make pnr` | lays out each unit in `PNR_LAYOUTS` and times it at the WC and BC corners, outside CI |
| `make gate-synth` | gate-level netlist of the top at the smallest parameter set |
| `make gate-rtl`, `make gate` | the gate-level testbench on the RTL, then on the netlist, traces compared |
| `make gate-engine-rtl` | the same on the netlist with the adaptation engine as RTL |
| `make gate-units` | unit netlists of `GATE_UNIT_LAYOUTS` out of reset from X |
| `make regs` | writes `sw/hdfe_regs.h` from `rtl/include/hdfe_defs.vh` |

Verilator, slang, Yosys, SymbiYosys with yices, eqy, OpenSTA and the
OpenROAD flow's ASAP7 platform (for the macro views that `make elab`
reads) must be on the machine. The gate-level targets also need Yosys
with the slang plugin, Icarus Verilog and GNU time. The synthesis, layout
and gate-level methods, their results and the CI stages are given in
[`doc/signoff.rst`](doc/signoff.rst).

## Features that work

- Four-antenna (large) and two-antenna (small) builds of one top. Each
  path takes one sample a clock with no bubbles at a fixed latency of 443
  input samples, and counts stalls and input gaps.
- Shadow and active settings groups, committed at a time tag, at the next
  start of symbol or at the next accepted sample. Past tags and
  time-count jumps are rejected and flagged, one commit may be pending or
  in flight, and every commit is all or nothing on one sample.
- LUT bank flips owned by software or by the adaptation engine, with the
  engine's own request slot in the commit engine. A bus write to a LUT
  bank and a flip exclude each other, so the bank that the actuator reads
  is never written.
- Two CFR stages with eight pulse generators each, double-buffered pulse
  banks and a miss counter, a 23-tap halfband interpolator, a polar clip
  that never exceeds its ceiling, and a 12-LUT (small build 8) actuator
  with linear interpolation and leading and lagging cross terms.
- Output trim, mute and unmute ramps and egress with backpressure. An
  overpower shutdown ramps the output to exactly zero within 64 samples
  and holds it there until software clears the fault and commits an
  unmute. Per-antenna power meters (mean and peak) have eight CCDF
  counters and coherent snapshots.
- Round-robin observation with settle time and TDD pattern alignment, and
  16,384-sample captures of x, u and y with tags and discard reasons, on
  downlink symbols labelled by the slot their samples belong to. An
  antenna whose stream has stopped for 1,024 cycles leaves the schedule
  until its samples flow again. A slot strobe that comes too often for the
  label queue is flagged (status bit and interrupt), and no capture
  overlapping it is kept.
- Adaptation engine with alignment (integer lag over 64 lags, parabolic
  fraction refined by two least-squares delay-gradient steps, Farrow
  filter, gain, phase and error power), an output-stationary
  normal-equation accumulator with 64 lanes (32 in the small build) in
  wide fixed point, with a block exponent and a shift for each envelope
  power and its sums rounded to complex block words (a shared exponent and
  two 28-bit mantissas), an FP32 complex Cholesky solver with a loaded
  condition check and diagonal loading, a LUT builder with damping against
  the live set, and a controller with evaluation, rollback and halts. The
  loop closes from the register reset values.
- Each antenna keeps its own claim on its idle bank until its flip has
  landed or been refused, and the shared builder is free for the next
  antenna from its flip request, so a flip that waits on a stopped stream
  holds up only its own antenna.
- The Gram matrix, cross vector and coefficients are readable through the
  AXI4 window, with a status word that tells a coherent coefficient set
  from one cut short by an abort, and a matrix-only mode leaves the solve
  to software. The matrix is precise enough for software to solve it
  without loading: on the closed-loop captures of `test_eng_accum.py` the
  fit loses 0.22 dB (large) and 0.09 dB (small) against float64 least
  squares on the same stream.
- APB4 register file (every access takes exactly one wait state, and a
  commit request is decoded from the access's setup phase) and a 128-bit
  AXI4 window with the ownership rules of `doc/interface.rst`.

## Release state

This version is not a release. It has every feature of the requirements,
and no known data corruption or hang. It passes lint, test, elab,
coverage, formal, mutants and equiv in `.ci/run`, and it meets the PAPR,
EVM, ACLR (uncorrected and after five iterations in both builds) and
latency targets on its own RTL. Every unit of `make synth` meets 2,712 ps
at the slow corner, and the gate-level test passes on the whole netlist of
the top. It is held back by the layout: 17 of the 20 layouts of `make pnr`
are routed clean, the LUT builder fails hold at the BC corner by 11.7 ps,
the register file's and the capture buffer's detailed routes did not
finish, and `make pnr` has not run as a whole. `.ci/run` also misses its
CPU-time target. The known issues list every open point, and
[`doc/signoff.rst`](doc/signoff.rst) gives the synthesis, layout,
gate-level and CI figures.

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
| line and branch coverage of the RTL, both builds, unit and top-level tests | 90% each | 99.8% (1,448 of 1,451 points) of lines and 99.8% (1,578 of 1,581) of branches, 24 exclusions with reasons | `make coverage` |
| cover points of the test plan | every one hit | 61 of 61 | `make coverage` |
| clock at the slow corner | 368.64 MHz (2,712 ps) | every unit of `make synth` meets 2,712 ps before placement (worst setup slack +56.2 ps, `hdfe_tx_output`). 17 of the 20 layouts are routed with positive setup and hold slack at the WC and BC corners, the LUT builder fails BC hold by 11.7 ps, two layouts did not finish, and the whole large-build top has no layout (listed) | `make synth`, `make pnr` |
| formal proofs of commit and bank ownership (one antenna) and of the builder's readiness after its flip request (two antennas) | every property | 9 of 9 tasks pass, every property unbounded (k-induction at depths 6 to 12, abc pdr for the builder) | `make formal` |
| mutants | every one killed or proved equivalent, at most two waived | 45 rows: 37 killed by a testbench check, 6 proved equivalent, 2 waived (M16, M21), no survivor left | `make mutants`, `make equiv` |
| `.ci/run` on a clean clone with an empty HOME, 8 cores | 30 minutes and under 3 hours of CPU time | 29 min 41 s and 3.47 hours (CPU time missed, listed) | `.ci/run` |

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
time. `make papr`, `make aclr` and `make aclr-loop` were run on this
release's RTL, and their figures above are from those runs (`make papr`
3 min 42 s, the RTL DAC stream identical to the model's).

## Known issues

| issue | reason |
| --- | --- |
| Layout is incomplete. 17 of the 20 layouts of `make pnr` are routed with no unrouted net, no router DRC violation and positive setup and hold slack at both corners. The LUT builder is routed with no DRC violation but fails hold at the BC corner by 11.7 ps, and the register file and the capture buffer have no detailed route (`doc/signoff.rst`). Three routed layouts predate a change of their unit's RTL or constraints in this release (the commit engine, the observation schedule and the engine registers), and `make pnr` as a whole has not been run. This was the third or fourth attempt at the three, so they are listed as misses. | A detailed route took 9.8 GB for the matrix memory, 12.9 GB for the LUT builder and more than 22 GB for the register file, whose core is enlarged for its 7,390 pins, so the routes ran one at a time in the machine's 23 GB. The register file's route was stopped at 22 GB after global route at +33.2 ps. The LUT builder's failing path runs from a register to a macro's write address, whose clock arrives 24 ps later against a 50 ps hold time, and no hold margin or BC hold repair was tried. The capture buffer's route passed 11.9 GB on the release before and was not run again. |
| The gate-level test of the top is a single test at the smallest parameter set, the adaptation engine stays idle in it, and the whole netlist is simulated only as a copy with its combinational cells written as assignments. | Icarus needed about 11 GB to compile the netlist with a vendor model instance for every cell (release before) and stopped at the 8 GiB limit, because the cost lies in each cell instance and net. `make gate` therefore compiles a copy in which every combinational cell is the shortest expression that matches its vendor model on every input of 0, 1 and X (6.5 GB for the 1,456,982 cells), and the same target checks each expression against the vendor model. The engine's cells are simulated out of reset and idle, not while the engine learns. `make gate-engine-rtl` covers the other cells with the vendor models themselves, on the commit before the register file's last change. The RTL run leaves DAC data unknown from cycle 1,073, because an idle CFR generator multiplies its unreset excess register by a zero tap, and the second run of `make gate-rtl` with those registers known finds every valid DAC sample known (`doc/signoff.rst`). |
| Synthesis of the alignment unit took 26 minutes and the accumulator 23 minutes in the last whole `make synth`, against limits of 60 minutes, and took up to 60 minutes on a more loaded machine before. | Flattened, ABC does not finish them. Kept hierarchical, the actuator is mapped with ABC's area script, which makes its lanes about 1.4 times larger. |
| Before placement 888 pins of the accumulator (13 in each of its 68 lanes) exceed the 320 ps slew limit at 878.7 ps. | They are driven by the per-lane control registers, and the netlist is not buffered before placement. Setup slack is 1,186.0 ps with no endpoint within 10% of the period. |
| `hdfe_align.v` has about 620 lines of logic, just past the split point. | The equivalence proof of M33 names its peak registers, and the file was left whole. |
| `.ci/run` misses its target of 3 hours of CPU time, and a 2-core machine would need nearly 2 hours. | The last whole run on a clean clone with an empty HOME on this 8-core machine took 29 min 41 s and 3.47 hours of CPU time, with nothing else running (`doc/signoff.rst`). The test stage takes 11,094 of the 12,497 CPU seconds, and line and branch instrumentation doubles the time of a top-level simulation. Running the long closed-loop tests on uninstrumented builds would save an estimated several thousand CPU seconds, but only if a run's coverage data shows they hit no point that no other test hits, which was not measured. |
| An accumulation takes 212,834 cycles in the large build against about 210,000 in the requirements. | 13 passes of 16,256 samples need 211,328 cycles before fill and hand-over. |
| A run's settings written in the exact cycle the run starts are checked only in the controller's unit bench (`test_unit_adapt.py::test_adapt_settings`). | `test_loop_settings.py` writes `ADAPT_MARGIN`, `ADAPT_CEIL`, `ADAPT_LIMITS` bits 7:0 and `ENG_CTRL` early in the alignment of a run, in the last cycle of the alignment or the accumulation, and while a rollback waits to land, in both builds. The testbench places its writes from events it can observe and has no way to reach the start cycle itself from the bus. |
| `ADAPT_MARGIN` resets to 4.0, a wide margin for rollback. | In the four-antenna run a good update raised the error power by a factor of 1.54, so 1.25 rolls back good work and 2.0 leaves 1.1 dB of headroom. |
| Three lines and three branches stay unhit in the final `.ci/run`: two lines and a branch of `hdfe_align_solve.v`, a case item of `hdfe_solver_prep.v`, a branch of `hdfe_ne_accum.v` and an ingress fill state. | Three ranges of `doc/alignment.rst` cannot be reached with its own arithmetic: the clamp of the first fractional lag (its quotient never exceeds 32,768 in magnitude), an inverse-gain shift above 32 (at most 29 with 16-bit samples) and a zero W at a gain solve after a nonzero correlation peak. The other points were not traced to a range of the specification. None is excluded, so they count against the coverage figure. |
| Halt reason 5 (rollback to a bank that is no longer a valid target) cannot be reached from the ports. | Only engine flips change the bank while the engine owns it, and disabling adaptation returns the iteration to idle. `test_loop_halts.py::test_bank_changed_while_disabled` checks the specified outcome instead, and its line is excluded from coverage with this reason. |
| Matrix window reads sustain one beat every two cycles. | The matrix memory's read port is shared with the engine. |
| The write mask of the 1R1W macro is tied high. | The PDK does not state its polarity or the read-during-write behaviour. |
| The LUT bus port serves one request at a time, about 8 cycles a 16-byte write. | Loading is not throughput-critical. |
| The DR-1 tests keep the bus busy through a token's flight but do not write in every single cycle. | The window refuses LUT beats at about 16 beats in 38 cycles. The formal proofs of `make formal` cover every cycle for one antenna. |
| The formal proof of the LUT port assumes that a flip takes at least 15 cycles from its landing to the actuator, and every proof assumes that the time count never wraps. | The path from the commit engine to the actuator is hundreds of cycles long, and a 64-bit count of 368.64 MHz cycles wraps after about 1,600 years. |
| The top-level refusal of a waiting flip by a software commit on the same sample (`test_loop_dr.py::test_dr3_claim_through_flip`) does not read the claim bit, and `test_loop_idle_ant.py::test_idle_engine_reset` does not read the iteration state after the kept flip lands. | `test_loop_engine_reset.py` checks the claim's end by an engine reset during the build and, with the flip held pending through the reset, the landing that leaves the antenna in state 0 without an evaluation, in both builds. A refusal because the epoch or live bank moved is not told apart from one because a software commit landed on the same sample. |
| An idle-antenna run has room for one round of captures more than its actions need in round robin, so a build of the held antenna that fails twice (a refused solve or a rollback) ends the run with an action not taken, and a rollback of another antenna while the flip waits fails the wait checks. | The loop at reset values has neither refusals nor rollbacks (`test_loop_targets.py`), and a capture step simulates about 330,000 cycles. Each run refuses every solve of its first step after the hold, so its captures are taken again on the next antennas and the later steps shift. |
| A path reset's clearing of the tap idle count cannot be seen at the ports. | The path leaves reset muted, and the tap beats that follow clear the count anyway. `test_unit_obs.py::test_obs_tap_idle` checks it in the unit bench. |
| The unit SDC counts input delays from the ideal clock edge while each layout's registers capture on the propagated clock, so the setup checks of input paths are optimistic by the capturing register's clock insertion delay (250 to 480 ps in the capture buffer's layout). | The capture buffer's minimum input delay includes 240 ps for the launching register's insertion delay, because its hold repair ran out of buffers without it, and the other units keep the plain 5%. The flow makes every clock propagated, so a virtual I/O clock is not used. |
| The capture buffer's layout passes the clock tree step and global route but has not been routed in detail, and it has 40 max-slew violations after global route (worst 508 ps against 320 ps), which `syn/pnr_report.py` does not check. | Its macros' clocks arrive 100 to 150 ps after its registers' at the BC corner, and 1,764 hold buffers pay for it. Its detailed route passed 11.9 GB and was stopped to keep memory for the final `.ci/run` and the other layouts. |
| The solver rounds every Gram and cross entry to FP32 as it reads it, so an on-chip solve without loading (`ADAPT_DELTA` 0) does not gain from the block words. | On 16 requantized copies of the first closed-loop capture the unloaded FP32 solve loses 0.16 to 28.0 dB (large) and 0.03 to 1.96 dB (small) against float64. With `ADAPT_DELTA` at 1e-6 or 1e-5 it stays within 0.02 dB of the loaded float64 fit. The block words serve the software solve of the matrix-only mode. |
| The solver bench no longer feeds infinite or NaN Gram and cross entries. | The block words cannot hold them. Words whose rounding to FP32 overflows take their place and refuse with reason 4, and the energy entry, still FP32, keeps its NaN and infinity cases. |
| The condition check refuses a constant-envelope tone only by a factor of 1.08 at its first failing pivot, and a copied function by a margin of 2.8. | In the FP32 model of the check on the block-word matrices, a tone's pivot 1 reaches 7.43 eps against `ADAPT_PIVOT` 3e-6 (8 eps) at an rms level of 0.1 with the second PA model, and its later pivots fall to 1.2 to 3.3 eps, so the tone is still refused there if pivot 1 passes. A scaled, rotated copy of another function reaches 2.83 eps. Healthy captures keep margins of 2.7 (K = 40) and 4.4 (K = 24) (`doc/solver.rst`, `test_unit_solver.py::test_solver_check_margins`). |
| The order in which `make test` hands out tests comes from a fixed table of durations in `dv/tests/conftest.py`, measured once. | As tests change, the order gets worse but never wrong. |
| Only 16 mutant rows were drawn for the engine and protection units. | Their 8,700 lines would warrant about 32 at the density of the first table. The draw was held at 16 to keep the mutant run inside the CI time. |

The full reasons of the synthesis, layout, gate-level and CI issues are
given in [`doc/signoff.rst`](doc/signoff.rst).
