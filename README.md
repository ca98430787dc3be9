# kieserite-PSD

kieserite-PSD is a 16-channel neutron/gamma pulse-shape discrimination block
for a fast-neutron multiplicity counter. Each channel takes a 14-bit sample
every 2 ns (500 MHz). The block conditions the samples, triggers with a
constant-fraction discriminator, integrates each pulse exactly over up to five
gates, classifies the event with an eight-tree decision forest that compares
ratios by cross-multiplication, and writes 32-byte list-mode records into a
host ring over AXI4. Software controls it over APB4.

The RTL is Verilog-2005 in `rtl/`, the testbenches are C++ on Verilator in
`dv/`, and the specification is `doc/interface.rst`.

```
             per channel x16 (kp_channel)                       shared
 samples -> kp_fe -> kp_trig ----------> kp_gate --features--> kp_tree --class--+
              ^  baseline    | trigger     | 64-sample delay,     4 evaluators  |
              |  freeze      v             | integrators, peak,                 v
              +---------- kp_pu <----------+ rise, ToT, 2 slots    kp_rob (64 entries, close order)
                          pile-up class      |                        | retire, 1 record / 2 clk
                  kp_coinc <- trigger bus <--+                        +--> kp_hist (spectra, PSD map)
                  kp_wave  <- raw delayed samples                     +--> kp_rate (live/dead, classes)
                     |                                                +--> kp_dma record ring
                     +------------------------------------------------------> kp_dma trace ring -> AXI
 APB -> kp_csr: registers, shadows and commits, bank swaps, time base, PPS, IRQ
```

## Builds

Two builds are shipped, and both are linted, tested, synthesized and timed,
and every unit is laid out with the parameters that each build gives it.
The full build is `kp_top` with its default parameters. The minimal build sets
`ENABLE_WAVE`, `ENABLE_PSD_MAP`, `ENABLE_COINC` and `ENABLE_FIT` to 0, which
leaves out waveform capture (`kp_wave`), the PSD map of `kp_hist`,
coincidence (`kp_coinc`) and the template fit (`kp_fit`). The register space of a unit that is left out answers with
PSLVERR, and its record fields read as ready with no flag. Pile-up recovery is
in both builds, and so are the LED pulser and the gain scaler.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, reset, signal processing rules, record and table formats, rings, registers, error outcomes |
| `doc/design.rst` | How the block works, for a new colleague |
| `doc/design_review.rst` | Faults found in the plan, their fixes and covering tests |
| `doc/test_plan.rst` | Every test, what it covers and its status |
| `doc/results.rst` | Every measured figure with its make target and commit, the unit layouts and sizes, and the known issues in full |
| `include/kp_regs.h` | Register map for software |
| `tools/README.rst` | The synthesis, layout, simulation and equivalence tools and which step each runs |

## Build and test

Requirements: Verilator 5, slang, Verible, g++ and GNU make, Yosys with its
SystemVerilog front end and SymbiYosys for the proofs; synthesis and the
second simulator for the targets that use them (see `tools/README.rst`).

```
make test        # every self-checking unit and top-level test, summary line at the end
make coverage    # the tests, then line, branch and cover-point coverage of the RTL against 90%
make lint        # Verilator -Wall and slang on the full and minimal builds, Verible
make elab        # synthesis read of both builds: no latch, loop, undriven or multiply driven net
make mutants     # deliberate test bugs applied to copies of the RTL, each run against its test
make formal      # SymbiYosys proofs of five units, each with its cover task
make formal-sva  # the proofs' properties as concurrent SVA, on unit tests in the second simulator
make ci          # lint, elab, coverage (with the tests), the mutant rows of CI tests and the proofs, as CI runs them (bash .ci/run)
```

Longer runs stay outside CI:

