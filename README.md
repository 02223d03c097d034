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
