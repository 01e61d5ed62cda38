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
  pattern, a gain per mode from 2^-2 to 2^-12 (the blind gain one step
  lower in 64-QAM), leakage of the out-of-band mode of each tap row
  (2^-10 at reset), symmetric saturation
  everywhere, and atomic coefficient operations (load, re-initialization
  with the first row centred, rotation, and a shift of each row by its own
  even number of T/2 positions) with 6-bit epochs, cancellation and a
  report of what each operation did to the delay of each output.
- Frequency-offset estimation by the fourth power with QPSK partitioning,
  for a residual offset up to 200 MHz, and fine tracking from the slope of
  the carrier phase.
- Common carrier recovery by blind phase search over both polarizations,
  with 32 test phases, a window of 1 to 9 groups with look-ahead,
  unwrapping, and a saturation count of the rotated output.
- Pilot unit for one known QPSK pilot in 32 symbols: a hunt per output, a
  16-bit frame number, polarization swap and quadrant correction in its own
  lanes, cycle-slip repair, a skew report for outputs that converged whole
  symbols apart, wrong-data reports from the pilot error count, from the
  pilot amplitude of each output (a wrong gain) and from the differential
  pilot phase of the two outputs (a DPC false lock),
  duplicate-polarization reports, and the delay report of every
  coefficient operation followed (a shift moves the tracked positions and
  the sync histories, a load or a re-initialization drops lock and clears
  the hunt).
- Output skew alignment: a skew of at most floor((T-1)/4) symbols between
  the outputs is removed by one shift operation chosen from the in-band
  delay of each row, and a larger skew restarts acquisition.
- Acquisition sequencer from the centre tap to tracking, with retries,
  restarts, and resume after loss of signal from the frozen taps, gain and
  frequency.
- Singularity check on the tap-sum matrix with re-initialization, SNR, PDL
  and DGD monitors (PDL and DGD from the in-band response of the taps and
  the AGC gains), an SNR-driven LLR scale, and windows that restart at the
  first symbol of a new format (SNR, pilot phase check, false-lock sums).
- Max-log demapping of Gray-mapped QPSK, 16-QAM and 64-QAM to 5-bit LLRs,
  with the format of every symbol, pilot flags and the received frame start
  on the output.
- APB4 control with shadow registers committed at a frame boundary or at a
  target frame number of the received frame. A format commit takes effect
  at exactly the first symbol of the frame it names, which usually lies
  inside a block, and commits wait from frame lock to the realignment of
  the frame counter and after a loss of signal until the pilots confirm the
  frame. Coefficient staging and snapshot windows, a soft reset of
  the data path, 21 events with masks, 17 saturating counters and an
  interrupt. The register header is `sw/wsc_regs.h`.

The slice has two builds from the same RTL. The product build has S = 16
symbols per clock and T = 11 taps. The layout build has S = 4 and T = 7.
The specification is in `doc/`. This is version 0.9 of the slice, whose
register map has version 0x03 in the BUILD register.

## Running

The test command, which `.ci/run` calls, is

```
make ci
```

It runs the following targets one after another, each with all the jobs:
`make lint` (Verilator `-Wall` and slang on both builds), `make elab` (the
design read whole by synthesis, refusing latches, combinational loops,
undriven and multiply driven nets, on both builds), `make test-models`
(the self-tests of the C models), `make sim-build` (the Verilator binary of
every bench and build, one binary serving both builds of the events bench,
which uses neither size, and the C models as one library for the team
simulator), `make test-verilator` (every unit and top-level test of
`dv/tests/unit.list` and `dv/tests/top.list` in Verilator, with assertions
on and a random initial state), `make test-team` (the same in the team
simulator for every test of the layout build and for the product-build
tests of `dv/tests/team_product.list`), `make coverage` (line, branch and
cover point coverage of the RTL from the Verilator runs, on both builds),
`make formal` (the SymbiYosys proofs and cover tasks of `dv/formal`),
`make mutants` (every mutant of the enabled units in the team simulator on
the layout build) and `make mutant-proofs` (the equivalence proofs of the
mutants that survive). Each target prints a line
`TIME target wall M:SS cpu M:SS` with its wall time and the CPU time of
the processes it waited for, and `make ci` fails when any of them failed.
`make test` runs the three test targets. `make regress` is not part of CI
and is run by hand. It runs every test of the lists in both simulators and
both builds, the product-build tests outside the subset included, and the
long tests of `dv/tests/long.list`. Section
1.3 of Wainscot-PDM Verification gives what runs where and why the product
subset reaches every unit and feature.