```
make top-long              # use case 1 on both builds and the forest rate at the top level
make top-psd               # use case 3 against the floating-point reference in dv/uc3 (NumPy)
make top-psd-recover       # the same with pile-up recovery and a second pulse on half the pulses
make recover-pairs         # recovered pile-up pairs of use case 3 against the same reference
make top-long-recover      # use case 1 with pile-up recovery on both builds
make top-psd-fit           # use case 3 with the template fit against the NumPy fit in dv/uc3
make top-long-fit          # use cases 1 and 2 with the template fit and its residual tree
make top-led-drift         # detector gains drifting under the LED's tracking, against the same run without drift
make live-time-long        # the live-time part of use case 3 over four 1,000,000-cycle intervals
make live-time-step-long   # the same with STEP_ARM set
make synth                 # synthesis of both builds whole at the slow corner (also synth-full, synth-minimal)
make pnr                   # every unit of both builds laid out and checked, and the whole netlists tested (see Layout)
make margin TOP=unit       # one unit built for speed, endpoints under 200 ps listed
make layout-full TOP=unit  # one unit synthesized, placed and routed, judged at both corners
make pnr-full TOP=unit     # that layout, then equivalence and reset from X on its routed netlist
make equiv-full TOP=unit   # the routed netlist of that unit proved equal to its RTL
make reset-x-full TOP=unit # that netlist reset from unknown state (NETLIST=synth: the synthesized one)
make mutant-proofs         # surviving mutant rows proved equivalent to the design
make gate-test-minimal     # top-level tests on the synthesized netlist of a build (TEST=all: every one)
```

## Layout

The block is laid out unit by unit, as the requirements allow past 40,000
cells: synthesized whole it has 1,274,225 cells (full build) and 1,021,339
(minimal). Plain `make pnr` takes both builds, one after the other. For each
it synthesizes the build whole, then lays out the units of its list
(`LAYOUT_UNITS` in `syn/units.mk`), each synthesized alone with the
parameters that the build gives it in `kp_top`, from one flow configuration
(`syn/config.mk`) and one set of constraints (`syn/constraints.sdc`). Each
layout is judged at the slow and fast corners at 2,000 ps (every net routed
with no open, no DRC violation, no negative setup or hold slack, both delays
on every port), and its routed netlist is proved equal to the RTL and started
from X. Last, the whole build's synthesized netlist runs one top-level test
and is started from X. The minimal build lays out only the four units whose
parameters differ from the full build's (`kp_tree`, `kp_hist`, `kp_channel`,
`kp_csr`); the others are the same design in both. The paths between units
are timed in two halves against port budgets that add up to the period. The
few gates of `kp_top` between units, the wires between units and the block's
clock tree are in no layout: the budgets allow 150 ps for that wire and glue,
and the glue is in the whole netlists that are tested but is not proved
equal to the RTL (`doc/results.rst`, section Layout). `make pnr` prints a
line for each step and fails if any step of either build fails. The logs are
in `build/pnr/BUILD/status`, and a unit alone is laid out with `make
pnr-full TOP=unit` (`tools/README.rst`).

`make test-NAME` runs one test, and `make sim-NAME` runs it under the second
simulator (the tests listed in `SIM_TESTS` passed there when they were
added; `make sim` is not part of CI).

## Features

- Baseline restorer (`kp_fe`) over 2^4 to 2^10 quiet samples, frozen for
  events, gaps and pulses that cannot arm, with a hold after each tail.
- Constant-fraction trigger (`kp_trig`) with a leading-edge arm and an optional
  step arm, fine time to 1/64 sample and exact 48-bit timestamps.
- Five exact 32-bit integrals (`kp_gate`) from 64 samples before the trigger to
  1,023 after, with peak, 10-90% rise time and time over threshold.
- Lane fault detectors for stuck converter bits, over-range runs and baseline
  drift, over lane windows and over each event's span.
- Pile-up inspector (`kp_pu`) for a second pulse before, in or after the gates,
  and a baseline shift test after the last gate.
- Decision forest (`kp_tree`) of up to eight trees in two table banks with
  hitless swaps, on four evaluators that fire each node once its features are final.
- Reorder buffer (`kp_rob`) of 64 entries in gate-close order, one record every
  two cycles, with drops counted so that the converters are never stalled.
- DMA (`kp_dma`), one AXI4 write master for the record and trace rings with
  bursts of up to 16 beats and eight bursts in flight.
