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

## Release 1.0

Release 1.0, tagged `v1.0`, is the first release of the block. It contains
every unit of the requirements on both shipped builds, with the features listed
under What works. Its results, layouts and known issues below were measured on
the release RTL, commit 42f3e41, unless a row names another commit whose RTL of
that unit is the same. The whole block was not laid out as one (see Layout).

The channel settings with which each use case was measured are given in
`doc/interface.rst`, section Use-case settings. Use case 3's live time holds
within 0.1% at 2 Mcps per channel with `STEP_ARM` set. With the level re-arm
alone it misses, and those four runs stay in the test suite as known failures
(see Known issues).

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, reset, signal processing rules, record and table formats, rings, registers, error outcomes |
| `doc/design.rst` | How the block works, for a new colleague |
| `doc/design_review.rst` | Faults found in the plan, their fixes and covering tests |
| `doc/test_plan.rst` | Every test, what it covers and its status |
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
make live-time-long        # the live-time part of use case 3 over four 1,000,000-cycle intervals
make live-time-step-long   # the same with STEP_ARM set
make synth-full            # synthesis of a build at the slow corner (also synth-minimal)
make margin TOP=unit       # one unit built for speed, endpoints under 200 ps listed
make pnr-full TOP=unit     # one unit synthesized, placed and routed, judged at both corners
make equiv-full TOP=unit   # the routed netlist of that unit proved equal to its RTL
make reset-x-full TOP=unit # that netlist reset from unknown state (NETLIST=synth: the synthesized one)
make mutant-proofs         # surviving mutant rows proved equivalent to the design
make gate-test-minimal     # top-level tests on the synthesized netlist of a build (TEST=all: every one)
```

`make test-NAME` runs one test, and `make sim-NAME` runs it under the second
simulator (the tests listed in `SIM_TESTS` passed there when they were
added; `make sim` is not part of CI). The full build is `kp_top` with its default
parameters. The minimal build sets `ENABLE_WAVE`, `ENABLE_PSD_MAP` and
`ENABLE_COINC` to 0.

## What works

Every unit of the block is built in its final microarchitecture and runs at
the top level on both builds. Each line below has its own tests (see
`doc/test_plan.rst` and `dv/tests.mk`).

- Channel front end (`kp_fe`, `kp_trig`, `kp_gate`, `kp_channel`): lane
  register with gap handling, gated baseline restorer (2^4 to 2^10 samples,
  14.6 fixed point) with a 16-sample guard, event and gap freeze, a level
  freeze with timeout for pulses that cannot arm (from half the threshold
  with `FREEZE_HALF`), and a tail hold after each
  event; constant-fraction trigger
  (fraction 0 to 63/64, delay 1 to 32) with leading-edge arm, an optional
  step arm on a raw rise of the threshold that does not wait for the re-arm,
  arm timeout and holdoff; fine time to 1/64 sample by a six-stage bisection; exact 48-bit
  timestamps; live and dead per cycle; exact 32-bit integrals over five gates
  from 64 samples before the trigger to 1,023 after, peak, 10-90% rise time and
  time over threshold; two event slots per channel with final bits.
- Decision forest (`kp_tree`): up to eight trees in two table banks with
  hitless swaps, load checks that refuse a bad or partial table, and four
  five-stage barrel evaluators that fire each node as soon as its features are
  final.
- Reorder buffer (`kp_rob`): 64 entries in gate-close order, drops counted when
  full so the converters are never stalled, one record every two cycles.
- Register file (`kp_csr`): APB4 with wait-state forwarding, configuration
  shadows with a commit that each channel takes at the end of its event, a
  48-bit time base loaded at PPS, interrupts, trigger and drop counters.
- DMA (`kp_dma`): one AXI4 write master for the record and trace rings, bursts
  of up to 16 beats that never cross 256 bytes, eight bursts in flight, flush
  timeout, and every full, disabled and error drop counted.
- Top level (`kp_top`): both builds lint clean and elaborate with no latch,
  loop, undriven or multiply driven net, and run end to end under the
  top-level testbench against the reference model.
- Waveform capture (`kp_wave`): prescaled raw traces of selected channels,
  1 to 1,024 samples with up to 64 before the trigger, two engines fed from a
  128-row history of every lane, skipped traces counted, and the CAPTURED bit
  known one cycle after the trigger.
- Lane fault detectors: stuck converter bits over lane windows (including a
  stuck high-order bit under small pulses) and over each event's span, where a
  bit that folds a pulse or turns the noise at its edge into steps is caught by
  the steps it leaves, and a bit inside the noise that sticks or comes free
  within the span is caught by a 32-sample hold window that may reach past the
  span, over-range runs and baseline drift by distance and slope. Each sets a reject reason or sticky lane status and
  raises the lane fault interrupt.
- Pile-up inspector: one edge detector per channel with a minimum rise of the
  pile-up threshold, pre-gate, in-gate and post-gate windows, and the baseline
  shift test after the last gate, which abstains when a later pulse falls in
  its samples and rejects a ramp that starts after the trigger.
- Coincidence (`kp_coinc`): multiplicity of distinct non-paddle channels and
  the muon-paddle veto within +/-W cycles (W up to 255) of every trigger, as
  late record fields. Left out of the minimal build.
- Histograms (`kp_hist`): per channel 2,048-bin spectra of NEUTRON, GAMMA
  and AMBIGUOUS events with 32-bit saturating counts, and a 256 x 128 PSD map
  whose ratio bin is found by a pipelined seven-step search over 127
  boundaries in two banks with a hitless swap. Read-modify-write on one-port
  memories with forwarding keeps up with one record every two cycles. Live and
  frozen banks swap at a snapshot without pausing the count, the host reads the
  frozen bank over APB, and a clear zeroes it in hardware. The map is left out
  of the minimal build.
- Rates and live time (`kp_rate`): per channel 48-bit live and dead cycles
  and class and veto counts, global reason, drop and elapsed counts, all
  copied to a latched set in one cycle at each PPS edge, and the neutron rate
  alarm.
- Pile-up recovery (`kp_recover` and the cut search `kp_pu_cut` in every
  channel), added after release 1.0 and off after reset: an event whose tail
  carries a second pulse keeps its features up to a cut before that pulse, and
  from the cut on reads an exponential extrapolation of its own tail, formed
  from a level of 1 to 16 samples and four programmed fractions on one
  three-stage product. A decay test compares that level with the tail 32
  samples earlier, so that a baseline moving under the tail is not
  extrapolated. A recovered event is classified like any other event, marked
  RECOVERED in its record and counted per channel in the latched rate set.
  See the section Pile-up recovery below.

## Size

Synthesis keeps each unit apart (`make synth-full`, `make synth-minimal`, ASAP7
slow corner, 2,000 ps), so the cells of each unit can be counted. The figures
below are cells and registers of one instance, counted on the release RTL
(42f3e41).

| Unit | Instances | Cells, full | Registers, full | Cells, minimal | Memory macros |
|---|---|---|---|---|---|
| `kp_channel` | 16 | 32,290 | 9,387 | 32,867 | none |
| `kp_tree` | 1 | 84,816 | 13,274 | 86,389 | 4 x fakeregfile_128x64 (tree tables) |
| `kp_rob` | 1 | 20,781 | 4,473 | 19,136 | 4 x fakeregfile_64x64 (payload) |
| `kp_dma` | 1 | 28,858 | 9,340 | 20,539 | none |
| `kp_csr` | 1 | 38,426 | 10,030 | 38,683 | none |
| `kp_rate` | 1 | 35,183 | 9,759 | 33,810 | none |
| `kp_hist` | 1 | 41,138 | 9,014 | 4,609 | 128 x fakeram7_2048x39 full, 96 minimal |
| `kp_coinc` | 1 | 6,816 | 1,219 | left out | none |
| `kp_wave` | 1 | 12,964 | 2,966 | left out | 4 x fakeregfile_128x64 (history), 4 x fakeram7_256x32 (buffers) |
| whole block | | 786,053 | 210,267 | 729,412 | 144 full, 104 minimal |

With pile-up recovery and its decay test (RTL of d824bc9) the same runs give
38,378 cells for `kp_channel` (38,497 minimal), 47,207 for `kp_csr` (47,498)
and 39,499 for `kp_rate` (37,462), which hold the new registers and counts, and
896,576 cells for the whole full build and 832,090 for the minimal one. The
other units are within 3% of the table.

Each histogram bank holds 48 spectra (16 channels x 3 classes) and 16 pieces of
the PSD map, each 2,048 x 32 bits on one fakeram7_2048x39, so a bank is 64
macros and the live and frozen banks are 128. The minimal build has no map, so
its banks are 48 macros each.

## Results

Each figure names the make target that measured it. Targets are those of the
requirements.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Use case 1 on the minimal build: 1 Mcps on each of 16 channels, 200-sample gate, AXI ready low half the time, 2,000,000 cycles | 41,400 records checked field by field, 0 reorder-buffer or ring drops | 0 drops | `make top-long` |
| Largest class latency in that run (`CLASS_LATENCY_MAX`) | 19 cycles | 40 cycles | `make top-long` |
| Use case 1 on the full build with every unit in and the coincidence window at its widest (W = 255), same stimulus | 41,401 records checked field by field (multiplicity and veto included), 0 reorder-buffer or ring drops, `CLASS_LATENCY_MAX` 19 cycles | 0 drops, 40 cycles | `make top-long` |
| Use case 1 with pile-up recovery and its decay test on (pile-up threshold 40 LSB), both builds, same stimulus | 41,400 (minimal) and 41,401 (full) records checked field by field, 18.7 % of them recovered, 0 reorder-buffer or ring drops, `CLASS_LATENCY_MAX` 19 cycles | 0 drops, 40 cycles | `make top-long-recover` |
| Class latency after close, event alone, k = 1 to 5 post-close tests | 10, 15, 20, 25, 30 cycles (plus 5 from the last gate to close) | 7 + 5k from the last gate | `make test-tree_latency` |
| Class latency after close, seven events closing together, k = 2 | 37 cycles (plus 5 from the last gate to close) | 40 from the last gate | `make test-tree_latency` |
| Forest rate at the top level: Poisson pulses offered at 2 Mcps on each of 16 channels, 100-sample gate, 2,800,000 cycles | 103,319 triggers (18.45 Mcps) checked field by field, 0 reorder-buffer or ring drops, `CLASS_LATENCY_MAX` 20 cycles | 16 Mcps | `make top-long` |
| Forest alone, 17.9 Mcps offered on eight five-test trees | one event per 28.2 cycles (17.7 Mcps); class after close: mean 17.4, max 42 cycles | 16 Mcps sustained | `make test-tree_rate` |
| Use case 2: muons, stuck bits, valid gaps, +/-200 LSB ramps, undershoot and tail-gate pile-up mixed into Poisson pulses at 1 Mcps on 16 channels, 200,000 cycles | all 2,134 events the stimulus harmed are REJECT in their records, none NEUTRON, and the rate unit's reason counters read over APB equal the model's | every affected event flagged and counted, none NEUTRON | `make test-top_use_case_faults` |
| Use case 2 with pile-up recovery and its decay test on, plus ramps of 0.1 and 0.5 LSB a sample, rising and falling, after the trigger on four channels | every event with a PU_IN edge REJECT or RECOVERED, none cutting before `RECOVER_MIN` classified, every harmed event among the 119 with a ramp after the trigger REJECT; but 3 of 1,606 harmed events are classified and 1 of them NEUTRON, each with two pulses 3.4 to 6.5 samples apart that give no edge before a later recovered pulse, as in the model | every affected event flagged, none NEUTRON | `make test-top_use_case_faults_recover` (failing, known issue) |
| Use case 2, stuck bits between events under small and large pulses at 1 Mcps | all 593 harmed events REJECT, none NEUTRON | every affected event flagged and counted, none NEUTRON | `make test-top_fault_stuck_rate` |
| Use case 2, bits 2 to 12 stuck at 0 and at 1 between events at 1 Mcps | none of 578 harmed events NEUTRON; 546 carry STUCK, and the 32 without it, all REJECT by another reason, lie on bits 11 and 12 under pulses of 4,000 LSB and more (31) and on bit 9 at 1 (1) | every affected event flagged and counted, none NEUTRON | `make test-top_fault_stuck_sweep` |
| Stuck bits 7 to 10 at 0 and 1 under pulses just below and above both edges of their block | every crossing pulse STUCK (96 of them by the step rules alone), no pulse below the lower edge STUCK | every affected event flagged | `make test-trig_stuck_edges` |
| Bit 2 sticking and coming free every 500 to 3,000 samples on one channel at 1 Mcps, with NOISE_BITS 3 | all 171 harmed events STUCK (40 of them by the hold window alone); no event flagged by the window among 1,798 on clean lanes at 3 and 2 LSB noise, and at 1.5 LSB with NOISE_BITS 2 | every affected event flagged, no good event flagged | `make test-trig_stuck_loose` |
| Use case 2, bits 2 to 12 sticking and coming free every 500 to 3,000 samples at 1 Mcps, wherever the pulses are | all 361 harmed events REJECT, none NEUTRON; 313 carry STUCK and the 48 others are rejected by another reason, SHIFT among them | every affected event flagged and counted, none NEUTRON | `make test-top_fault_stuck_loose` |
| Use case 3: 104,000 two-exponential pulses with 3 LSB noise, gammas classed NEUTRON against a NumPy floating-point classifier with the same trees | 0.306 % against 0.298 % over 103,999 recorded pulses | at most 0.1 point above the reference | `make top-psd` |
| Pile-up recovery on use case 3: 54,400 first pulses, each with a second pulse of 300 to 3,000 LSB from `RECOVER_MIN` to the end of the tail gate, against the NumPy classifier on the first pulses alone | recovered gammas classed NEUTRON 0.187 % against 0.290 % (26,252 gammas), recovered neutrons classed NEUTRON 96.59 % against 96.64 % (26,283 neutrons) | gammas at most 0.5 point above, neutrons at most 5 points below, 20,000 of each | `make recover-pairs` |
| Use case 3 with pile-up recovery and a second pulse on half the pulses | classified gammas classed NEUTRON 0.275 % against 0.328 % (58,603 gammas, 30,028 of them recovered) | at most 0.1 point above the reference | `make top-psd-recover` |
| Use case 3: live time at 2 Mcps per channel on 16 channels (Poisson, 300 to 3,000 LSB, 3 LSB noise, whole-LSB lane offsets, `BL_LOG2` 8, `TAIL_GUARD` 128, `FREEZE_TIMEOUT` 1024), level re-arm alone (`STEP_ARM` clear), against the harness's own live time | worst 0.54% over two intervals of 50,000 cycles, 14 of 32 channel intervals over 0.1% (minimal build, seed 22; 1.9% before the tail hold) | 0.1% on every channel and interval | `make test-top_live_time_min` |
| Use case 3 live time as above, full build | worst 0.92%, 17 of 32 channel intervals over 0.1% (seed 27) | 0.1% on every channel and interval | `make test-top_live_time` |
| Use case 3 live time as above, long run | worst 0.155% over four intervals of 1,000,000 cycles, 21 of 64 channel intervals over 0.1% (seed 23; 0.67% before the tail hold) | 0.1% on every channel and interval | `make live-time-long` |
| Use case 3 live time as above, lanes 0.03 to 0.93 LSB above a whole LSB | worst 0.34%, 3 of 32 channel intervals over 0.1% (minimal build, seed 22); worst 0.91%, 5 of 32 (full build, seed 27) | 0.1% on every channel and interval | `make test-top_live_time_offset_min`, `make test-top_live_time_offset` |
| Use case 3 live time as above with `STEP_ARM` set, worse of two lane seeds | worst 0.0042% (minimal build, seed 22) and 0.0044% (full build, seed 27), 0 of 32 channel intervals over 0.1%, no arm timeout | 0.1% on every channel and interval | `make test-top_live_time_step_min`, `make test-top_live_time_step` |
| Use case 3 live time with `STEP_ARM` set, lanes 0.03 to 0.93 LSB above a whole LSB | worst 0.0000% (minimal build, seed 22) and 0.0041% (full build, seed 27), 0 of 32 channel intervals over 0.1% | 0.1% on every channel and interval | `make test-top_live_time_step_offset_min`, `make test-top_live_time_step_offset` |
| Use case 3 live time with `STEP_ARM` set, long run | worst 0.0006% over four intervals of 1,000,000 cycles, 0 of 64 channel intervals over 0.1% (minimal build, seed 23) | 0.1% on every channel and interval | `make live-time-step-long` |
| Step arm: steep pulses on a tail before the re-arm, the same with `STEP_ARM` clear, slow pulses and noise in the wait, 2 Mcps from `B` = 0 on a 100 LSB lane | 47 of 47 steep pulses arm and trigger on the tail (none arms with the field clear), no arm in the wait under slow pulses or noise (12,868 waiting indices), baseline 100.02 LSB at the end | every steep pulse arms and triggers, nothing else arms in the wait, restorer reaches the lane | `make test-trig_step_arm` |
| Restorer's tail hold at 2 Mcps, slow tails of 30 to 50 samples, `TAIL_GUARD` 256 | baseline 0.164 LSB from the lane offset on average (0.841 LSB with `TAIL_GUARD` 0) | under 0.5 LSB and half the distance without the hold | `make test-trig_tail_hold` |
| Use case 2, pile-up: lone pulses of 300 to 3,000 LSB with 3 LSB noise, 49 of them saturated for 40 samples, pile-up threshold 40 LSB | no pile-up reason on any of 317 events | none | `make test-pu_noise` |
| Use case 2, baseline ramp of 0.1 LSB per sample from 20 samples after the trigger | all 8 ramp events SHIFT and REJECT | none classed NEUTRON | `make test-top_fault_baseline_ramp_after_trigger_min` |
| Fine time and timestamp, all 32 delays x 5 fractions | exact on 2,284 triggers | exact | `make test-trig_cfd_sweep` |
| Baseline shift from pulses that cannot arm (both slots held) | 0.81 LSB (1,176 LSB without the level freeze) | no pulse in the average | `make test-fe_freeze` |
| Baseline under pulses that peak between half the arm threshold and the threshold (30 to 45 LSB against `ARM_THR` 50, one per 250 to 350 samples), `FREEZE_HALF` set | 0.360 LSB from the lane on average (6.123 LSB with the bit clear) | no pulse in the average | `make test-fe_freeze_half` |
| Sustained retire rate | 0.499 records per cycle | 0.5 | `make test-rob_rate` |
| Record rate through AXI, always ready / ready half the time | 0.500 / 0.248 records per cycle | 0.25 at half ready | `make test-dma_rate` |
| Full build, setup slack at 2,000 ps, slow corner, synthesis estimate, units kept apart | met with 109 ps to spare (786,053 cells), each unit built for 1,800 ps | 0 ps or better | `make synth-full` |
| Minimal build, the same | met with 118 ps to spare (729,412 cells) | 0 ps or better | `make synth-minimal` |
| Top-level tests on the synthesized netlist of the minimal build (729,412 cells) in the second simulator, from random state | 72 of 74 pass and the 2 known failures (`live_time_min`, `live_time_offset_min`) fail as on the RTL, every run log the same as the RTL run's; model built in 51 s with 4.0 GB, runs 1,025 s in all, at most 69 MB each | one top-level test passes | `make gate-test-minimal TEST=all` |
| Top-level tests on the synthesized netlist of the full build (786,053 cells), the same way | 72 of 74 pass and the 2 known failures (`live_time`, `live_time_offset`) fail as on the RTL, every run log the same as the RTL run's; model built in 57 s with 4.5 GB, runs 2,090 s in all, at most 61 MB each | one top-level test passes | `make gate-test-full TEST=all` |
| Timing margin of `kp_channel` at 2,000 ps, slow corner, built for speed | worst slack 702 ps, no endpoint under 200 ps, on 529f626 | 200 ps on every endpoint | `make margin TOP=kp_channel` |
| Timing margin of `kp_tree` at 2,000 ps, slow corner, built for speed | worst slack 434 ps, no endpoint under 200 ps, on 7c9100f | 200 ps on every endpoint | `make margin TOP=kp_tree` |
| Timing margin of `kp_rob` at 2,000 ps, slow corner, built for speed | worst slack 935 ps, no endpoint under 200 ps, on 7c9100f | 200 ps on every endpoint | `make margin TOP=kp_rob` |
| Timing margin of `kp_dma` at 2,000 ps, slow corner, built for speed | worst slack 875 ps, no endpoint under 200 ps, on 323b7a8 | 200 ps on every endpoint | `make margin TOP=kp_dma` |
| Timing margin of `kp_csr` at 2,000 ps, slow corner, built for speed | worst slack 531 ps, no endpoint under 200 ps, on 7c9100f | 200 ps on every endpoint | `make margin TOP=kp_csr` |
| Timing margin of `kp_wave` at 2,000 ps, slow corner, built for speed | worst slack 857 ps, no endpoint under 200 ps, on 323b7a8 | 200 ps on every endpoint | `make margin TOP=kp_wave` |
| Timing margin of `kp_hist` at 2,000 ps, slow corner, built for speed | worst slack 427 ps, no endpoint under 200 ps, on 7c9100f | 200 ps on every endpoint | `make margin TOP=kp_hist` |
| Timing margin of `kp_rate` at 2,000 ps, slow corner, built for speed | worst slack 776 ps, no endpoint under 200 ps, on 7c9100f | 200 ps on every endpoint | `make margin TOP=kp_rate` |
| Timing margin of `kp_coinc` at 2,000 ps, slow corner, built for speed | worst slack 952 ps, no endpoint under 200 ps, on 7c9100f | 200 ps on every endpoint | `make margin TOP=kp_coinc` |
| Use case 5: traces under Poisson traffic on all 16 channels, prescales 0 to 16, six trace shapes, AXI ready low in runs of up to 200 cycles on both rings | 436 traces compared bit for bit with the port samples, 2,490 records with CAPTURED checked | every sample matches | `make test-top_capture_poisson` |
| Waveform capture alone (`kp_wave`, two engines and the history), slow corner, synthesis estimate | met with 201 ps to spare, 12,793 cells, 8 of them memory macros, on 323b7a8 | 0 ps or better | `make synth-full TOP=kp_wave` |
| CI from a clean clone with an empty HOME (lint, elaboration, 241 tests with coverage of which four are known failures, 38 mutant rows, six proofs with their cover tasks and their simulator twins on ten tests) on 8 cores shared with layout and netlist runs | 2,726 s | about 30 minutes | `bash .ci/run` |
| Line coverage of the RTL, every test merged, 4 exclusions with reasons | 100.0% (2,848 of 2,848 lines) | 90% | `make coverage` |
| Branch coverage of the RTL (arms of `if` and `?:` in procedural code), the same run | 99.9% (1,067 of 1,068 arms, the missing one the saturation of TREE_FAULTS) | 90% | `make coverage` |
| Cover points of the test plan (requirements corners, use-case outcomes, drops) | 35 of 35 reached | every point | `make coverage` |
| Mutant rows (deliberate test bugs on copies of the RTL), 38 rows over every unit | 33 killed, 2 waived, 3 proved equivalent | every row killed, at most 2 waived | `make mutants` |
| Surviving mutant rows M027 and M036 against the design, Yosys equivalence passes with the changed register unmatched, and M032 and M045 on a miter with reset in the first cycle, k-induction at depth 3 | all four equivalent, M032 in 5 to 11 minutes, M045 in about 1 minute | proved equivalent or killed | `make mutant-proofs` |
| Formal proofs at small sizes: forest traversal of two trees of depth 3 (bounded, 16 cycles), reorder-buffer order and exactly-once retire (bounded, 20 cycles), live plus dead equals elapsed (unbounded), histogram bin counts (unbounded), the record ring's head and burst order and the drop total handed to the rate unit (unbounded, k-induction at depth 4, 8 to 20 minutes under load), each with its cover task | all pass | every proof passes | `make formal` |
| The same properties as concurrent SVA in the second simulator, on ten unit tests | all pass | every test passes | `make formal-sva` |

## Layout

At about 750,000 cells the whole block is far past what one layout run
takes, so it is laid out unit by unit, every unit from the same flow settings
(`syn/config.mk`) and constraints (`syn/constraints.sdc`). Each unit is
synthesized alone, placed and routed on ASAP7 at 2,000 ps, and timed on
extracted wires at the slow (WC) and fast (BC) corners. Every port has its
own minimum (50 ps) and maximum (400 ps) delay, counted from the clock edge
at a register of the unit, and the reset is timed like any other input. A
layout passes when every net is routed, the router leaves no DRC violation,
no setup or hold slack is negative at either corner, and no port lacks
either delay. `make equiv-full TOP=unit` then proves the routed netlist equal
to the RTL, and `make reset-x-full TOP=unit` starts the netlist from unknown
state in the simulator, holds reset for 16 cycles and checks for 16 cycles
after it that every control output is known. With `NETLIST=synth` both run
on the synthesized netlist instead.

In the block every unit hangs off one balanced clock tree, so the register
in the next unit that drives an input port, or takes an output, sees the
clock edge when the registers of this unit do. A unit laid out alone builds
its own tree, and on a large die that tree is slow: the 128 macros of
`kp_hist` spread its registers over a 1.2 mm die, and the clock reaches them
856 to 900 ps after the clock port at WC. With the port delays counted from
the clock port, the 50 ps minimum input delay had to be padded out to the
insertion delay at BC with chains of about 30 hold buffers, and the worst of
those input paths then missed setup at WC by 11.9 ps. The constraints therefore
give every port delay against the clock at one register of the unit, which
each corner times with its own tree. Before the tree is built the clock is
ideal and the delays read as before. Every unit below was laid out again
under these constraints.

A unit grows by half or more in layout, nearly all of it hold buffers. The
50 ps clock uncertainty counts against hold too, so at the fast corner a
register fed from another register through little or no logic needs one or
two buffers. The times are wall-clock times on a shared 8-core machine with
3 cores for the layout (`PNR_CORES=3`), and they moved by a factor of four
with the load of the machine.

| Unit | Cells, synthesis / layout | Cell area, um^2 | Setup WNS / TNS at WC, ps | Hold WNS / TNS at BC, ps | Router DRC, unrouted nets | Layout time | Equivalence, routed | Reset from X, synthesized / routed | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| `kp_channel` | 31,931 / 50,747 | 6,128 | 244 / 0 | 5.4 / 0 | 0, 0 | 4 min | pass, 37 s | pass / pass | 529f626 | `make pnr-full TOP=kp_channel`, `make equiv-full TOP=kp_channel`, `make reset-x-full TOP=kp_channel` (also `NETLIST=synth`) |
| `kp_rob` | 20,580 / 40,377 | 5,101 | 786 / 0 | 5.0 / 0 | 0, 0 | 5 min | pass, 75 s | pass / pass | 69e7c42 | `make pnr-full TOP=kp_rob`, `make equiv-full TOP=kp_rob`, `make reset-x-full TOP=kp_rob` (also `NETLIST=synth`) |
| `kp_dma` | 28,275 / 47,783 | 5,867 | 639 / 0 | 7.7 / 0 | 0, 0 | 3.5 min | pass, 22 s | pass / pass | 323b7a8 | `make pnr-full TOP=kp_dma`, `make equiv-full TOP=kp_dma`, `make reset-x-full TOP=kp_dma` (also `NETLIST=synth`) |
| `kp_csr` | 33,122 / 54,108 | 5,656 | 502 / 0 | 7.1 / 0 | 0, 0 | 4 min | pass, 42 s | pass / pass | 7c9100f | `make pnr-full TOP=kp_csr`, `make equiv-full TOP=kp_csr`, `make reset-x-full TOP=kp_csr` (also `NETLIST=synth`) |
| `kp_rate` | 33,775 / 50,081 | 6,120 | 433 / 0 | 7.2 / 0 | 0, 0 | 8 min | pass, 2 min | pass / pass | f18889d | `make pnr-full TOP=kp_rate`, `make equiv-full TOP=kp_rate`, `make reset-x-full TOP=kp_rate` (also `NETLIST=synth`) |
| `kp_coinc` | 6,018 / 8,708 | 975 | 854 / 0 | 5.4 / 0 | 0, 0 | 4 min | pass, 22 s | pass / pass | 69e7c42 | `make pnr-full TOP=kp_coinc`, `make equiv-full TOP=kp_coinc`, `make reset-x-full TOP=kp_coinc` (also `NETLIST=synth`) |
| `kp_wave` | 12,793 / 20,952 | 4,841 | 888 / 0 | 5.0 / 0 | 0, 0 | 4.5 min | pass, 11 s | pass / pass | 323b7a8 | `make pnr-full TOP=kp_wave`, `make equiv-full TOP=kp_wave`, `make reset-x-full TOP=kp_wave` (also `NETLIST=synth`) |
| `kp_hist` | 39,852 / 70,133 | 441,666 | 282 / 0 | 1.2 / 0 | 0, 0 | 15 min | pass, 47 s | pass / pass | f18889d | `make pnr-full TOP=kp_hist`, `make equiv-full TOP=kp_hist`, `make reset-x-full TOP=kp_hist` (also `NETLIST=synth`) |
| `kp_tree` (16 slots) | 56,194 / 77,368 | 9,714 | 282 / 0 | 4.6 / 0 | 0, 0 | 8 min | pass, 3 min | pass / pass | f18889d | `make pnr-full TOP=kp_tree UNIT_PARAMS=NUM_SLOTS=16`, `make equiv-full TOP=kp_tree UNIT_PARAMS=NUM_SLOTS=16`, `make reset-x-full TOP=kp_tree UNIT_PARAMS=NUM_SLOTS=16` (also `NETLIST=synth`) |
| `kp_tree` | 88,246 / 125,336 | 14,843 | 263 / 0 | 3.3 / 0 | 0, 0 | 9 min | pass, 82 s | pass / pass | 182e6cc | `make pnr-full TOP=kp_tree OR_SEED=2`, `make equiv-full TOP=kp_tree`, `make reset-x-full TOP=kp_tree` (also `NETLIST=synth`) |

The cell counts and areas after layout include the memory macros of
`kp_rob` (4), `kp_tree` (4), `kp_wave` (8) and `kp_hist` (128). Every row
is at the sizes of the full build but the first `kp_tree` row, which has 16
slots in place of 32 (`UNIT_PARAMS=NUM_SLOTS=16`). At full size `kp_tree`
routed every net with the router's default seed but left 12 violations along
the pin edge of one table macro on M4 (end-of-line and metal spacing, and
two shorts on which extraction stopped). With the detailed router's seed set
to 2 (`OR_SEED=2`) it routed clean. Each row names the commit it ran on. The
RTL of each unit is the same at that commit as in the release (42f3e41), so
every row is a layout of the released unit. The rows of `kp_channel`,
`kp_csr`, `kp_dma` and `kp_wave` were run again for the release, because their
RTL had changed since their earlier rows.

Both synthesized builds of the whole block also leave reset with every
control output known (`make reset-x-full NETLIST=synth` and
`make reset-x-minimal NETLIST=synth`). The AXI write data and WLAST stay
unknown until the first burst, which AXI allows while WVALID is low.

The synthesized netlists of both builds also pass the top-level tests
(`make gate-test-minimal TEST=all`, `make gate-test-full TEST=all`). The
second simulator reads the netlist with the kit's cell models and our macro
models, and the C++ testbench is built against it unchanged, starting from
random state with the seeds of `make test`. All 67 tests of each build ran,
and every log compared with an RTL run of the same test was the same, so the
three known failures of each build fail there in the same way. See
`doc/test_plan.rst`, section Tests on the netlist.

Not run:

- `kp_top` as one layout, for its size. The unit layouts stand in for it,
  with the paths between units budgeted by the port delays of the
  constraints.

## Pile-up recovery

Pile-up recovery by tail extrapolation, the first feature of the later work,
was built after the release (`doc/interface.rst`, section Pile-up recovery,
and `doc/design.rst`). With `CH_RECOVER.RECOVER` clear, as after reset, every
event is judged as in release 1.0, and every test of the release passes
unchanged. Its decay test (`CH_RECOVER_CHECK`) is off while `CHECK_MARGIN`
is 0, as after reset. The figures below were measured on the RTL of commit
d824bc9, the first with the whole feature and its decay test, except
`make top-psd-recover`, which ran on caa5251. That commit read the decay
test's check window from 32 more history entries instead of the delay line,
and gives the same records and substitutes in every unit and top-level test.
The rows of the results table that name recovery were measured there too.
The other rows of the results and layout tables are those of the release and
were not run again.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Directed recovery tests on both builds: the cut at `RECOVER_MIN` - 1, `RECOVER_MIN` and the last span sample, `CUT_BACK` 0 and 15, `FIT_LOG2` 0 and 4, gaps and over-range in the level window and after the cut, saturated and third pulses, a stuck bit at each of the 32 indices before the cut, the falling-tail margin on both sides, ramps after the trigger with and without a second pulse, negative levels, commits, bank swaps and resets in mid-recovery, the new registers; the decay test's margin on both sides, gaps and the qualifying peak at the check window, ramps with a second pulse, `CHECK_MARGIN` 0 and commits while a recovered event is open | all 16 runs pass, every record equal to the model's and to the test's own replay of the rules; every ramp event of `top_recover_ramp`, and of `top_recover_check` with the decay test on, REJECT; every stuck bit STUCK | every event as the specification predicts | `make test-top_recover_cut`, `make test-top_recover_check` and the other `top_recover_*` tests |
| Random recovery and decay-test settings and gates under Poisson pulses, with commits, gaps and over-range | 388 of 1,560 events recovered on each build, 178 of them with the decay test on and 37 refused by it, every record equal to the model's | every record as the model predicts | `make test-top_recover_random` |
| The engine alone against the testbench's own reference, at the channel's lags and at the shortest ones | 8 runs pass; in the directed run 117 events recovered (33 with the decay test) and 35 refused (25 by the decay test alone) | every substitute as the reference predicts | `make test-recover_directed` and the other `recover_*` tests |
| Synthesis of `kp_channel` with recovery, slow corner | met with 198 ps to spare, 37,600 cells, 11,227 registers (31,931 and 9,379 in the release) | 0 ps or better | `make pnr-full TOP=kp_channel` (its synthesis step) |
| Layout of `kp_channel` with recovery | 60,191 cells, 7,304 um^2, setup WNS 230 ps and hold WNS 5.7 ps with no negative TNS, no router DRC, no unrouted net, 3.4 min | clean at WC and BC | `make pnr-full TOP=kp_channel` |
| Routed `kp_channel` with recovery against its RTL, and reset from X | equivalent with x free, 39 s; reset from X passes on the synthesized and the routed netlist | pass | `make equiv-full TOP=kp_channel`, `make reset-x-full TOP=kp_channel` (also `NETLIST=synth`) |
| Timing margin of `kp_channel` with recovery, built for speed | worst slack 629 ps, no endpoint under 200 ps | 200 ps on every endpoint | `make margin TOP=kp_channel` |
| Timing margins of `kp_csr` and `kp_rate` with the new registers and counts | worst slack 470 ps and 808 ps, no endpoint under 200 ps | 200 ps on every endpoint | `make margin TOP=kp_csr`, `make margin TOP=kp_rate` |
| Minimal build with recovery, synthesis estimate | met with 71 ps to spare (832,090 cells) | 0 ps or better | `make synth-minimal` |
| Full build with recovery, synthesis estimate | met with 123 ps to spare (896,576 cells) | 0 ps or better | `make synth-full` |
| Mutant rows on the new lines (M043 to M050) | 6 killed, M045 and M049 proved equivalent on a reset miter (M049 at induction depth 8) | every row killed or proved | `make mutants`, `make mutant-proofs` |
| CI from a clean clone with an empty HOME on commit 0011072 (the RTL of d824bc9): lint, elaboration, 274 tests with coverage (six known failures, the four level-only live-time runs and use case 2 with recovery on both builds), 46 mutant rows, the proofs and their twins, on 8 cores shared with long runs | 1,951 s; lines 100.0% (3,013 of 3,013), branches 99.9% (1,139 of 1,140), 36 of 36 cover points; 39 rows killed, 2 waived, 5 proved equivalent | about 30 minutes; 90% of lines and branches; every row killed or proved, at most 2 waived | `bash .ci/run` |

Recovery costs about 5,700 cells and 1,850 registers a channel, most of them a
43-sample history of the live stream in the engine and a 9-deep level line,
which let the cut search run nine cycles behind the live stream, where the
trigger is already known. The decay test adds about 460 cells and 160
registers of them, because it reads its check window from the integrators'
delay line, one flop after the integrators do, rather than from a longer
history.

## Known issues

| Item | Reason |
|---|---|
| Use case 2 with pile-up recovery | With recovery and its decay test on, 3 of 1,606 harmed events of the use-case-2 mix are classified, two GAMMA and one NEUTRON (`make test-top_use_case_faults_recover`, a known failure on both builds). Each holds two pulses 3.4 to 6.5 samples apart, too close for the second to stand `PU_THR` above the first's fall, so it gives no edge, and a later pulse in the tail gate that is recovered. Only that later edge counts, so the early pulse stays in the samples before the cut. No edge rule sees such a pair (review finding PR4), and without the later pulse the rules give the event no reason with recovery on or off. The model predicts the same records. Every ramp after the trigger that harms an event is now REJECT: before the decay test, 28 such events and a slow ramp under `DRIFT_SLOPE` were classified, 15 of the 32 then NEUTRON. |
| Live time of use case 3 with `STEP_ARM` clear | With the level re-arm alone live time misses 0.1% at 2 Mcps per channel: up to 0.54% and 0.92% on the whole-LSB lanes of the harness over 50,000-cycle intervals and 0.155% over 1,000,000-cycle intervals, and up to 0.34% and 0.91% on lanes with fractional offsets (results above). The noise of the 256-sample average (0.19 LSB rms at 3 LSB noise) carries the re-arm across a code edge, and at 2 Mcps a moved re-arm now and then decides whether the next pulse arms, which costs a whole event, about 0.5% of an interval's live time. With `STEP_ARM` set a steep pulse arms by its raw step without waiting for the re-arm, and the wait counts as live, which takes the baseline out of that decision, and a step arm searches its trigger on the CFD of the signal measured from the sample before the arm, where the baseline cancels (doc/design.rst, section Baseline and live time at high rate). What is left is one cycle now and then, where the level rule arms one index ahead of the step rule on a first sample at the threshold. |
| Shift test and slow tails | The shift mean includes the event's own tail after the last gate, so `SHIFT_LIMIT` must clear the tail of the largest clean pulse (about 10 LSB for a 3000 LSB neutron and a 200-sample gate). A ramp that adds less than that by the end of the gate passes unflagged. Measuring later would move the class past the 40-cycle budget. |
| Pulses under the arm threshold | The level freeze starts at `ARM_THR`, or at half of it with `FREEZE_HALF`, so a pulse that never reaches that level, and cannot arm, is averaged into the baseline with its whole area. Pulses of 30 to 45 LSB against `ARM_THR` 50, one per 300 samples, move the baseline by 6.1 LSB with the bit clear and 0.36 LSB with it set (`make test-fe_freeze_half`). Pulses under half the threshold are not caught by either. |
| Small pile-up | A pulse that never stands `PU_THR` above the tail it rides on gives no edge, so it sets no pile-up reason and can still move the SHIFT mean, by up to about half the threshold for the use-case shapes. An event whose own pulse stays below `PU_THR` has no peak, so a later pulse in its gate does not set PU_IN. |
| Capture outcomes under back-pressure | The cycle an engine becomes free is not fixed by the specification, so the top-level checker lets the design settle a candidate whose engine may or may not be free. Under AXI back-pressure that is about half the candidates (`make test-top_capture_poisson`), with the bus always ready 2 % (`make test-top_capture_poisson_ready`). |
| Class latency for large bursts | A burst of seven events closing together with k = 2 takes 37 cycles after close, which with the 5-cycle close lag can reach 42 cycles from the last gate, over the 40-cycle target. Sixteen simultaneous closes measured 41 cycles (`make test-top_close_all_min`). The use-case run stays at 19. |
| Coverage of continuous assignments | Verilator's line and branch coverage has points in procedural code only, so logic written as continuous assignments (including their `?:`) is not measured by these figures. Toggle and expression coverage were not run. |
| Bounded formal proofs | The forest proof holds to 16 cycles after reset and the reorder-buffer proof to 20, not beyond. On the reorder buffer the unbounded engines did not close (ABC's pdr was still working after ten minutes, and k-induction failed from an unreachable state), and the forest proof is sized so that every result falls inside its depth. Each proof runs at small sizes with narrow values (see `doc/test_plan.rst`, section Formal proofs). |
| Scope of the DMA proof | The DMA proof runs with the ring at base 0, rings of 8 or 16 slots, register writes only, the trace ring unused and reset in the first cycle only. Its order proof closes only with helper invariants that name registers of the ring, so a change of the ring's RTL may need them updated. The record balance (once a ring is idle, the records taken equal `WRITTEN` plus the three drop counts) did not close by k-induction in the time available, because the induction also needs the write sequencer's queues tied to the staging pointers. It is checked in every test by a bound checker, not proved. Its cover task does not reach a wrap of the ring, which needs about 30 cycles from reset. The order task took 8 to 20 minutes on the loaded 8-core machine, over the few minutes aimed at for each proof, so it has a wall of 1,800 s (see `doc/test_plan.rst`, section Formal proofs). |
| Unit references share an author with the RTL | The unit testbenches of the DMA, integrators, trigger, restorer, pile-up inspector, histograms, rate unit, coincidence and waveform capture were written by their designers. The top-level model, written from the specification alone, checks the same units end to end. |
| Stuck bit folding a large pulse | The span verdict sees a fold by a rise from below the baseline or by a fall of half the bit's weight. Under a pulse far above the bit's weight (bits 11 and 12 under 4,000 to 12,000 LSB) the folded top can stay above the baseline and the falls stay under half the weight, so such an event carries no STUCK. It still gives a peak and a second edge, and the pile-up inspector rejects it with PU_IN (`make test-top_fault_stuck_sweep`: 31 such events, none NEUTRON). A pulse that barely crosses the edge of a bit, on a lane whose level lies within about a quarter of the bit's weight above the floor of its block, can fold without either step and pass. |
| Stuck bit outside the span | A pulse that arrives in the last samples of the gate can fold after the span ends, which changes the event's tail without leaving a step inside the span. Such a pulse is pile-up as well, so PU_IN usually rejects the event, and in the sweep's one case (bit 9 at 1) DRIFT and PU_IN did (`make test-top_fault_stuck_sweep`). |
| Intermittent stuck bit | The hold window sees a bit inside the noise that sticks or comes free inside a span, but a higher bit (5 to 12) that does so often leaves only a step or a spike, which no rule sees. SHIFT rejects most such events, and at the seed of `make test-top_fault_stuck_loose` all of them, but not every one: a bit 11 or 12 stuck at 1 whose step triggers an event of its own, or a bit 5 or 7 stuck at 1 that turns one noise sample into a spike, can give an event without a reason, and it can be NEUTRON (channel 9 of the binary of `make test-top_fault_stuck_loose_min` run with `+seed=42`; doc/design.rst, section Intermittent stuck bits). The hold window itself is only sound for bits inside the noise, so `NOISE_BITS` must follow the lane's noise (`make test-trig_stuck_loose`). |
| STUCK on pile-up at the end of a span | The span verdict assumes that the event's own pulse decays inside the span. A second pulse that starts in the last one to four samples of the span can jump over a whole block of a middle bit, so that this bit keeps one value while a higher bit changes, and an event on a clean lane gets STUCK. The event also has PU_IN, so it is REJECT either way, but it is counted under the wrong reason. The stuck tests report it as a STUCK on a clean lane at some seeds, for example the binary of `make test-top_fault_stuck_loose_min` run with `+seed=44` (channel 15). |
| Step rules and pulse shape | The fall rule assumes that a pulse falls by less than half its height between two samples. A detector with a faster decay at 500 MS/s would see its own large pulses flagged STUCK when they stay inside one block of a bit. Both step rules are off with `PU_THR` at 0. |
| Gate-level model of the whole block | The second simulator's own check of its build gave no verdict on either whole-block netlist, so the gate-level model is checked only by the tests themselves, and a planted fault on an AXI data bit was caught. Verilator, which would give an independent model, was not run on the whole block: on `kp_rob` alone (20,600 cells) it took 32 s and 690 MB to verilate and 51 s to compile, and the builds are 34 and 37 times larger. The bound checkers do not run on a netlist, since it has none of the signals they watch. No test has run on a routed netlist of the whole block, which has no layout. |
| Layout of `kp_tree` | At full size `kp_tree` routes clean only with the detailed router's seed set to 2 (`make pnr-full TOP=kp_tree OR_SEED=2`). The default seed left 12 violations at the pin edge of one table macro, and under the earlier constraints, which timed the ports from the clock port, the unit did not route at all (1,080 violations and unrouted nets). No seed but these two has been tried. |
| Timing margins before layout | Both builds meet 2,000 ps in the synthesis estimate, the full build by 109 ps and the minimal build by 118 ps, with each unit built for 1,800 ps. Built for 2,000 ps, the balanced synthesis trades spare time for area until each unit's slack is near zero, and the whole block's slack then moved between -271 ps and +8 ps from one small change of the RTL or of the synthesis settings to the next, so that figure is not a margin (see `tools/README.rst`). The paths those runs ended on were shortened in the RTL: the trace ring's issue sums in `kp_dma` and the alarm window count in `kp_rate`. Built for speed under the synthesis constraints, each unit in the results table leaves at least 427 ps with no endpoint under 200 ps. The worst path of `kp_hist` ends in one gate that drives the address of 16 memory macros with a slew far over the library's limit, which layout repairs, so its figure is low rather than high. Built whole (`make margin TOP=kp_top`, run before the margin build took the synthesis constraints), the block's worst slack read -1,302 ps with 3,627 endpoints under 200 ps, because that build leaves wide nets to layout unbuffered (thousands of nets over the library's slew limit, such as one gate driving the addresses of 48 histogram macros) while the report still times them. Its own estimate with those buffers put the block's period at 1,517 ps. The unit figures stand in for the block, with the paths between units budgeted by the 400 ps port delays of the constraints. These figures rest on estimated wires, before layout. |

The team's tools and which step each runs are listed in `tools/README.rst`.
