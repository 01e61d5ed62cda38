# Wainscot-PDM

Wainscot-PDM is a dual-polarization coherent receiver slice for one digital
subcarrier of 9.6 GBd, written in SystemVerilog. It takes 32 complex T/2
samples per polarization in every clock of 600 MHz and delivers 16 symbols
per polarization as hard decisions and 5-bit LLRs, a fixed number of clocks
later. An 800G-class DSP instantiates it eight times per receiver.

```
            APB4                                                      irq_o
             |                                                          ^
   +---------v----------------------------------------------------------+---+
   | wsc_ctrl: registers, shadows, commits, frame counter, coefficient      |
   | windows, events, counters, sequencer                                   |
   +--+-----------------------------------------------------+--------------++
      | tags, cfg                                           | cfg          | cfg
      v                                                     v              v
 +-------------+  R  +---------------+  X  +-------------+  Z  +-----------+
 | wsc_ingress |--+->| wsc_butterfly |--+->| wsc_carrier |---->| wsc_demap |--> out
 | derotation  |  |  | 2x2 FIR, T/2  |  |  | blind phase |     | max-log   |
 | AGC, LOS    |  |  | taps, bank    |  |  | search      |     | LLRs      |
 +------^------+  |  +-------^-------+  |  +-------------+     +-----------+
        |         |          |          |
       in         |          | coefficient set
                  |  +-------+------+---v----+  e  +-----------------+
                  +->| wsc_gradient          |<----| wsc_blind_error |<-- X
 loads, cfg from --->| accumulators, ops     |     | CMA-QAM rings   |
 wsc_ctrl            |                       |     |                 |
                     +-----------------------+     +-----------------+
```

## Features

- Input of 2S complex 8-bit samples per polarization and clock, with a
  valid that may drop for gaps of any pattern. The output has no ready.
- Fixed latency from input to LLR, the same in every format and gap pattern.
- Derotation by a programmable frequency word and a per-polarization AGC in
  one multiply stage, and loss-of-signal detection on the raw input power
  that freezes adaptation and the AGC.
- Butterfly of four complex FIRs with T T/2-spaced 12-bit taps, decimating
  to S symbols per polarization, with whole-set coefficient replacement and
  a coefficient epoch on every block.
- CMA-QAM adaptation with ring selection for QPSK, 16-QAM and 64-QAM, four
  selected symbols per block by a programmable pattern, gains from 2^-2 to
  2^-12, leakage, symmetric saturation everywhere, and atomic coefficient
  operations (load, re-initialization, rotation) with epochs.
- Common carrier recovery by blind phase search over both polarizations,
  with 32 test phases, a window of 1 to 9 groups with look-ahead, and
  unwrapping.
- Max-log demapping of Gray-mapped QPSK, 16-QAM and 64-QAM to 5-bit LLRs.
- APB4 control with shadow registers committed at a frame boundary or at a
  target frame number, coefficient staging and snapshot windows, a soft
  reset of the data path, saturating event counters and an interrupt. The
  register header is `sw/wsc_regs.h`.

The slice has two builds from the same RTL. The product build has S = 16
symbols per clock and T = 11 taps. The layout build has S = 4 and T = 7.
The specification is in `doc/`.

## Running

The test command, which `.ci/run` calls, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(the design read whole by synthesis, refusing latches, combinational loops,
undriven and multiply driven nets, on both builds), `make test` (the model
self-tests, then the unit and top-level tests in Verilator and in the team
simulator, with assertions on and a random initial state) and
`make mutants` with `make mutant-proofs`. `make synth` and `make synth-layout` synthesize the product
and layout builds at the ASAP7 slow corner and are not part of `make ci`.
The tools and their versions are listed in `tools/README.rst`.

## Measured results

The following table gives each target of the specification with the figure
measured and the make target that measured it.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Input to LLR latency, S = 16 | at most 40 clocks, fixed | 28 clocks on every block of every test | `make test` |
| Input to LLR latency, S = 4 | at most 40 clocks, fixed | 31 clocks on every block of every test | `make test` |
| Butterfly output to updated coefficient in use | at most 16 clocks | 12 clocks, at the top level (`loop_latency`) and in the unit test `adapt loop_timing` | `make test` |
| BER with Wiener phase noise at 2e-4, identity channel | | QPSK 4.5e-4 (model 4.2e-4), 16-QAM 1.05e-3 (model 1.02e-3), 64-QAM 6.4e-3 (model 5.2e-3), 200,000 symbols (`carrier_noise`) | `make test` |
| Bit-exactness against the fixed-point model | every symbol and LLR | every output bit of every clock of every passing test | `make test` |
| Acquisition of 16-QAM, 100 channels | 98 of 100 within 50,000 symbols | 0 of 4 channels (`cma_qam16`) | `make test` |
| Required SNR against the double-precision model | within 0.3 dB | not measured, only the BER at one SNR per format (row above) | none |
| Tracking penalty at 500 krad/s | at most 0.5 dB | not measured | none |
| Clock of the layout build at the slow corner | 600 MHz | missed by 484 ps, 626,593 cells | `make synth-layout` |
| Clock of the product build at the slow corner | 600 MHz | not run | `make synth` |

## Known issues

- The differential phase compensation, the false-lock search, the
  decision-directed error unit (MDDA), the frequency-offset estimator, the
  pilot unit, the singularity check and the SNR, PDL and DGD monitors are
  not built. The sequencer has only its blind states, `out_pilot_o` is
  always low, and the frame counter counts from reset instead of the pilots.
- Without differential phase compensation the common carrier recovery
  cannot serve both outputs on a random unitary Jones matrix, and CMA-QAM
  from the centre tap does not settle on most of them. The tests
  `formats_ber`, `cma_qpsk`, `cma_qam16` and `cma_example` (product build)
  fail for this reason and are listed in `dv/tests/known_issues.list`. The
  double-precision model fails on the same channels.
- The acquisition, accuracy and tracking targets are not met or not
  measured, for the same reason.
- The layout build misses 600 MHz by 484 ps in synthesis, on the path from
  the active gain shift into the accumulator update of the gradient engine,
  and has about twice the expected cell count. The product build has not
  been synthesized, and `make pnr` and the equivalence check do not exist.
- The coverage and formal targets are not written yet.
- Mutants 13 and 15 of `dv/mutants/mutants.tsv` survive their tests. Both
  are equivalent to the design, which `make mutant-proofs` proves with eqy.
- The short estimate of the carrier recovery has no consumer until the
  decision-directed error unit exists.
- The acquisition tests run 4 channels per seed, not the 100 of the
  target, and the stable gain range of the CMA-QAM loop is derived from the
  delayed-loop bound, not located by a sweep.
- Synthesis warns about two index reads past the end of an array in
  `wsc_apb_regs` and `wsc_grad_rotate`. Both are guarded by range checks,
  which the warning does not take into account.