`.ci/run` takes the job count from `nproc`, which counts the cores that the
run may use. Held to two cores (`taskset -c 0,1`, so 2 jobs), in a clean
clone with an empty HOME and no compiler cache, it passed in 72:56 on this
machine, with the times per target in the following table. The same tree
took 34:47 on six cores (`taskset -c 2-7`). These times were taken before
`fmt_run` joined `dv/tests/top.list`. Its runs took 72 s (layout build) and
91 s (product build) in Verilator and 46 s (layout build) in the team
simulator, each started as a single test on this machine.

| Target | Wall (min:s) | CPU (min:s) |
|---|---|---|
| `lint` | 0:32 | 0:49 |
| `elab` | 0:07 | 0:10 |
| `test-models` | 0:14 | 0:18 |
| `sim-build` | 13:01 | 25:50 |
| `test-verilator` | 25:16 | 50:08 |
| `test-team` | 18:13 | 36:23 |
| `coverage` | 0:02 | 0:03 |
| `formal` | 2:06 | 4:08 |
| `mutants` | 4:34 | 9:06 |
| `mutant-proofs` | 8:43 | 14:46 |

The Verilator runs of the top-level and unit tests take the most, then the
team simulator's runs, which compile the whole design for every test, and
the Verilator builds.

A new test is one line of `dv/tests/top.list` or `dv/tests/unit.list` per
build, as bench, build, test, seed and plusargs. Each line runs in
Verilator, and a line of the layout build also runs in the team simulator.
A line of the product build runs in the team simulator in CI once the line
`bench product test seed` is added to `dv/tests/team_product.list`.
The runs start longest first, by the run times in `dv/tests/durations.list`
that `make durations` writes from the last runs, and a test that the file
does not hold starts first.

The following targets are not part of `make ci`: the target runs
`make acquire`, `make acquire-qam64`, `make accuracy`, `make tracking` and
`make phase-alarm`, the monitor sweep `make monitors-long`, the gain sweep
`make gain-sweep`, the leakage sweeps `make leak-sweep`,
`make leak-sweep-qam64` and `make leak-rules-qam64`, the 64-QAM
acquisition run `make algo-acquire-qam64` and the false-lock analysis
`make dpc-false-lock` of the double-precision model, `make synth` and
`make synth-layout`, which
synthesize the product and layout builds at the ASAP7 slow corner and fail
when the timing report or its estimate of the layout shows negative slack,
and the layout of the layout build, unit by unit because the whole block
did not finish within an hour. `make pnr` is the whole check of the
layout: every unit laid out and reported (`make pnr-unit-U` for one unit),
then `make pnr-top` (the top is wiring, and `make pnr-outputs`, every unit
output from a register), `make pnr-equiv` and `make gate-smoke`, each of
which also runs alone (section 1 of Wainscot-PDM Layout). The carrier recovery
is laid out with its eight modules kept apart, and `make pnr-equiv` proves
it module by module, because one proof of the whole unit ran out of
memory: the routed netlist against the synthesized one register by
register, then the synthesized netlist against the RTL with the modules
as black boxes and with each module in place. The assembled slice is not timed as a whole: each unit is timed on
its own against a port budget of clock-to-output, wire and skew, with its
clock tree built to one insertion-delay target, and `make pnr-outputs`
checks that every unit output comes from a register (sections 1 and 2 of
Wainscot-PDM Layout). The tools and their versions
are listed in Team Tools, in `tools/`.

## Measured results

