# Wainscot-PDM

Wainscot-PDM is a dual-polarization coherent receiver slice for one digital
subcarrier of 9.6 GBd, written in SystemVerilog. It takes 32 complex T/2
samples per polarization in every clock of 600 MHz and delivers 16 symbols
per polarization as hard decisions and 5-bit LLRs, a fixed number of clocks
later. An 800G-class DSP instantiates it eight times per receiver.

```
        APB4                                                                     irq_o
         |                                                                         ^
 +-------v-------------------------------------------------------------------------+---+
 | wsc_ctrl: registers, shadows, commits, frame counter, sequencer, coefficient        |
 | requests, singularity check, SNR/PDL/DGD monitors, events, counters                 |
 +----+------------------------------------------------------------------------^-------+
      | tags, cfg, modes, requests                                             | status, align
      v                                                                        |
 +-------------+  R   +---------------+  X   +-------------+  Z   +------------+--+   +-----------+
 | wsc_ingress |--+-->| wsc_butterfly |--+-->| wsc_carrier |----->| wsc_pilot     |-->| wsc_demap |--> out
 | derotation, |  |   | 2x2 FIR, T/2  |  |   | blind phase |      | frame, swap,  |   | max-log   |
 | AGC, LOS    |  |   | taps, bank    |  |   | search      |      | quadrant, slip|   | LLRs      |
 +------^------+  |   +-------^-------+  |   +------+------+      +---------------+   +-----------+
        |         | R         | coef     | X        | short estimate, carrier phase
        |         v           |          v          v
        |   +-----+-----------+------+  +------------------------------------+
        |   | wsc_gradient: products,|<-| wsc_blind_error: CMA, CMA-QAM, DPC  |
        |   | gains, DPC term, coef  |<-| wsc_dd_error: MDDA                  |
        |   | operations             |  | wsc_false_lock: F offsets, rotation |
        |   +------------------------+  | wsc_freq_est: fourth power, loop    |
        |                               +-----------------+------------------+
        +--------------------------------------------------+ frequency word
```

## Features

- Input of 2S complex 8-bit samples per polarization and clock, with a
  valid that may drop for gaps of any pattern. The output has no ready.
- Fixed latency from input to LLR, the same in every format, mode and gap
  pattern.
- Derotation by the frequency estimator's word (or a register in manual
  mode) and a per-polarization AGC in one multiply stage, and loss-of-signal
  detection on the raw input power that freezes adaptation, the AGC and the
  frequency loop.
- Butterfly of four complex FIRs with T T/2-spaced 12-bit taps, decimating
  to S symbols per polarization, with whole-set coefficient replacement and
  a coefficient epoch on every block.
- Blind acquisition: plain CMA from the centre tap, then CMA-QAM ring
  selection for QPSK, 16-QAM and 64-QAM, then differential phase
  compensation so that one carrier recovery serves both outputs, and the
  false-lock search over F = 8 sqrt(M) offsets in parallel with a diagonal
  rotation of the matrix.
- Decision-directed tracking by the modified decision-directed algorithm,
  with the tentative decisions and the short phase estimate of the carrier
  recovery inside the adaptation loop.
- Gradient engine with four selected symbols per block by a programmable
  pattern, a gain per mode from 2^-2 to 2^-12, leakage, symmetric
  saturation everywhere, and atomic coefficient operations (load,
  re-initialization, rotation) with epochs and cancellation.
- Frequency-offset estimation by the fourth power with QPSK partitioning,
  for a residual offset up to 200 MHz, and fine tracking from the slope of
  the carrier phase.
- Common carrier recovery by blind phase search over both polarizations,
  with 32 test phases, a window of 1 to 9 groups with look-ahead, and
  unwrapping.
- Pilot unit for one known QPSK pilot in 32 symbols: frame lock by a
  parallel hunt, a 16-bit frame number, polarization swap and quadrant
  correction in its own lanes, cycle-slip repair, wrong-data and
  duplicate-polarization reports.
- Acquisition sequencer from the centre tap to tracking, with retries,
  restarts, and resume after loss of signal from the frozen taps, gain and
  frequency.
- Singularity check on the tap-sum matrix with re-initialization, SNR, PDL
  and DGD monitors, and an SNR-driven LLR scale.
- Max-log demapping of Gray-mapped QPSK, 16-QAM and 64-QAM to 5-bit LLRs,
  with pilot flags and the received frame start on the output.
- APB4 control with shadow registers committed at a frame boundary or at a
  target frame number of the received frame, coefficient staging and
  snapshot windows, a soft reset of the data path, 21 events with masks,
  16 saturating counters and an interrupt. The register header is
  `sw/wsc_regs.h`.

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
simulator, with assertions on and a random initial state), `make mutants`
and `make mutant-proofs`. The target runs `make acquire`, `make accuracy`
and `make tracking`, the gain sweep `make gain-sweep` of the
double-precision model, and `make synth` and `make synth-layout`, which
synthesize the product and layout builds at the ASAP7 slow corner, are not
part of `make ci`. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

