# Humenne-DFE

Humenne-DFE is a transmit digital front end for 5G NR radio units. Each
antenna takes composite baseband at 368.64 Msps, passes it through two
peak-cancellation CFR stages, a 2x halfband interpolator, a polar clip and
a LUT-based predistortion actuator, and drives the DAC transport at
737.28 Msps, two samples a beat. One observation input and one capture
buffer are shared by all antennas. Every setting that affects samples is
changed through shadow and active register groups and lands on one known
sample. The RTL is Verilog-2005 for one 368.64 MHz clock, with
SystemVerilog checkers bound to it.

```
              APB4                          AXI4 (128-bit)
               |                                  |
        +--------------+                 +------------------+
        | hdfe_apb_regs|                 | hdfe_axi_window  |
        +--------------+                 +------------------+
          |  shadow/active groups          |  pulse, LUT and capture ports
        +--------------------+             |
        | hdfe_commit_engine | (one per antenna)
        +--------------------+             |
          | tokens                         |
 s_axis_tx[a] --> ingress --> CFR 1 --> CFR 2 --> halfband 2x --> polar clip
                                                                     |
 m_axis_dac[a] <-- output (trim, ramps) <-- LUT actuator <-- basis front end
                                                 | x, u taps
 s_axis_obs --> observation schedule and capture --> capture buffer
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
| `syn/` | elaboration script |

## Test command

```
make test
```

`make lint` runs Verilator and slang on both builds, `make elab` checks the
elaborated design for latches, loops and driver faults, and `make mutants`
runs the mutant table. `.ci/run` installs the Python packages in
`dv/requirements.txt` and runs lint, test, elab and mutants. Verilator,
slang, Yosys and the OpenROAD flow's ASAP7 platform (for the macro views
that `make elab` reads) must be on the machine.

## Features that work

- Four-antenna (large) and two-antenna (small) builds of one top, each
  path taking one sample a clock with no bubbles and a fixed latency of
  443 input samples, with stalls and input gaps counted.
- Shadow and active settings groups with commits at a time tag, at the
  next start of symbol or at the next accepted sample. Past tags and
  time-count jumps are rejected and flagged, one commit may be pending or
  in flight, and every commit is all or nothing on one sample.
- LUT bank flips owned by software or by the (not yet built) adaptation
  engine, with the engine's own request slot in the commit engine.
- Two CFR stages with eight pulse generators each, double-buffered pulse
  banks and a miss counter, a 23-tap halfband interpolator, a polar clip
  that never exceeds its ceiling, and a 12-LUT (small build 8) actuator
  with linear interpolation and leading and lagging cross terms.
- Output trim, mute and unmute ramps, and egress with backpressure.
- Round-robin observation with settle time, TDD pattern alignment, and
  16,384-sample captures of x, u and y with tags and discard reasons.
- APB4 register file and a 128-bit AXI4 window with the ownership rules of
  `doc/interface.rst`.

## Results

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| PAPR at 0.01% of the CCDF, 100 MHz 256-QAM OFDM, RTL output | 7.5 dB or less | 7.34 dB | `make papr` |
| EVM after CFR, same signal | 3.5% or less | 2.77% | `make papr` |
| ACLR of the testbench PA, uncorrected | near -32 dBc | -32.0 dBc | `make aclr` |

PAPR and EVM are measured at the 737.28 Msps DAC output of the large
build, on one slot of 14 symbols, and the RTL output matches the model
bit for bit. No synthesis, timing or layout has been run, so no clock or
area figure is claimed.

## Known issues

| issue | reason |
| --- | --- |
| The adaptation engine (alignment, accumulator, solver, LUT builder and controller) is not built. | Later work. The engine flip slot is built and held idle, and the solver rule for singular captures is in the specification. |
| The overpower shutdown, power meters and CCDF counters are not built. | Later work. Their registers answer PSLVERR. |
| Capture discard reason 2 (muted or ramping) cannot fire alone. | A mute lands with a commit, whose epoch change is reported first as reason 1. It becomes reachable with the overpower shutdown. |
| The capture buffer does not yet refuse bus writes while processing runs. | There is no processing until the adaptation engine is built. |
| No synthesis, static timing or layout has been run. | Not part of this release. Paths to check first: the observation start decision, which is combinational from the capture taps through the pattern lookup, the commit engine's time-jump compare into the landing, and the CFR output sum and saturation. |
| The slot counter follows the slot strobe while the symbol index follows the samples at the tap. | A long stall or input gap near a slot edge can mislabel symbols for the observation schedule. |
| The write mask of the 1R1W macro is tied high. | The PDK does not state its polarity or the read-during-write behaviour. |
| The LUT bus port serves one request at a time, about 8 cycles a 16-byte write. | Loading is not throughput-critical. |
| The DR-1 tests keep the bus busy through a token's flight but do not write in every single cycle. | The window refuses LUT beats at about 16 beats in 38 cycles. |
| Mutants M16 and M22 survive their tests. | Each runs a loop one step past its end, which is believed to change nothing, but no equivalence proof has been run. They are listed in `dv/mutants/known_survivors.tsv` and do not fail `make mutants`. M02 and M11 are waived with their reasons in `dv/mutants/waivers.tsv`. |
| `.ci/run` takes about 41 minutes on 8 cores (tests 12, mutants 24), over the half-hour aim. | Each mutant of a unit tested only at the top level rebuilds the whole testbench. |
| Mutants M07 and M24 count as killed, but their tests fail only after about 10 minutes. | The failure may come from the unit test's wall-clock limit on the simulator rather than from a cycle watchdog, and a wall-clock time-out is not a kill. This has not been checked. |
| Engine flips are not exercised at the top level. | They need the adaptation engine. The commit engine's unit test covers them. |
