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
 | requests, skew alignment, singularity check, SNR/PDL/DGD monitors, events, counters |
 +----+------------------------------------------------------------------------^-------+
      | tags, cfg, modes, requests                                             | status, align
      v                                                                        |
 +-------------+  R   +---------------+  X   +-------------+  Z   +------------+--+   +-----------+
 | wsc_ingress |--+-->| wsc_butterfly |--+-->| wsc_carrier |----->| wsc_pilot     |-->| wsc_demap |--> out
 | derotation, |  |   | 2x2 FIR, T/2  |  |   | blind phase |      | frame, swap,  |   | max-log   |
 | AGC, LOS    |  |   | taps, bank    |  |   | search      |      | quadrant, skew|   | LLRs      |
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
  mode) and a per-polarization AGC in one complex scale per sample, and
  loss-of-signal detection on the raw input power that freezes adaptation,
  the AGC and the frequency loop.
- Butterfly of four complex FIRs with T T/2-spaced 12-bit taps, decimating
  to S symbols per polarization, with whole-set coefficient replacement and
  a coefficient epoch on every block.
- Blind acquisition: plain CMA from the centre tap with a programmable
  modulus per format, then CMA-QAM ring selection for QPSK, 16-QAM and
  64-QAM, then differential phase compensation so that one carrier recovery
  serves both outputs, and the false-lock search over F = 8 sqrt(M) offsets
  in parallel with a diagonal rotation of the matrix.
- Decision-directed tracking by the modified decision-directed algorithm,
  with the tentative decisions and the short phase estimate of the carrier
  recovery inside the adaptation loop.
- Gradient engine with four selected symbols per block by a programmable
  pattern, a gain per mode from 2^-2 to 2^-12, leakage, symmetric
  saturation everywhere, and atomic coefficient operations (load,
  re-initialization with the first row centred, rotation, and a shift of
  each row by its own even number of T/2 positions) with epochs and
  cancellation.
- Frequency-offset estimation by the fourth power with QPSK partitioning,
  for a residual offset up to 200 MHz, and fine tracking from the slope of
  the carrier phase.
- Common carrier recovery by blind phase search over both polarizations,
  with 32 test phases, a window of 1 to 9 groups with look-ahead,
  unwrapping, and a saturation count of the rotated output.
- Pilot unit for one known QPSK pilot in 32 symbols: a hunt per output, a
  16-bit frame number, polarization swap and quadrant correction in its own
  lanes, cycle-slip repair, a skew report for outputs that converged whole
  symbols apart, and wrong-data reports from the pilot error count and from
  the differential pilot phase of the two outputs (a DPC false lock), and
  duplicate-polarization reports.
- Output skew alignment: a skew of at most floor((T-1)/4) symbols between
  the outputs is removed by one shift operation chosen from the tap-energy
  centroids of the rows, and a larger skew restarts acquisition.
- Acquisition sequencer from the centre tap to tracking, with retries,
  restarts, and resume after loss of signal from the frozen taps, gain and
  frequency.
- Singularity check on the tap-sum matrix with re-initialization, SNR, PDL
  and DGD monitors (PDL on the tap sums scaled by the AGC gains), and an
  SNR-driven LLR scale.
- Max-log demapping of Gray-mapped QPSK, 16-QAM and 64-QAM to 5-bit LLRs,
  with the format of every symbol, pilot flags and the received frame start
  on the output.
- APB4 control with shadow registers committed at a frame boundary or at a
  target frame number of the received frame. A format commit takes effect
  at exactly the first symbol of the frame it names, which usually lies
  inside a block. Coefficient staging and snapshot windows, a soft reset of
  the data path, 21 events with masks, 17 saturating counters and an
  interrupt. The register header is `sw/wsc_regs.h`.

The slice has two builds from the same RTL. The product build has S = 16
symbols per clock and T = 11 taps. The layout build has S = 4 and T = 7.
The specification is in `doc/`, and its version is given by the register
map version 0x03 of the BUILD register.

## Running

The test command, which `.ci/run` calls, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(the design read whole by synthesis, refusing latches, combinational loops,
undriven and multiply driven nets, on both builds), `make test` (the model
self-tests, then the unit and top-level tests in Verilator and in the team
simulator, with assertions on and a random initial state), `make coverage`
(line, branch and cover point coverage of the RTL from the Verilator runs
of `make test`, on both builds), `make formal` (the SymbiYosys proofs of
`dv/formal`), `make mutants` and `make mutant-proofs`.

The following targets are not part of `make ci`: the target runs
`make acquire`, `make accuracy` and `make tracking`, the monitor sweep
`make monitors-long`, the gain sweep `make gain-sweep` of the
double-precision model, `make synth` and `make synth-layout`, which
synthesize the product and layout builds at the ASAP7 slow corner, and the
layout flow of the layout build (`make pnr`, `make pnr-unit-U` for one unit,
`make pnr-equiv` and `make gate-smoke`, section 1 of `doc/layout.rst`). The
tools and their versions are listed in `tools/README.rst`.