- Register file (`kp_csr`) on APB4 with configuration shadows and commits, a
  48-bit time base loaded at PPS, and interrupts.
- Histograms (`kp_hist`) of 2,048-bin spectra per channel and class and a
  256 x 128 PSD map, in live and frozen banks that swap at a snapshot.
- Rates (`kp_rate`) of live and dead time and class, reason and drop counts,
  latched at each PPS edge, and a neutron rate alarm.
- Coincidence (`kp_coinc`) multiplicity and muon-paddle veto within up to
  +/-255 cycles of each trigger, in the full build only.
- Waveform capture (`kp_wave`) of prescaled raw traces of up to 1,024 samples,
  64 of them before the trigger, in the full build only.
- Pile-up recovery (`kp_recover`), added after release 1.0 and off after reset,
  which keeps an event with a second pulse in its tail by extrapolating its own
  tail from a cut before that pulse, and marks it RECOVERED.
- Template fit (`kp_fit` in every channel), added after pile-up recovery and
  off after reset, which fits up to 128 samples of each pulse by least squares
  to a gamma and a neutron template held per channel and bank, and gives the
  forest four more features: the pulse's two coordinates in that plane, its
  energy and its residual. In the full build only.
- LED pulser and gain tracking (`kp_led`, and `kp_gain` in every channel),
  added after the template fit and off after reset, which fires an LED pulser
  (`led_fire`), tags the triggers of each fire's window as LED events (REJECT,
  record bit 238, out of coincidence and live time), turns each channel's mean
  LED response into a gain by a bisection with no divider, and scales the
  amplitude features of every other event by it. In both builds.

## Results

Each row is one target of the requirements, of pile-up recovery, of the
template fit or of the LED tracking. Where a
target has several figures, the row gives the one nearest its target on the
newest RTL it was measured on. `doc/results.rst` has every figure, and the
commit 42f3e41 is the release RTL.