The following table gives each target of the specification with the figure
measured and the make target that measured it.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Input to LLR latency, S = 16 | at most 40 clocks, fixed | 29 clocks on every block of every test | `make test` |
| Input to LLR latency, S = 4 | at most 40 clocks, fixed | 32 clocks on every block of every test | `make test` |
| Butterfly output to updated coefficient in use | at most 16 clocks | CMA and CMA-QAM 14 (`loop_latency` and `adapt loop_timing`), DPC 15 (`adapt dpc`), MDDA 16 (`adapt dd_error`) | `make test` |
| Bit-exactness against the fixed-point model | every symbol and LLR | every output bit of every clock of every passing test | `make test` |
| Acquisition of 16-QAM at the BER 1e-3 SNR, 100 channels | 98 of 100 within 50,000 symbols | 100 of 100 (example matrix and 99 random unitary channels, PDL up to 3 dB, offsets up to 200 MHz), mean 29,223 symbols, product build | `make acquire` |
| Required SNR against the double-precision model, dfT = 2e-4 | within 0.3 dB | QPSK 10.33 dB against 10.29 dB (0.05 dB), 16-QAM 17.83 dB against 17.75 dB (0.09 dB), product build | `make accuracy` |
| Tracking penalty of a 500 krad/s rotation, 16-QAM | at most 0.5 dB | 0.13 dB (17.16 dB still, 17.29 dB rotating), product build | `make tracking` |
| Cycle slips at dfT = 1e-3 repaired by pilots | | 8 slips corrected over 32 frames, BER 6.8e-3 (bound 1.2e-2) | `make test` (`acq_slips`) |
| Clock of the layout build at the slow corner | 600 MHz | missed by 273 ps in the timing report of synthesis (carrier data rotation), 624,840 cells | `make synth-layout` |
| Clock of the product build at the slow corner | 600 MHz | missed by 452 ps in the timing report of synthesis (ingress oscillator tables), 2,175,166 cells | `make synth` |

The target runs `make acquire`, `make accuracy` and `make tracking` ran once
in Verilator on the product build. The synthesis figures come from the RTL
before the decision-directed and DPC inputs of the gradient engine were
wired in the top level, so they leave out that part of the gradient engine
(section 15 of the microarchitecture gives its size alone).

## Known issues

- Timing is not met at 600 MHz in either build. The worst paths are in the
  carrier data rotation (layout build) and in the ingress oscillator tables,
  the demapper scale multiply and the gradient engine's source select
  (product build). Both builds are about twice the cell count of the
  architecture's estimate, mostly in the carrier recovery and the
  butterfly. `make pnr` and the equivalence check of routed netlists do not
  exist yet.
- The frequency estimator has about 106,000 cells at S = 16 and meets the
  clock alone by 1 ps.
- The format of a commit changes at the block that holds the first symbol
  of the received frame. The received frame start usually falls inside a
  block, so up to S - 1 symbols before it are demapped in the new format.
- Frame lock needs the pilots of both outputs in the same symbol. Outputs
  that converged one or more symbols apart, on different polarizations,
  never lock and are left to the hunt timeout and retry of the sequencer.
- The PDL monitor leaves out the AGC gains and reads 1.7 dB on an emulated
  3 dB channel (`monitors`). No accuracy of the PDL and DGD monitors against
  a channel is specified or measured, and counter saturation at 2^32 - 1 is
  checked in the model only.
- The plain-CMA modulus is a constant per format and does not follow the
  programmable ring powers.
- No DPC false lock in 16-QAM persists long enough for the search to escape
  it, so `acq_false_lock` cannot show the escape at the top level. The
  unit test `adapt false_lock` escapes a 64-QAM false lock.
- The tests `formats_ber`, `cma_qpsk`, `cma_qam16` and `cma_example` run the
  blind path alone, which cannot serve random unitary channels with one
  carrier recovery. They and the two above are listed, each with its reason,
  in `dv/tests/known_issues.list`.
- The stable gain ranges of section 5.3 of the microarchitecture come from
  the double-precision model (`make gain-sweep`). The RTL was not swept.
- Mutants 25 and 29 of `dv/mutants/mutants.tsv` survive their tests and are
  waived with a reason in `dv/mutants/waived.list`. Mutants 13, 15, 28 and
  30 survive and are proved equivalent by `make mutant-proofs`. Mutant 21
  survives and is neither proved nor waived: it looks equivalent, but its
  proof runs out of memory, so it stands on the known-issues list.
- Coverage and formal targets are not written yet.
- ZSAT is never raised, because the carrier recovery reports no
  saturation of Z.
