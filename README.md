# Wainscot-PDM

Wainscot-PDM is a dual-polarization coherent receiver slice for one digital
subcarrier of 9.6 GBd, written in SystemVerilog. It takes 32 complex T/2
samples per polarization in every clock of 600 MHz and delivers 16 symbols
per polarization as hard decisions and 5-bit LLRs, a fixed number of clocks
later. An 800G-class DSP instantiates it eight times per receiver.

```
                 +---------------------------- APB4 ----------------------------+
                 |                         wsc_ctrl                             |
                 |  registers, shadows and commits, frame counter, coefficient  |
                 |  windows, events and counters, sequencer, interrupt          |
                 +-----+-----------------+----------------+-------------+-------+
                       | cfg, tags       | ops, staging   |             |
   in_sample_i   +-----v------+    +-----v------+   +-----v-----+  +----v-----+
  ------------->| wsc_ingress |--R-> wsc_butterfly |-X->| wsc_carrier |-Z->| wsc_demap |--> out_hard_o
   in_valid_i    | derotation |  | 2x2 FIR, T   |  | blind phase |  | max-log   |    out_llr_o
                 | AGC, LOS   |  | T/2 taps     |  | search      |  | LLRs      |
                 +-----+------+  +------^-------+  +-------------+  +-----------+
                       |                | coefficients
                       |   R     +------+-------+    +-----------------+
                       +-------->| wsc_gradient |<-e-| wsc_blind_error |<-- X
                                 | accumulators |    | CMA-QAM rings   |
                                 +--------------+    +-----------------+
```

## Features

- Input of 2S complex 8-bit samples per polarization and clock with a valid
  that may drop for gaps of any pattern. The output has no ready.
- Fixed latency from input to LLR, the same in every format and gap pattern.
- Derotation by a programmable frequency word and a per-polarization AGC in
  one multiply stage, with loss-of-signal detection on the raw input power.
- Butterfly of four complex FIRs with T T/2-spaced 12-bit taps, decimating
  to S symbols per polarization, with whole-set coefficient replacement and
  a coefficient epoch on every block.
- CMA-QAM adaptation with ring selection for QPSK, 16-QAM and 64-QAM, four
  selected symbols per block by a programmable pattern, gains from 2^-2 to
  2^-12, leakage, symmetric saturation everywhere, and atomic coefficient
  operations (load, re-initialization, rotation) with epochs.
- Common carrier recovery by blind phase search over both polarizations,
  32 test phases, a window of 1 to 9 groups with look-ahead, and unwrapping.
- Max-log demapping of Gray-mapped QPSK, 16-QAM and 64-QAM to 5-bit LLRs.
- APB4 control with shadow registers committed at a frame boundary or a
  target frame number, coefficient staging and snapshot windows, a soft
  reset of the data path, saturating event counters and an interrupt.
- A C register header in `sw/wsc_regs.h`.

The slice has two builds from the same RTL. The product build has S = 16
symbols per clock and T = 11 taps. The layout build has S = 4 and T = 7.

## Layout

```
rtl/        RTL, one folder per unit, file lists (.f), lint waivers
dv/         bit-exact model, channel emulator, algorithm model, testbenches,
            test lists, mutant table
doc/        specification (reStructuredText)
sw/         register header
scripts/    generators of the constant tables
tools/      commands of the team simulator, synthesis and layout tools
```

## Running

The test command, which `.ci/run` calls, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(the design read whole by synthesis, refusing latches, loops, undriven and
multiply driven nets, on both builds), `make test` (model self-tests, unit
and top-level tests in Verilator and in the team simulator) and
`make mutants`. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

Results are filled in by the runs named beside them.

## Known issues

The following list holds every failing test, missed target and feature not
yet built, with its reason.