| Figure | Target | Result | Make target | Commit |
|---|---|---|---|---|
| Use case 1, records and drops | 0 reorder-buffer or ring drops | 0 drops among 41,401 records, full build with the coincidence window at 255 | `make top-long` | 46f36bd |
| Use case 1, class latency (`CLASS_LATENCY_MAX`) | 40 cycles after the last gate | 19 cycles on both builds | `make top-long` | 46f36bd |
| Forest rate | 16 Mcps sustained | 17.7 Mcps on eight five-test trees | `make test-tree_rate` | 42f3e41 |
| Use case 2, fault mix | every harmed event flagged and counted, none NEUTRON | all 2,111 harmed events REJECT and counted, none NEUTRON | `make test-top_use_case_faults` | 46f36bd |
| Use case 2, ramps after the trigger with the fit off | every harmed event flagged and counted, none NEUTRON | all 448 ramp events of four seeds REJECT with SHIFT and the 27 other events a ramp harms REJECT, none NEUTRON, both builds | `make test-top_fault_ramp_after_trigger_1` to `_4` (also `_min`) | 839a21e |
| Use case 2, a bit of 5 to 12 that sticks or comes free inside the span | every harmed event flagged and counted, none NEUTRON | missed: 2 of 2,582 harmed events of ten seeds carry no reason, both GAMMA, and none is NEUTRON, both builds; every harmed event of the directed cases `top_fault_stuck_span_a` to `_g` is REJECT with STUCK, and the two true neutrons of `_h`, whose rise and top alone a bit lifts, are NEUTRON with no reason (see Known issues) | `make test-top_fault_stuck_inside_span_1` to `_10`, `make test-top_fault_stuck_span_a` to `_h` (also `_min`) | 46f36bd |
| Use case 3, gammas classed NEUTRON | at most 0.1 point above the NumPy classifier | 0.306% against 0.298% | `make top-psd` | ddac4ff |
| Use case 3's pulses under use case 2's channel set, every detector on | clean events rejected by the span's stuck rules measured, use case 3's target still met | 50 of 103,999 clean events STUCK (0.048%, against 49 before the six later span rules); gammas classed NEUTRON 0.309% against 0.298% | `make top-psd-guarded` | 46f36bd |
| Use case 3, live time at 2 Mcps per channel | 0.1% on every channel and interval | worst 0.0042% with `STEP_ARM` set, missed with the level re-arm alone (see Known issues) | `make test-top_live_time_step` | ddac4ff |
| Use case 4, reconfiguration while counting | every event classified by one complete table, no gap in the counters | every record equal to the model's and no gap in SEQUENCE or TRIGGERS, both builds | `make test-top_reconfigure` | 0011072 |
| Use case 5, trace capture | every sample matches | 436 traces equal to the port samples bit for bit | `make test-top_capture_poisson` | 42f3e41 |
| Use case 5, trace ring disabled and enabled at random | every sample matches | 158 traces equal to the port samples bit for bit over 62 disables, and the 81 traces not read counted in DROP_DISABLED | `make test-top_trace_ring_toggle` | 839a21e |
| Formal proofs at small sizes and their SVA twins | every proof passes | all pass, the forest bounded at 16 cycles and the reorder buffer at 20 | `make formal`, `make formal-sva` | ec32f48 |
| Coverage | 90% of lines and branches, every cover point | 99.9% of lines, 99.8% of branches, 40 of 40 points | `make coverage` | ec32f48 |
| Mutant rows | every row killed or proved, at most 2 waived | 60 rows, 51 killed, 7 proved equivalent, 2 waived | `make mutants-ci`, `make mutant-proofs` | ec32f48; M053 proved on 91e3d48, M061 on f2390f4 |
| CI from a clean clone | about 30 minutes | 38 minutes (2,275 s) alone on 8 cores; 409 passed and the 12 known failures failed, lines 99.9% and branches 99.8%, 51 mutant rows killed, 7 proved and 2 waived as before, every proof and SVA twin passed. At ec32f48, beside long runs on the same cores, it took about 57 minutes and 3 tests hit their wall-clock limit | `bash .ci/run` | 2487623 |
| Lint and elaboration of both builds | clean, no latch, loop, undriven or multiply driven net | clean | `make lint`, `make elab` | ec32f48 |
| Synthesis of both builds, 2,000 ps at the slow corner | 0 ps or better | met by 88 ps (full, 1,274,225 cells) and 63 ps (minimal, 1,021,339 cells) with the unit port budgets; the estimate of the whole block swings by 50 to 200 ps between small changes of the RTL (see Known issues, Synthesis effort and aim) | `make synth` | 46f36bd, d8df2f5 |
| Layout unit by unit at both corners, port budgets that add up to the period | every net routed, no router DRC, no negative setup or hold slack | all 14 unit layouts of both builds clean, least setup slack 2.8 ps (full `kp_channel`, placed at a density of 0.70) and least hold slack 1.7 ps (full `kp_hist`); `make pnr` passes from a clean clone in 67 minutes | `make pnr` | d8df2f5 |
| Routed netlists against their RTL | equivalent | every laid-out unit equivalent, in both builds | `make pnr` (`make equiv-full TOP=unit`, also `equiv-minimal`) | d8df2f5 |
| Reset from unknown state | every control output known after reset | known on every unit's routed netlist and on the synthesized netlist of the whole block, in both builds | `make pnr` (`make reset-x-full TOP=unit`, `make reset-x-full NETLIST=synth`, also minimal) | d8df2f5 |
| Synthesized netlist of each build | one top-level test passes | `top_single_pulse` and `top_single_pulse_min` pass at d8df2f5; at 42f3e41 72 of 74 passed on each build and the 2 known failures failed as on the RTL (`TEST=all`, not run again since) | `make pnr`, `make gate-test-full TEST=all` (also minimal) | d8df2f5, 42f3e41 |
| Recovery, every recovered event | records equal to the model's on both builds | 16 directed runs and the random run pass, 388 of 1,560 random events recovered | `make test-top_recover_random` and the other `top_recover_*` tests | d824bc9 |
| Recovery, pairs of use-case-3 pulses | recovered gammas as NEUTRON at most 0.5 point above, recovered neutrons at most 5 points below, 20,000 of each | gammas 0.187% against 0.290%, neutrons 96.56% against 96.64% | `make recover-pairs` | 46f36bd |
| Recovery, use case 3 with a second pulse on half the pulses | at most 0.1 point above the NumPy classifier | 0.275% against 0.328% | `make top-psd-recover` | 46f36bd |
| Recovery, use case 2 | every harmed event REJECT, none NEUTRON | missed, 1 of 1,606 harmed events classified, NEUTRON (see Known issues) | `make test-top_use_case_faults_recover` | 46f36bd |
| Recovery, use case 1 | 0 drops, 40 cycles, share recovered reported | 0 drops, 19 cycles, 18.8% recovered (18.7% on the minimal build) | `make top-long-recover` | 46f36bd |
| Recovery, `kp_channel` synthesis and layout | 2,000 ps in synthesis, clean layout at both corners | met by 198 ps, layout clean with 230 ps of setup and 5.7 ps of hold slack under the earlier port budgets, which the layout rows above replace | `make pnr-full TOP=kp_channel` | d824bc9 |
| Fit, every event | fit features, reasons, class and record equal to the model's on the full build | 18 top-level tests on the full build, use case 4 with fit swaps among them, pass, and the build without the fit behaves as specified | `make test-top_fit_swap_edges` and the other `top_fit_*` tests | 600b5d9 |
| Fit, use case 3 gammas classed NEUTRON | at most 0.1 point above the NumPy fit | 0.003% against 0.003% on the forest on the fit features, 0.000% against 0.000% on the forest on both discriminants | `make top-psd-fit` | ddac4ff |
| Fit, clean pulses of use case 3 rejected by the residual test | at most 1% | 2 of 104,000 (0.002%), and 0 of 960 in the short run | `make top-psd-fit`, `make test-top_use_case_psd_fit_short` | ddac4ff |
| Fit, use case 2 with the residual tree and recovery | every harmed event REJECT, none NEUTRON | all 1,609 harmed events REJECT, none NEUTRON | `make top-long-fit` | f537a50 |
| Fit, use case 1 with the residual tree | 0 drops, 40 cycles | 0 drops among 41,405 records, 19 cycles | `make top-long-fit` | 60c88f0 |
| Fit, synthesis of both builds | 0 ps or better at 2,000 ps | met by 143 ps (full) and 124 ps (minimal) at effort 3, the whole block aimed at 0.85 of the period | `make synth-full`, `make synth-minimal` | f95bb2b |
| Fit, layout of `kp_channel` with its memories and of `kp_tree` | clean at both corners, equivalent, reset from X | clean, setup slack 287 and 342 ps, hold slack 6.8 and 6.0 ps, both equivalent and known after reset, under the earlier port budgets, which the layout rows above replace | `make pnr-full TOP=kp_channel`, `make pnr-full TOP=kp_tree` | cd95e96 |
| LED, every event | records, gain updates, `LED_MEAN`, counts and alarms equal to the model's on both builds | 10 directed tests on each build pass, with the use-case runs below | `make test-top_led_smoke` and the other `top_led_*` tests | 6802d79 |
| LED, use case 1 at `LED_PERIOD` 8,192 with scaling and tracking | 0 drops, 40 cycles | 0 drops among 42,981 records, 35 cycles (34 on the minimal build) | `make top-long` | 46f36bd |
| LED, use case 2 | every harmed event REJECT, none NEUTRON | every harmed event REJECT, none NEUTRON, both builds | `make test-top_led_use_case_faults` | 0ebb621 |
| LED, use case 3 live time with `STEP_ARM` set | 0.1% | worst 0.0044% | `make test-top_led_live_time_step` | ddac4ff |
| LED, use case 4 with GAIN writes, settings and TRACK changed | every record equal to the model's | equal, both builds | `make test-top_led_reconfigure` | 0ebb621 |
| LED, drift run: line peak after ten updates | within 1% of nominal on every channel | worst 0.52%, where unscaled the line spreads over about ±10% | `make top-led-drift` | ddac4ff |
| LED, drift run: rms gain error after ten updates | 0.5% | 0.432% over 934 updates (worst channel 0.606%) | `make top-led-drift` | ddac4ff |
| LED, drift run: 5% step settled below 1% | within 4 updates, fixed before the run | below 1% from the third update | `make top-led-drift` | ddac4ff |
| LED, drift run: use case 3 gammas classed NEUTRON | within 0.1 point of the run without drift | 0.366% against 0.412% (-0.046 point) | `make top-led-drift` | ddac4ff |
| LED, synthesis of both builds at the aim of 0.9 | 0 ps or better at 2,000 ps | met by 86 ps (full) and 131 ps (minimal) | `make synth-full`, `make synth-minimal` | 3eb2955 |
| LED, layout of `kp_led` and of `kp_channel` with the gain scaler | clean at both corners, equivalent, reset from X | clean, setup slack 429 and 271 ps, hold slack 8.0 and 7.2 ps, both equivalent and known after reset, under the earlier port budgets, which the layout rows above replace | `make pnr-full TOP=kp_led`, `make pnr-full TOP=kp_channel` | 24cecc5, 7929697 |
| LED, mutant rows M057 to M064 | every row killed or proved | 7 killed, M061 proved equivalent | `make mutants`, `make mutant-proofs` | 41955a8, f2390f4 |