The following table gives each target of the specification with the figure
measured and the make target that measured it. The figures are for the RTL
of this revision unless the row says otherwise. The acquisition, accuracy
and tracking targets are those of the product build (S = 16, T = 11), and
the layout build is not held to them.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Input to LLR latency, S = 16 | at most 40 clocks, fixed | 34 clocks on every block of every test | `make test` |
| Input to LLR latency, S = 4 | at most 40 clocks, fixed | 37 clocks on every block of every test | `make test` |
| Butterfly output to updated coefficient in use | at most 16 clocks | CMA and CMA-QAM 15 (`loop_latency` and `adapt loop_timing`), DPC 16 (`adapt dpc`), MDDA 16 (`adapt dd_error`) | `make test` |
| Bit-exactness against the fixed-point model | every symbol and LLR | every output bit of every clock of every passing test | `make test` |
| Centre-tap matrix in tracking | never near singular | 8 \|det\|^2 above the product of the row powers in every clock of SEQ_TRACK of every top-level test and target run, except after the software loads of sets off the centre tap in `load_offcentre` and `los_loads`; least ratio 0.93 in `make tracking` | `make test`, `make tracking` |
| Format switch at the first symbol of the named frame | exact | every lane 0 to S-1, QPSK, 16-QAM and 64-QAM, with gaps and LOS before and across the target (`format_target`, `format_outage`, `format_tracking`, `commit_lock`, `commit_los`); a next-boundary commit pending over a loss lands at the first boundary that the pilots confirm after it (`commit_boundary`), so frames that the far end sent in the new format during the loss are demapped in the old one (known issue) | `make test` |
| Acquisition of 16-QAM at the BER 1e-3 SNR, 100 channels | 98 of 100 within 50,000 symbols | 98 of 100 (example matrix and 99 random unitary channels, PDL up to 3 dB, offsets up to 200 MHz), mean 29,322 symbols; the misses (channels 5 and 36, offsets of -71 and 181 MHz) were still hunting at 50,000 symbols; least centre-tap ratio in SEQ_TRACK 0.949; product build, Verilator | `make acquire` |
| Acquisition of 64-QAM at its BER 1e-3 SNR, 100 channels | none specified | 42 of 100, mean 32,629 symbols; of the misses 19 were still hunting at 50,000 symbols, 25 reached SEQ_TRACK with no bit counted and 14 with a BER of 1.6e-2 to 4.9e-2 over two frames; the double-precision model acquires 74 of 100 on its own channels (`make leak-sweep-qam64`); product build, Verilator, RTL before the pilot amplitude check, not run on this revision | `make acquire-qam64` |
| Required SNR against the double-precision model, dfT = 2e-4 | within 0.3 dB | QPSK 10.35 dB against 10.31 dB (0.04 dB), 16-QAM 17.76 dB against 17.70 dB (0.06 dB), product build, Verilator | `make accuracy` |
| Tracking penalty of a 500 krad/s rotation of the state of polarization on the Poincare sphere (250 krad/s of the Jones rotation angle), 16-QAM | at most 0.5 dB | 0.16 dB (17.14 dB still, 17.30 dB rotating; double-precision model 17.09 and 17.22 dB), product build, Verilator | `make tracking` |
| BER after full acquisition at each format's BER 1e-3 SNR, 2 dB PDL | within 1.5 times the double-precision model plus 20 errors | QPSK and 16-QAM in both builds; 64-QAM in both builds in Verilator with the present leakage (layout 3.25e-3 against the bound 3.43e-3, product 3.31e-3 against 3.96e-3) | `make test` (`acquire_qpsk`, `acquire_qam16`, `acquire_qam64`) |
| Cycle slips at dfT = 1e-3 repaired by pilots | | `acq_slips` passes in both builds | `make test` |
| Monitors against the emulated channel | section 14.4 of the microarchitecture | every channel point within its bound on both builds in Verilator: the mean of 16 PDL or DGD evaluations in tracking, and four single SNR readings of the reset window per format; `make monitors-long` ran on the RTL before the singularity and pilot amplitude changes, the CI points of `monitors` and `monitors_dgd` on this revision | `make test`, `make monitors-long` |
| Line and branch coverage of the RTL | at least 90 % each, every cover point hit | product build 96.3 % of lines and 96.3 % of branches, layout build 96.3 % and 96.2 %, from the passing Verilator runs only; 59 of the 60 cover points of the test plan hit in both builds, and `wsc_coef_ops.rotation_held_c` is reached only by the formal cover task `coef_ops_cover` | `make coverage` |
| Formal proofs | every proof decided | 9 of 9 proofs pass at reduced sizes, and the 8 cover tasks reach all 88 of their covers under the same assumptions | `make formal` |
| Mutants | each killed, proved equivalent or one of two waived | 38 rows, row 13 on the saturation compare of the arithmetic package, which the blind error unit now uses; the 16 tests first pass on the unmutated RTL, 30 rows killed by a failing test or assertion, 6 survive on the equivalence list (13, 15, 21, 28, 30, 33), 2 waived (25, 29); eqy proves 15, 28 and 30, ABC dprove proves 33 on its miter, and 13 and 21 are shown by exhaustive Verilator benches, not by a tool proof | `make mutants`, `make mutant-proofs` |
| Clock of the product build at the slow corner, 150 ps setup margin | 600 MHz | missed in the timing report: -115.2 ps (control unit, APB read data fetched in the setup phase), the CORDIC of the blind error unit -82.4 ps; layout estimate met (13 ps); 3,941,287 cells; with the synthesis settings of Team Tools section 3; run on the RTL of the revision before, whose control unit differs only in the reset gate of the APB outputs, not in the fetch path that misses | `make synth` |
| Clock of the layout build at the slow corner, 150 ps setup margin | 600 MHz | missed in the timing report: -91.4 ps (CORDIC of the blind error unit), control unit -81.9 ps, gradient engine -7.7 ps; layout estimate met (48 ps); 1,330,255 cells; settings as above; RTL of the revision before, as above | `make synth-layout` |
| Layout of the layout build, unit by unit | every net routed, no DRC violation, no negative setup or hold slack at WC and BC with 50 ps of setup uncertainty | wsc_ctrl and wsc_carrier laid out on the RTL of this revision, the other nine units on that of the revision before, which is the same for them; every net routed and no DRC violation; ten units met (worst 10.1 ps, setup of wsc_carrier at WC); wsc_ctrl misses on `prdata_o` alone, by up to 427.3 ps in setup at WC and 42.4 ps in hold at BC, on the status of other units that the APB read passes from an input to the port and on the reset gate of the APB response | `make pnr`, `make pnr-unit-U`, `make pnr-report` |
| Unit outputs from a register | every output bit of every unit | all but the 32 bits of `prdata_o` and `pslverr_o` of wsc_ctrl (7,287 of 7,332 bits from a register, 12 constant); the slice top holds one cell, the port buffer of `pready_o` (section 4 of Wainscot-PDM Layout) | `make pnr-outputs`, `make pnr-top` |
| Routed netlists against the RTL | each proved equal | wsc_ctrl and wsc_carrier proved on the RTL of this revision, each in parts (routed against synthesized register by register, then synthesized against RTL; wsc_carrier around its kept modules, with seven of them in place and wsc_bps_rotate alone), wsc_ctrl although its layout misses timing; eight units proved whole on the revision before, whose RTL is the same for them; wsc_blind_error not run since its outputs changed, proved in parts before that (its test-phase select alone against its RTL, because the unit's RTL as a whole is over the size limit of the equivalence check) | `make pnr-equiv` |
| Synthesized layout netlist from X | one top-level test, every control output known after reset | `smoke` passed on the RTL of this revision, 700 blocks compared with the model in 805 clocks | `make gate-smoke` |

The target runs `make acquire`, `make accuracy` and `make tracking` ran in
Verilator on the product build of this revision, each once, and
`make acquire-qam64` on the revision before. The adders and carry-save sums of the butterfly, the ingress and
the carrier recovery now come from one package (`rtl/pkg/wsc_arith_pkg.sv`),
and each rewritten module was proved equal to its former version by a
SAT-based equivalence check (the derotator by its functions), outside the
make targets.

## Known issues

Every test, cover point and weakness below stands, with its reason, in
`dv/tests/known_issues.list`.

- Neither build meets 600 MHz in the timing report of synthesis with its
  150 ps setup margin, while both estimates of the layout meet it
  (`make synth-layout` and `make synth` fail). The layout build misses by
  91.4 ps on the CORDIC of the DPC pairs in the blind error unit and by
  81.9 ps in the control unit, and the product build by 115.2 ps in the
  control unit and 82.4 ps on the CORDIC. The control unit misses on the
  APB read data that it fetches in the setup phase. The DPC loop is at
  its 16 clocks, so that CORDIC cannot take a clock more.
- Both builds are far above the cell estimate of the architecture
  (1,330,255 and 3,941,287 cells against 300,000 and 1.2 million).
- The layout is taken unit by unit and the assembled slice is not timed
  as a whole. The nets between units are not laid out, and a path across a
  unit boundary holds only as far as the wire and skew allowances of the
  port budget hold, which no run checks. All eleven units were laid out
  with the 50 ps uncertainty and the port budget (wsc_ctrl and
  wsc_carrier on this revision, the others on the revision before, whose
  RTL is the same for them), and ten of them meet both corners.
- The routed netlist of the blind error unit was not proved equal to its
  RTL since its two outputs began to leave from registers loaded a clock
  ahead. Its proofs in parts passed on the revision before that.
- The proof of the carrier recovery with its test-phase rotation in place
  no longer finishes, on this RTL or on that of the revision that passed
  it, so the rotation is proved alone, each synthesized variant against
  its RTL. The routed control unit is proved in two steps, because its
  direct proof from an arbitrary power-up no longer finishes.
- The APB read data `prdata_o` and `pslverr_o` of the control unit are
  not driven straight by a register (`make pnr-outputs` fails), and
  `prdata_o` misses the output budget of the layout (`make pnr` fails).
  The interface gives a zero-wait-state read that returns the status of
  the other units as held in the access clock, and that status reaches
  the control unit as inputs in that clock, so those fields pass from an
  input to the port, which the port budget cannot time. Both outputs are
  zero from the fall of `rst_ni`, and an access whose setup phase lies in
  the last clock of a reset completes in the first clock after it, so
  `rst_ni` gates them. The gate lengthens the layout's miss by 2.5 ps in
  setup at WC, 4.7 ps at BC and 9.0 ps in hold at WC. `pready_o` is `rst_ni` by definition and is
  wired at the slice top, where synthesis gives it a port buffer
  (`make pnr-top` fails). Every other output bit of every unit comes
  straight from a register.
- 64-QAM acquisition is not specified and not complete. With the reset
  leakage, which takes only the out-of-band mode of each tap row,
  `make leak-sweep-qam64` (double-precision model, no offset) acquires 74
  of 100 channels at S = 16 and 32 of 40 at S = 4, against 68 and 31
  without leakage. The former leakage of 2^-13 of every accumulator
  acquired none, because the weak 64-QAM blind gradient could not hold
  the gain and the upper signal band against it. The coarse frequency
  estimate of 64-QAM rests on about two pairs per window.
- A next-boundary commit that is pending when a loss of signal with frame
  lock begins applies at the first boundary that the pilots confirm after
  the loss. When the far end switched format during the loss, the slice
  resumes in the old format, can fail its pilot check and acquire again
  before that boundary, and demaps the frames up to it in the old format
  (`commit_boundary`).
- A far end that switches to 16-QAM on a link below the 16-QAM BER 1e-3
  SNR takes the slice out of tracking. At the QPSK point of 9.80 dB the
  16-QAM frames slip and fail the pilot check, frame lock can be lost, and
  a target commit back to QPSK then waits for the realignment after the
  relock, so frames are demapped in the other format (`fmt_run_low`, in
  `make regress` only). `fmt_run` runs its 50 switches at the 16-QAM point
  and passes in both builds and both simulators.
- The pilot phase statistic is 9 to 26 percent noisier in tracking than
  derived, so the QPSK limit lies 6.3 measured deviations from its noise on
  the product build, about one false alarm every 14 minutes of QPSK
  tracking at its BER 1e-3 SNR. `make phase-alarm` has not been run.
- With the reset leakage the part of the centre-tap start outside the
  signal band falls below a tenth of its power by symbol 15,840 at S = 16
  and 6,964 at S = 4 (medians of `make leak-sweep`, 16-QAM). At S = 4 the
  response at the symbol rate then settles near a quarter, because the
  seven taps hold modes near the symbol rate that do not leak; the least
  centre-tap ratio in tracking stays above 0.89 in the sweeps.
- The staged 64-QAM false lock of `dpc_false_caught` is held near 15
  degrees (layout build) or 18 degrees (product build) whatever the start,
  and whether it lasts the hold of the test depends on the noise of the
  seed. In the layout build seed 1 leaves it from 15 and 18 degrees and
  seed 3 from every start of 15 to 24 degrees. The test starts at 16 degrees in the
  layout build and 13 degrees in the product build.
- `make monitor-accuracy` prints 16 of the PDL and DGD bounds of section
  14.4 of the microarchitecture up to 0.03 dB and 0.003 symbol away from
  the table there and from the bounds of the monitors tests taken from
  it, eight inside the table's range and eight outside it
  (`monitor_accuracy_table`).
- The product build finds no duplicate-polarization start reached by CMA
  (`dup_cma`).
- The frequency bench's coarse pull-in of a 67 MHz step misses the bound
  of its test (`freq fine`). The acquisition runs pull in their offsets.
- The tests `formats_ber`, `cma_qpsk`, `cma_qam16` and `cma_example` run the
  blind path alone, which cannot serve random unitary channels with one
  carrier recovery, and no static DPC false lock in 16-QAM persists for
  `acq_false_lock`.
- Mutants 25 and 29 of `dv/mutants/mutants.tsv` survive their tests and are
  waived with a reason in `dv/mutants/waived.list` and the known-issues
  list. Mutants 21 and 13 are shown equivalent by exhaustive simulations,
  of every input word of the false-lock grid and of every value of the
  package saturation at the widths the units use, not by a tool proof:
  the tools gave no answer on the grid's table-fed miter, eqy timed out on
  the blind error unit, and the formal reader cannot take the saturation
  class at two widths in one design.