## Release 1.0

Release 1.0 (`v1.0`) is the RTL of commit 42f3e41. It contains every unit of
the requirements in its final microarchitecture on both builds, with every
feature above but pile-up recovery, the template fit and the LED tracking. Its figures were measured on that RTL or on
a commit whose RTL of the unit is the same. The block was laid out unit by
unit, not as one. Use case 3's live time holds with `STEP_ARM` set, and the
four runs with the level re-arm alone stay in the suite as known failures.

## Known issues

Each line links to its full text in `doc/results.rst`, section Known issues.
The tests that fail for a known reason are listed in `dv/known_issues.txt` as
`TEST | CHECK | REASON`. Such a test counts as known only when it fails, its only
failing check is the one named and that check's error count equals the run's.
Any other outcome (another check, a time-out, a model that did not build or a
missing result) fails the run.

- [Synthesis effort and aim](doc/results.rst#known-issues). The full build with the fit misses 2,000 ps by 44 ps at effort 2, and the estimate of the whole block swings by 50 to 200 ps between small changes of the RTL; both builds meet at the aim of 0.9 after the rate and DMA counters were shortened.
- [Gain scaling with the fit's residual tests](doc/results.rst#known-issues). With scaling on, an event whose fit window ends last can take 53 cycles with two residual tests.
- [Drift run on the full build](doc/results.rst#known-issues). The drift run ran on the minimal build only; the fit's record select is checked at fixed gains.
- [LED page in a wider build](doc/results.rst#known-issues). The LED page holds one bit a channel in 16-bit fields.
- [Saturation of the LED counts](doc/results.rst#known-issues). No test reaches the saturation of the 16-bit LED counts.
- [Residual of clean pulses](doc/results.rst#known-issues). A fit window that holds the pulse's rise leaves up to about 10% of a clean pulse's energy in its residual, so the use cases open it at the trigger sample.
- [Use case 2 with pile-up recovery](doc/results.rst#known-issues). One of 1,606 harmed events is classified, NEUTRON, where two pulses too close for an edge precede a recovered one, so `top_use_case_faults_recover` and `top_use_case_faults_recover_min` fail. With the fit, its residual tree rejects it.
- [Live time of use case 3 with `STEP_ARM` clear](doc/results.rst#known-issues). The level re-arm alone misses 0.1% with errors of up to 0.92%, so `top_live_time`, `top_live_time_min`, `top_live_time_offset` and `top_live_time_offset_min` fail.
- [Shift test and slow tails](doc/results.rst#known-issues). A ramp that adds less than the tail of the largest clean pulse (about 10 LSB) by the end of the gate passes unflagged.
- [Pulses under the arm threshold](doc/results.rst#known-issues). A pulse that stays below the freeze level is averaged into the baseline.
- [Small pile-up](doc/results.rst#known-issues). A pulse that never stands `PU_THR` above the tail it rides on sets no pile-up reason.
- [Capture outcomes under back-pressure](doc/results.rst#known-issues). The top-level checker lets the design settle about half the capture candidates under AXI back-pressure.
- [Slot free edge in the model](doc/results.rst#known-issues). The model knows the edge at which a pile-up slot is freed exactly only when the coincidence result comes last, and otherwise bounds it with two figures of its own (close at most 81 edges after `t + Eclose`, class at most 104 after the close) that are not derived from the specification.
- [Class latency for large bursts](doc/results.rst#known-issues). Seven events closing together with k = 2 can take 42 cycles from the last gate, and three can take 43 with the LED's scaling on.
- [Coverage of continuous assignments](doc/results.rst#known-issues). Line and branch coverage does not measure continuous assignments, and toggle and expression coverage were not run.
- [Bounded formal proofs](doc/results.rst#known-issues). The forest proof holds to 16 cycles after reset and the reorder-buffer proof to 20.
- [Scope of the DMA proof](doc/results.rst#known-issues). The DMA proof runs on small rings, and its record balance is checked in simulation, not proved.
- [Unit references share an author with the RTL](doc/results.rst#known-issues). Nine unit testbenches were written by the units' designers, and the top-level model checks the same units.
- [Stuck bit folding a large pulse](doc/results.rst#known-issues). Bits 11 and 12 folding pulses of 4,000 LSB and more give no STUCK, and PU_IN rejects those events.
- [Stuck bit outside the span](doc/results.rst#known-issues). A pulse late in the gate can fold after the span ends and leave no step inside it.
- [Intermittent stuck bit](doc/results.rst#known-issues). A bit 5 to 12 whose stuck value differs from the true one only on samples of a pulse's rise and top, or of a fall that bends more than its weight, leaves samples that a clean pulse also gives, and its event keeps no reason: 2 of 2,582 harmed events in the random runs (both GAMMA), so seeds 1 and 6 fail, and the two neutrons of `top_fault_stuck_span_h` are NEUTRON.
- [Pile-up threshold of the next event at a span's end](doc/results.rst#known-issues). When the next event's walk follows at once and a commit changed `PU_THR` between the triggers, the older span rules judge the last sample of the earlier event with the new threshold (found by reasoning, shown on the unit alone).
- [Sawtooth on noise](doc/results.rst#known-issues). A single noise sample about 18 LSB below both neighbours meets the sawtooth rule of bit 5, so a clean event can now and then be rejected as STUCK.
- [STUCK on pile-up](doc/results.rst#known-issues). A second pulse in the span or the tail of an earlier one can set STUCK on a clean lane, almost always beside PU_IN or PU_PRE, so a REJECT is counted under the wrong reason.
- [Step rules and pulse shape](doc/results.rst#known-issues). The fall and sudden-fall rules assume that a pulse falls by less than half its height between two samples, the spike rule that no pulse returns to the baseline one sample after it rises, the flat-top rule and the shelf that a pulse never holds its level for eight samples, and the offset start that the restorer keeps earlier tails out of the baseline; pulses with a single slow decay and a short `HOLDOFF` break the last two.
- [Gate-level model of the whole block](doc/results.rst#known-issues). The whole-block netlists are checked by the tests alone, and there is no routed netlist of the whole block.
- [Layout of `kp_tree`](doc/results.rst#known-issues). At full size `kp_tree` routes clean only with the detailed router's seed set to 2 and a hold margin of 25 ps, both set for it in `syn/config.mk`.
- [Parameters of the unit layouts](doc/results.rst#known-issues). The parameters that each build gives a unit, which its layout takes, are kept by hand in `syn/units.mk`, and nothing compares them with `rtl/kp_top.v`.
- [Timing margins before layout](doc/results.rst#known-issues). The whole block's synthesis slack is not a margin, so the unit margins stand in for it.

The tools and which step each runs are listed in `tools/README.rst`.
