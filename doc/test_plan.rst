Top-level test plan
===================

The top-level testbench drives ``kp_top`` through its ports only and checks
what comes out against one transaction-level model written from the interface
specification. It runs on Verilator (for coverage) and is plain C++17, so the
same harness builds under the second simulator, where ``top_single_pulse_min``
and ``top_close_two_min`` pass (``make sim-NAME``). The other top-level tests
have not been run there yet.

How the testbench works
-----------------------

Every cycle the harness drives the sixteen converter lanes, the APB master and
the AXI slave, clocks the design, and then steps the model with the same
samples. A register write that completes at edge ``w`` is applied to the model
after the model has taken sample ``w``, which is how the specification times
COMMIT and SWAP. A CTRL write is the exception. It is applied before sample
``w``, because RUN governs arming from index ``w``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Piece
     - What it does
   * - ``dv/model/kp_forest``
     - Forest traversal from section Classification: THRESHOLD and RATIO tests,
       reject leaves, score sum and thresholds. A tree visits at most five node
       words, LEAF words included, and following a node child from the fifth
       is the sixth test (reject leaf and table fault). It also reports the
       tests taken and the features read per tree, for the forest's unit
       testbench.
   * - ``dv/model/kp_model``
     - Per channel, sample by sample: restorer with its 16-sample guard, block
       average, level freeze and the ``n + 4`` rule; conditioned signal; arm;
       CFD trigger and fine time; arm timeout; event end, live and dead;
       gates, peak, rise and ToT; close-time reasons; the forest on the bank
       latched at the trigger; close order; record encoding with SEQUENCE;
       table load rules, VALIDATE, CLEAR and SWAP with the 32-cycle hold of
       the old bank; the time base and its PPS load. The commit's dead indices
       and the indices after reset and after a trigger that cannot arm are
       modelled. The lane detectors are exact: stuck-bit windows and the
       stuck verdict over each event's span, over-range runs, GAP_SEEN, drift
       by distance and by slope on the baseline of index ``t + 1``, and the
       BL_REF capture as RUN rises. So is the pile-up inspector: its edge
       detector, PU_PRE, PU_IN, PU_POST and the shift test with its abstain
       value. Gate words follow their enable bit, and a word the register
       refuses leaves the shadow as it was. A commit is not taken at
       ``t + 2`` to ``t + 8``. Each event keeps why the restorer was frozen in
       the 16 candidates before its arm, for the corner tests. The re-arm
       condition of section Arm and stuck windows that end only on a sample
       under the arm threshold are in the model behind switches in
       ``BuildOptions``, which go on with the design's change. Pile-up
       recovery is modelled in full: the first PU_IN edge, the cut, the level
       and the six conditions with the decay test judged last, the substitute
       stream read by every feature, GAP, OVERRANGE and the span's range and
       step rules judged before the cut, SHIFT abstaining and record bit
       RECOVERED. Each event keeps the edge, peak, reference, cut, level,
       check level, whether it latched the decay test on and the first
       condition that failed, for the directed tests. A ``CH_RECOVER`` word
       with ``FIT_LOG2`` above 4 is refused.
   * - ``dv/tb/kp_stimulus``
     - Two-exponential pulses (rise 1, fast 3 and slow 40 samples; slow share
       5 % for gamma-like and 25 % for neutron-like), 3 LSB Gaussian noise and
       a per-lane offset, Poisson arrivals, and fault windows (valid gaps,
       over-range runs, stuck bits, baseline ramps, undershoot, and muons held
       at full scale with over-range for 40 samples). Every lane draws from a
       seed named after the lane and the test seed. It also gives the
       noise-free level of the lane, each pulse on its own and the samples a
       stuck bit changed, for the harm check.
   * - ``dv/tb/kp_axi_slave``
     - Host memory behind an AXI4 write slave. AWREADY and WREADY can be low
       half the time in runs of up to 1,000 cycles. B responses are delayed at
       random and interleaved across IDs, in order within an ID. SLVERR or
       DECERR is injected by burst number, and stray responses by cycle. It
       checks the master's side: burst shape, 256-byte boundaries, at most
       eight bursts in flight, valid held until ready, and WLAST.
   * - ``dv/tb/kp_harness``
     - APB driver (an access can start in the first cycle after reset), host
       ring consumer (reads HEAD, copies the records from the tail, writes
       TAIL), record checker and counter checks, and a cycle watchdog.
   * - ``dv/model/kp_model_coinc``
     - MULT and VETO of every trigger from all triggers within its own
       ``W``, with the ``t + 11`` rule for COINC_WINDOW writes. It is on in
       the coincidence tests only, until the design's full build has the unit.
   * - ``dv/model/kp_model_hist``
     - Spectra and PSD map of both banks, replayed after the run on the
       retired records in order. Snapshot and boundary swap split the records
       at the sequence numbers the design reports, and the ratio bin is the
       seven-step search as written, so decreasing boundaries are covered.
   * - ``dv/model/kp_model_rate``
     - Latch edges, elapsed, live and dead per interval from the model's
       per-index live count, and the class, veto, reason and RECOVERED counts
       of a range of records.
   * - ``dv/tb/kp_true_live``
     - The harness's own live time of a lane: the arm, re-arm, step-arm,
       trigger and event-end rules applied to the samples it drove, above the
       lane's true offset, or to the noise-free pulse sum. It keeps no
       baseline of its own, and a step arm's CFD is measured from the sample
       before the arm as the text says.
   * - ``dv/model/kp_model_wave``
     - Waveform capture from its section: prescale counts read at ``t + 11``,
       candidates decided at ``t + 12`` in channel order, two engines, trace
       sequence numbers, and the shape in force at each decision.
   * - ``dv/tb/kp_trace_ring``
     - Host side of the trace ring (AXI ID 1): reads HEAD, splits the slots
       into traces by their headers, writes TAIL. It keeps every raw port
       sample, checks each trace against them, and checks CAPTURED, the
       capture counters and the trace ring counters.
   * - ``dv/uc3/psd_reference.py``
     - The floating-point reference classifier of use case 3 (NumPy).

The record checker walks the host's records in ring order against the model's
events in close order. Every field is compared, SEQUENCE, SHIFT, PU_POST,
RECOVERED and the reserved bits 237 to 239 included, and FOREST and TABLE are compared too when a close-time reason has
cancelled the forest (they must then be clear). At the
end of a test every channel's TRIGGERS must equal the model's triggers, and
WRITTEN plus DROP_FULL, DROP_ERROR, DROP_DISABLED and every channel's ROB_DROP
must equal the total, so each trigger gives exactly one record or one counted
drop.

Slot release
~~~~~~~~~~~~

A slot is held from its trigger until the edge given in section Late fields
of the interface specification. The specification gives the coincidence
result's edge, but counts PU_POST, SHIFT and the class from the close or from
the edge the span's last sample is integrated, and places admission only
within 40 edges of the close. The model therefore knows the free edge only
when the coincidence result comes last and no other slot can be due with it.
Otherwise it bounds the due edge with the figures of the specification and
adds the wait behind up to 31 other slots. The close is taken at most 81
edges after index ``t + Eclose``, from the integrators' delay line in the
design description, and the class within 104 edges of the close.

The slots are seen as they stand two cycles after the index that could arm. A
pulse that would arm only if a slot in its band were free makes the stimulus
ambiguous. The model counts those cases and a test fails on any unless it says
it expects them. An event lasts at least 65 samples past its close, so random
stimulus reaches this case only with short gates, long late fields and pulses
close together, which ``slot_free_late`` sets up on purpose.

Commits under a valid gap
~~~~~~~~~~~~~~~~~~~~~~~~~

The harness makes every lane invalid from 20 cycles before a COMMIT write until
two edges after it. The restorer then begins its first window at the first
valid candidate after the gap, whichever cycle the channel took its set in.
This keeps the other tests independent of the commit timing of the restorer,
which ``baseline_commit`` checks on its own with plain commits.

Standard settings
~~~~~~~~~~~~~~~~~

Unless a test says otherwise, every channel runs with a 64-sample baseline
window, arm threshold 40 LSB, freeze timeout 256, CFD fraction 16/64 and delay
3, arm timeout 32, holdoff 64, total gate [-8, 199], short [-8, 12], tail
gates from 13, 30 and 60 to 199, peak window [-4, 20] and ToT threshold 40 LSB.
BL_REF is the lane offset. CH_DRIFT and CH_FAULT are 0, so the drift,
stuck-bit and over-range run detectors are off, and the pile-up threshold and
SHIFT_LIMIT are at their top values. These flags only appear in the tests
written for them, although the SHIFT field is measured on every event. Every
window is written with its enable bit set. Bank 1 holds eight trees that split on
peak and then test ``100*tail1 >= b*total``, and the run starts on bank 1
because bank 0 is active after reset and cannot be loaded.

Use-case settings
~~~~~~~~~~~~~~~~~

The use-case-2 tests turn every detector on at levels that 3 LSB noise and
clean pulses of up to 3,000 LSB never reach:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Value
     - Why
   * - PU_THR, PRE_WINDOW, POST_WINDOW
     - 40 LSB, 255, 64
     - The pre-gate window covers the tail of a pulse that arrived while the
       channel could not arm.
   * - SHIFT_LIMIT
     - 10 LSB
     - A 3,000 LSB neutron still stands 5 LSB high after a 200-sample gate.
   * - DRIFT_DIST, DRIFT_SLOPE
     - 40 LSB, 4 LSB
     -
   * - HOLDOFF, FREEZE_TIMEOUT
     - 300, 1,000
     - Slow tails stay out of the baseline. The event still ends at ``t + 300``.
   * - OVR_RUN_LIMIT
     - 100
     - Longer than a muon's 40 samples.
   * - STUCK_WINDOW
     - 0
     - A window that ends on a pulse's first samples flags a middle bit (see
       known issues), so only the verdict over each event's span runs.
   * - NOISE_BITS
     - 3
     - The hold window judges the three low bits that 3 LSB noise moves at
       random, and no higher one.
   * - GATE_TAIL3
     - disabled
     - From sample 60, noise drives the tail of a 300 LSB pulse negative
       about one time in fifty.

The tests of ramps after the trigger and of bits that stick inside the span
load the band forest in bank 1 instead. Tree ``i`` (0 to 7) first tests
``PEAK >= 64*(100 + 10i)`` and scores 0 when it fails, then tests
``(200 + 3i)*tail1 >= 100*total`` and scores +1 or -1, with
``NEUTRON_THR`` 4 and ``GAMMA_THR`` -4. Its pulses rise over 0.8 samples and
decay over 5 and 40 samples, with 6% of the amplitude in the slow part for a
gamma and 25% for a neutron, so a clean gamma has a tail1-to-total ratio of
about 0.3, a clean neutron about 0.55, and the trees cut near 0.5.

Harm check
~~~~~~~~~~

The use-case-2 tests judge each event from the stimulus, independently of the
model. An event is harmed when, inside its span, a sample is invalid or
saturated, a stuck bit changed a sample, undershoot drove an enabled tail
integral negative, or the noise-free level (lane offset, ramps and the other
pulses) stands more than 8 LSB from the event's frozen baseline. A pulse that
starts within 3 samples of the event's own pulse merges with it and is no
pile-up, and a pulse under 150 LSB is left out of the level, because its
peak stays under the 40 LSB pile-up threshold. A recovered event is judged on
the indices of its span before its cut, because it reads none after. Every
harmed event must be REJECT in its record and none may be NEUTRON. An event that is not harmed and
has no other pulse from 8 samples before its pre-gate window to 8 samples
after its shift samples is good, and where a test asks for it, no good event
may carry a reason. The check prints how many harmed events the model itself
left without a reason, which tells a gap in the specification from a fault
in the design.

Capture checks
~~~~~~~~~~~~~~

An engine becomes free at the edge after the DMA master has taken the last
beat of its trace, which the specification leaves to the trace ring's traffic.
The capture model therefore holds each busy engine between two edges. It is
surely busy until every beat of its trace could have been taken, and surely
free after the last beat of the trace was written on the bus (the DMA master
took it no later). A candidate that meets
an engine between those edges may be taken or skipped, and the model follows
the design's choice, read from the record's CAPTURED bit or, for a record
that was dropped, from the presence of the trace. Every other candidate is
decided by the model alone, and a design choice that the two edges rule out
fails the test. The tests print how many candidates the design settled.
The earliest edge also follows the trace stream. A trace's last beat is taken
no earlier than ``2*B + 2`` edges after its capture ends (``B`` beats), and no
earlier than ``B`` edges after the last beat of the trace ahead of it, because
traces enter the ring whole in the order their captures end and the DMA master
takes at most one beat a cycle.

Each trace the host reads must belong to a candidate the model took, carry
its SEQUENCE, LENGTH and PRE, arrive in the order the captures end, hold
exactly the 16-bit port words of its samples (0 before reset) and have its
reserved bits and padding clear. WAVE_TAKEN, WAVE_SKIPPED and WAVE_SEQUENCE
must equal the model's, and WRITTEN plus the three drop counters of the trace
ring must equal the traces taken.

The DMA unit bench in ``dv/unit/dma`` checks ``kp_dma`` against its own
reference of the two rings, and two of its tests disable the trace ring
while a trace is split between a burst and staging. In both, the host walks
every trace it reads header by header and compares it sample by sample with
the trace that was sent, and a HEAD that falls inside a trace fails the test.

``dma_trace_cut`` is directed. A trace of 80 samples is written at 0x000 to
0x0BF with ``FLUSH_TIMEOUT`` 600. A trace of 51 samples follows, whose slots
at 0x0C0 and 0x0E0 go out in a burst while its last three slots wait in
staging. The ring is then disabled, DROP_DISABLED must count that trace, and
300 cycles later the ring is enabled and a third trace of 51 samples is
sent, which must be written from 0x0C0 and leave HEAD at 0x160. The case is
run again with the header of another trace staged behind the split one, and
a third time with a disable and enable back to back before that trace's next
beat, whose rest must still be discarded.

``dma_trace_toggle`` disables the trace ring 300 times, with the bus stalling
and bursts in flight, and enables it again after 0 to 300 cycles. Each
disable waits for one of four states: any moment, a split trace whose last
slot is staged, a split trace still arriving, and an open trace behind a
split one. Each state must be hit at least ten times, and at least 50 traces
must be cut after a burst took some of their slots. Both tests pass. In
``dma_trace_toggle`` each state is hit 67 to 84 times, 859 traces are read
whole and 279 are cut after a burst took some of their slots.

Use case 3 reference
~~~~~~~~~~~~~~~~~~~~

``use_case_psd`` drives 6,500 pulses on each channel (104,000 in all) from
fixed seeds: 40 % neutron-like (slow decay 40 samples, slow share 16 %) and
60 % gamma-like (slow decay 30 samples, slow share 8 %), fast decay 3 and rise
1 sample, 3 LSB noise, amplitudes from 100 LSB on a falling exponential
spectrum of mean 400 LSB. Pulses are at least 600 samples apart (mean 800), so
that no pulse lies in another's gates or baseline, because pile-up is the
business of the pile-up inspector and use case 2. Channels use a 256-sample
baseline window. The forest has eight trees: a peak threshold splits two
energy bands, and the last two levels test tail-to-total ratios
(``10000*tail >= b*total`` with tails 1 to 3 in turn), so two tests follow
close.

The testbench writes, next to the run, the settings and forest
(``settings.json``), a window of 576 raw port words around every pulse with its
true population (``pulses.bin``) and the records the host read
(``records.bin``). ``dv/uc3/psd_reference.py`` matches each record to its
pulse, computes the features in floating point from the same samples (the
mean of the 256 samples ending 32 before the pulse as baseline, its own
constant-fraction trigger, then the gate sums and the peak), applies the same
trees with floating-point comparisons, and compares the rate at which true
gammas are classed NEUTRON. ``make top-psd`` runs both and fails when fewer
than 100,000 pulses were recorded or the block's rate exceeds the reference's
by more than 0.1 percentage point. It takes about 15 minutes, so it is not in
CI, where ``use_case_psd_short`` runs the same path on 1,920 pulses.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``make top-psd``, 103,999 recorded pulses
     - Block
     - Reference
     - Limit
   * - Gammas classed NEUTRON (62,407 gammas)
     - 0.306 %
     - 0.298 %
     - reference + 0.1
   * - Neutrons classed GAMMA (41,592 neutrons)
     - 0.291 %
     - 0.279 %
     -
   * - AMBIGUOUS
     - 1.83 %
     - 1.84 %
     -
   * - REJECT (NEG_TAIL of small pulses)
     - 2.73 %
     - 0 %
     -

Pile-up recovery runs
~~~~~~~~~~~~~~~~~~~~~

Four runs measure the targets of pile-up recovery on the use cases. Each turns
recovery on for every channel, with the settings below, and checks every
record against the model like the other top-level runs. We chose the settings
as software would, from the pulse shapes and the noise.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Setting
     - Value
     - Why
   * - PU_THR
     - 40 LSB
     - The use cases' threshold. Use cases 2 and 3 keep the pre-gate and
       post-gate windows of 255 and 64 samples, and use case 1 has neither.
   * - CUT_BACK
     - 2
     - A second pulse of 300 LSB or more stands 40 LSB above the tail by its
       first or second sample, so the cut falls before it starts and the
       level window holds none of it.
   * - FIT_LOG2
     - 4
     - Sixteen samples bring the 3 LSB noise of the level down to 0.75 LSB.
   * - RECOVER_MIN
     - 64
     - The decay test reads the tail ``L + 32`` samples before the cut, so
       its check window starts at least 16 samples after the trigger. That
       is five decay times of the fast component (3 samples), which has then
       fallen to a few LSB even under a 3,000 LSB pulse, and the level
       window, 48 samples after the trigger, sees one exponential.
   * - RECOVER_MARGIN
     - 12 LSB
     - The lowest level since the peak lies up to three noise sigmas below
       the tail, and a falling tail adds a few LSB between the level window
       and the edge.
   * - CHECK_MARGIN
     - 4 LSB
     - On a clean tail the level differs from its prediction by noise alone,
       about 1 LSB rms with 3 LSB noise and ``L`` 16 (section Pile-up
       recovery), so 4 LSB stands four standard deviations clear of it. A
       ramp of 0.1 LSB a sample that runs through both windows adds 3.2 LSB
       to the difference, and more the longer it ran before the check
       window.
   * - R32
     - 29447
     - ``round(2^16 * exp(-32/40))``, the 40-sample decay of the fractions.
   * - Decay
     - 40 samples
     - The slow decay of every pulse of use cases 1 and 2, and of the
       neutrons of use case 3. Its gammas decay over 30 samples, but the
       forest tells the classes apart by the slow component, and a neutron's
       slow share is twice a gamma's. A neutron tail extrapolated with 30
       samples therefore loses more than a gamma tail gains with 40.

``recover_pairs`` (``make recover-pairs``) takes the arrival times and
amplitudes of ``use_case_psd`` on 16 channels, 3,400 pulses each, with half of
them neutron-like, and gives every first pulse a second pulse of 300 to 3,000
LSB (40 % neutron-like) that starts at a uniform point from ``RECOVER_MIN`` to
199 samples after the first, inside the tail gate. The pulse after a pair
comes at least 1,000 samples after the first pulse. The restorer takes in the
part of a large second pulse's tail that follows the event, and 600 samples
after a 3,000 LSB neutron that still moves the next baseline by a few LSB,
which costs the next event's neutrons several points whether or not it is
recovered. The windows of ``pulses.bin`` come from a copy of each lane that
holds the first pulses alone and draws the same noise, so the reference sees
each first pulse as it would have arrived without its second. Where no second
pulse reaches, the copy must give the port's own sample, and the run checks
this at every index. A recovered event with no pulse between its trigger and
its edge is an error. ``dv/uc3/recovery_reference.py`` takes the records with
RECOVERED set and compares the share classed NEUTRON among the recovered
gammas and among the recovered neutrons with the reference on the same
pulses. It fails when the gammas exceed the reference by more than 0.5 point,
when the neutrons fall more than 5 points below it, or when fewer than 20,000
recovered events of a class were seen.

``use_case_psd_recover`` (``make top-psd-recover``) is ``use_case_psd`` with
recovery on and a second pulse, drawn the same way, on half the pulses, which
is about the share of recovered events at 2 Mcps a channel. The script compares
the gammas classed NEUTRON over every event the block classified, so
REJECT left out and recovered events included, with the reference on the same
pulses. It fails above 0.1 point, below 100,000 recorded pulses or without a
recovered event.

``use_case_faults_recover`` is ``use_case_faults`` with the same seed and
recovery on, decay test included. The stimulus also puts ramps of 0.5 and 0.1 LSB a sample, rising
and falling, 10 to 60 samples after a pulse on channels 12 to 15, each taken
back 1,500 samples later. Channels 12 and 13 get a second pulse in the tail
gate from ``RECOVER_MIN`` on, while channels 14 and 15 only have the Poisson
pulses. The harm check judges a recovered event on the samples before its cut
only, because it reads none after. Every event whose model has a PU_IN edge
must be REJECT or RECOVERED in its record, and every event whose model cut
falls before ``RECOVER_MIN`` must be REJECT. From the stimulus alone, when the
first other pulse of an event's span is 300 LSB or more and starts from
``t + 13`` to two samples before the span's end, on a lane with no gap,
saturation or stuck bit there, the event must be REJECT or RECOVERED. It must
be REJECT when even an edge at the pulse's second sample puts the cut before
``RECOVER_MIN``. The run prints the ramp events by slope, with how many were
harmed, recovered, harmed and not REJECT, and NEUTRON.

``use_case_rate_recover`` (both builds, ``make top-long-recover``) is use
case 1 with the pile-up threshold at 40 LSB and recovery on. It needs zero
reorder-buffer and ring drops and ``CLASS_LATENCY_MAX`` of at most 40, and
prints the share of records with RECOVERED set.

The figures below were measured with the use-case settings, the decay test
on. Of the 54,400 pairs of ``make recover-pairs``, 52,535 were recovered and
the other 1,865 are REJECT with PU_IN. The run does not count them by the
condition that refused them. Before the decay test, with ``RECOVER_MIN`` 40,
52,238 were recovered (gammas 0.212 % against 0.257 %, neutrons 97.094 %
against 96.815 %).

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run, events
     - Block
     - Reference
     - Limit
   * - ``make recover-pairs``, recovered gammas classed NEUTRON (26,252)
     - 0.187 %
     - 0.290 %
     - reference + 0.5
   * - ``make recover-pairs``, recovered neutrons classed NEUTRON (26,283)
     - 96.587 %
     - 96.640 %
     - reference - 5
   * - ``make top-psd-recover``, classified gammas classed NEUTRON (58,603,
       of which 30,028 recovered)
     - 0.275 %
     - 0.328 %
     - reference + 0.1
   * - ``make top-psd-recover``, recovered gammas alone (30,028)
     - 0.196 %
     - 0.310 %
     -
   * - ``make top-psd-recover``, recovered neutrons classed NEUTRON (20,147)
     - 96.833 %
     - 96.848 %
     -

``make top-psd-recover`` recorded 104,000 pulses, 51,954 of them with a second
pulse, and recovered 50,175. ``make recover-pairs`` ran 4.1 million cycles in
about 30 minutes and ``make top-psd-recover`` 6.5 million in about 40
minutes, model build included, each on one core of the loaded machine.

``use_case_faults_recover`` fails on both builds with the same records as
the model. All of its PU_IN and ``RECOVER_MIN`` checks hold: 1,806 events
have a PU_IN edge, 755 are recovered and 837 cut before ``RECOVER_MIN``, and
the 1,220 events with a pulse placed in the tail gate (420 of them cutting
too early) are REJECT or RECOVERED as required. Every harmed event among the
119 with a ramp after the trigger is REJECT, and only 5 of the 119 are
recovered. But 3 of the 1,606 harmed events are classified, two GAMMA and
one NEUTRON, and the model gives none of them a reason. Each holds two
pulses 3.4 to 6.5 samples apart, too close for the second to give an edge
after the first's peak, and a later pulse in the tail gate that is
recovered. Only that later edge counts, so the early pulse stays in the
samples before the cut. No edge rule sees such a pair (review finding
PR4), so by the rules an event with such a pair and no later pulse gets no
reason whether or not recovery is on. The harm check counts it all the same,
so the test stays in the known issues.

Before the decay test, with ``RECOVER_MIN`` 40 and no check, 32 of 1,481
harmed events were classified and 15 of them NEUTRON: 28 ramps after the
trigger that fall, or rise more slowly than the tail falls, one ramp of 0.1
LSB a sample under ``DRIFT_SLOPE``, and the same three early pile-ups. A
falling-tail margin of 6 LSB instead of 12 still left 18 and 7.

Running the tests
-----------------

``make test`` runs every test below but those marked as not in CI, which
their own make targets run on the same models. The tests of one build share a
model. A test is registered as ``top_NAME`` on the full
build and ``top_NAME_min`` on the minimal build, takes its name from its
folder, and has a fixed seed in the registry. It prints the seed, ``PASS`` or
``FAIL``, and exits non-zero on failure. The full build is the product, so
every test runs on it, and the minimal build runs them too, with
``minimal_refused`` on top.

A test that fails for a known reason stays in the suite and is listed in
``dv/known_issues.txt`` with the one check it may fail. A check that can be
listed has a name of its own. Its error lines carry the name in brackets
(``[live_time_accuracy]``), and at the verdict the bench prints its count on
a line such as ``CHECK live_time_accuracy: 17 of 32 failed``. The summary
reports a listed test as known only when the run reached its verdict, every
error line is that check's and the check's count equals the verdict's, which
also covers the errors past the first ten that the bench does not print. Any
other error, an assertion, the watchdog, a crash, a time-out, a model that
did not build or a test with no result fails the run as it would for any
other test. A listed test
that passes is reported as fixed, so that its line can be removed.

The time of the top-level suite was measured on one build and one run and
extrapolated, because the machine was shared. Building the two models took
288 CPU seconds. ``poisson_min`` ran 63,330 cycles in 6.9 s of CPU on a quiet
machine and in 10 s under load, and ``use_case_faults_min`` ran 203,330 cycles
in 29 s with its harm check. The 78 top-level tests of this plan, both builds
counted, run 2.29 million cycles, about 330 CPU seconds at 7,000 cycles a
second. On eight cores that adds about a minute and a half to CI for the two
models and the runs together, well inside the ten minutes of lint,
elaboration and test. All 103 top-level tests of both builds, with the
histogram, rate, coincidence and capture tests, took 10 minutes with three
jobs on the shared machine, the two models included.

Long runs
~~~~~~~~~

``make top-long`` runs three tests on the models of the CI tests. On the
release RTL (42f3e41) the three took 16 minutes of wall time together on a
loaded machine.
``make top-long-recover`` runs use case 1 with recovery on both builds, in 9
minutes on the minimal build and 10 on the full build, one core each.
``make top-long-fit`` runs use cases 1 and 2 with the fit on the full build
(section Template fit).

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Result
     - Target
   * - ``use_case_rate_min``
     - 41,400 records checked field by field, 0 ROB and ring drops,
       CLASS_LATENCY_MAX 19
     - 0 drops, 40 cycles
   * - ``use_case_rate`` (full build, coincidence window 255)
     - 41,401 records checked field by field, 0 ROB and ring drops,
       CLASS_LATENCY_MAX 19
     - 0 drops, 40 cycles
   * - ``forest_rate``
     - 103,319 triggers in 2,800,000 cycles (18.45 Mcps), every record
       checked, 0 ROB and ring drops, CLASS_LATENCY_MAX 20
     - 16 Mcps, 0 drops
   * - ``use_case_rate_recover_min`` (recovery and decay test on)
     - 41,400 records checked field by field, 7,751 of them recovered
       (18.7 %), 0 ROB and ring drops, CLASS_LATENCY_MAX 19
     - 0 drops, 40 cycles
   * - ``use_case_rate_recover`` (full build, coincidence window 255,
       recovery and decay test on)
     - 41,401 records checked field by field, 7,770 of them recovered
       (18.8 %), 0 ROB and ring drops, CLASS_LATENCY_MAX 19
     - 0 drops, 40 cycles

Tests on the netlist
~~~~~~~~~~~~~~~~~~~~

``make gate-test-minimal`` and ``make gate-test-full`` run top-level tests on
the synthesized netlist of a build. The netlist is read in the second
simulator with the kit's cell models and the project's own models of the
memory macros, and the testbench is built against it as it is against the
RTL, since the netlist keeps the ports of ``kp_top`` bit for bit. Seeds and
plusargs are those of ``make test``, so every register and memory of the
netlist starts from random state. A test passes on its own checks against
the model and its exit code, as on the RTL. The bound checkers are left out
because they watch signals that the netlist no longer has. ``TEST`` names
the tests (``top_single_pulse_min`` by default) and ``TEST=all`` runs every
top-level test of the build. The target synthesizes first.

Where ``make test`` has left a log of the same test, the target compares the
two. The testbench prints the same lines for the same behaviour, so a
matching log shows that every record, counter and figure that the test
reports came out as on the RTL. The figures below come from one run of each
target on the shared machine, so the times are wall-clock times under
load.

.. list-table::
   :header-rows: 1
   :widths: 14 16 34 18 18

   * - Build, commit
     - Netlist
     - Result
     - Model build
     - Runs
   * - minimal, 42f3e41 (release 1.0)
     - 729,412 cells, 193,775 of them registers
     - 74 tests. 72 pass, and the two known failures (``live_time_min`` and
       ``live_time_offset_min``) fail as they do on the RTL. Every log
       matches the RTL run's.
     - 51 s, 4.0 GB peak
     - 1,025 s in all, one after another, at most 69 MB each
   * - full, 42f3e41 (release 1.0)
     - 786,053 cells, 210,267 of them registers
     - 74 tests. 72 pass, and the two known failures (``live_time`` and
       ``live_time_offset``) fail as they do on the RTL. Every log matches
       the RTL run's.
     - 57 s, 4.5 GB peak
     - 2,090 s in all, one after another, at most 61 MB each
   * - minimal, d7cfe9c
     - 694,586 cells, 187,647 of them registers
     - 67 tests. 64 pass, and the three known failures
       (``fault_stuck_loose_min``, ``live_time_min`` and
       ``live_time_offset_min``) fail as they do on the RTL. Every log
       matches the RTL run's.
     - 200 s, 3.8 GB peak
     - 3,771 s in all, one after another, at most 66 MB each
   * - full, d7cfe9c
     - 767,906 cells, 204,141 of them registers
     - 67 tests. 64 pass, and the three known failures (``fault_stuck_loose``,
       ``live_time`` and ``live_time_offset``) fail as they do on the RTL.
       66 logs match the RTL run's, and the RTL run of
       ``hist_boundary_swap`` reached its wall-clock limit under load, so
       that one was not compared.
     - 261 s, 4.3 GB peak
     - 4,698 s in all, one after another, at most 58 MB each
   * - minimal, f18889d
     - 696,120 cells
     - 57 tests with the same outcomes (``use_case_psd_short_min`` on a
       second run, once its output folder was its own), and every log
       matches the RTL run's.
     - 41 to 82 s, 3.9 GB peak
     - 1,241 s in all with the model build

The second simulator checks its own build of a model by running part of the
testbench while it builds. On both netlists that check gave no verdict, so
the gate-level model rests on the tests alone. A planted fault (one gate
driving ``m_axi_wdata[5]`` changed to another function) failed
``single_pulse_min`` with 14 errors. The ``kp_rob`` netlist alone also
passes ``rob_random`` in the second simulator
(``make gate-test-full TOP=kp_rob TEST=rob_random``), and in Verilator when
built by hand with the platform's flip-flop models written for Verilator.

Tests
-----

The build column gives the shipped builds a test runs on.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``forest_model``
     - none
     - Hand-worked forests: leaf root, threshold and ratio paths with
       equality, non-positive denominator, five tests and a sixth, a LEAF word
       as the fifth and as the sixth word, a RATIO on Y = 0 as the fifth test,
       a LEAF word's FALSE field ignored, 48-bit products, eight trees with a
       reject leaf and a shorter tree count.
     - Classification
     - passing
   * - ``channel_model``
     - none
     - The worked examples of the specification on the channel model, with
       its switches on and off. Tail hold: an event ending at 398 on a late
       30 LSB level that drops at 458 holds the restorer at 399 to 585, a lane
       that never re-arms is held to ``e + FREEZE_TIMEOUT``, a take ends the
       hold at its own index, and TAIL_GUARD 0 holds nothing. Step rules of the
       stuck verdict: bit 9 at 0 on a lane at 177 LSB gives STUCK by the rise
       from 96 to 507 alone, bit 12 at 0 under a 5,000 LSB pulse on a lane at
       170 LSB by the fall from 3,000 to 904 alone, and neither pulse
       unfolded is STUCK. Pile-up recovery: the example of its section
       (``c = 1098``, ``A = 6968``, ``m = 6592``, ``z`` from 6226, the total,
       peak and ToT on ``z``, no reason and SHIFT abstaining, the later edge
       at 1150 ignored); RECOVER clear, the cut one before ``RECOVER_MIN``,
       the peak at ``c - L``, an invalid sample in the level window and a
       margin one LSB too small, each next to the setting that just recovers;
       an invalid sample at the cut and over-range after it ignored; a
       negative level with ``FIT_LOG2`` 0 and 4 and ``z`` worked to
       ``z[c + 6]``; a rise across the cut and a higher bit set only from
       the cut on, each making the event STUCK only without recovery; bit 2
       stuck four samples before the cut, which the hold windows still find;
       the fractions and R32 of a 40-sample decay and the refusal of
       ``FIT_LOG2`` above 4. Decay test: the prediction of the section's
       example (``K`` of 250 LSB, 7189) and of negative ``K``, rounded down;
       that example's lane with its check window at 250 LSB, recovered with
       ``CHECK_MARGIN`` 4 and not 3, and with R32 set so that the level lies
       256 and 257 (1/64 LSB) above and below the prediction; an invalid
       sample on the first and last index of the check window (PU_IN) and
       just outside it (recovered with GAP); the qualifying peak at
       ``c - L - 33`` (recovered) and ``c - L - 32`` (PU_IN); a negative
       ``K`` just inside and just outside the margin, and one that passes
       only when the prediction rounds towards minus infinity;
       ``CHECK_MARGIN`` 0 recovering as without the test, the falling-tail
       test and RECOVER judged before it, and ``CH_RECOVER_CHECK`` as a
       shadow taken at COMMIT.
     - Baseline restorer, Input faults, Pile-up recovery
     - passing
   * - ``single_pulse``
     - both
     - One pulse per channel, gamma-like and neutron-like in turn, every
       record field and counter.
     - Channel processing, List-mode record
     - passing
   * - ``poisson``
     - both
     - Poisson pulses on all sixteen channels at 1 Mcps each for 60,000
       cycles, pile-up included; every record, every counter, and
       CLASS_LATENCY_MAX at most 40.
     - Event order and drops, Classification; DR1, DR3
     - passing, CLASS_LATENCY_MAX 17 on both builds
   * - ``use_case_rate``
     - minimal
     - Use case 1: 1 Mcps per channel for 2,000,000 cycles, 200-sample long
       gate, AWREADY and WREADY low half the time in runs of up to 1,000
       cycles, zero ROB and ring drops, CLASS_LATENCY_MAX at most 40. Not in
       CI (``make top-long``).
     - Use case 1; DR1, DR11
     - passing (section Long runs)
   * - ``use_case_rate_recover``
     - both
     - ``use_case_rate`` with the pile-up threshold at 40 LSB and recovery on
       every channel: zero ROB and ring drops, CLASS_LATENCY_MAX at most 40,
       and the share of records recovered printed. Not in CI
       (``make top-long-recover``).
     - Pile-up recovery; use case 1
     - passing (section Long runs)
   * - ``close_two``
     - both
     - Identical noise-free pulses on channel pairs, so two gates close in
       one cycle; records in channel order. A second round with a post-gate
       window of 2. In these three tests CLASS_LATENCY_MAX must stay within
       the burst bound of section Evaluation for the largest group closing
       together (two tests after close), plus the five cycles from the last
       gate to close.
     - Event order and drops, Requests that meet, Evaluation
     - passing, CLASS_LATENCY_MAX 17 (bound 22) on both builds
   * - ``close_six``
     - both
     - Six channels closing in one cycle, three groups, post-gate windows 0
       and 2.
     - Requests that meet; DR2
     - passing, CLASS_LATENCY_MAX 21 (bound 40) on both builds
   * - ``close_all``
     - both
     - All sixteen channels closing in one cycle, twice, beyond the seven
       closes the use-case latency is given for; records in channel order.
     - Requests that meet; DR1, DR2
     - passing, CLASS_LATENCY_MAX 41 (bound 80) on both builds
   * - ``pulse_pairs``
     - both
     - Pairs spaced 8 to 330 samples, across the holdoff (64) and the event
       end (t + 264), channels staggered by 37 samples: one trigger per
       accepted pulse, exact integrals with the second pulse inside or outside
       the gate.
     - Events and live time; DR4
     - passing
   * - ``axi_backpressure``
     - both
     - The Poisson run with ready low half the time in runs of up to 1,000
       cycles and B responses delayed up to 300 cycles; no drops.
     - Host rings; DR11
     - passing, CLASS_LATENCY_MAX 17
   * - ``rob_full``
     - both
     - Poisson pulses at 1 Mcps a channel while ready is low half the time
       in runs of up to 20,000 cycles, so the reorder buffer fills. The test
       requires ROB drops, every record that arrives must match the model's
       event in close order, and records plus drops must equal the triggers
       (1,543 drops of 2,462 triggers on the minimal build).
     - Event order and drops
     - passing
   * - ``tree_command_zero``
     - both
     - TREE_CTRL writes with command 0, with and without the bank bit and
       with every other bit set, among Poisson pulses. Each is accepted as
       the model accepts it, TREE_STATUS does not change, and every record
       matches the model.
     - Tree registers
     - passing
   * - ``ring_full``
     - both
     - A 1 KiB ring the host does not read: exactly 31 records written, the
       rest DROP_FULL, RING_STATUS.FULL and IRQ RING_DROP set; then the host
       reads, and SEQUENCE gaps match the drops.
     - Host rings, Interrupts
     - passing
   * - ``ring_disabled``
     - both
     - A disabled record ring: every record counted in DROP_DISABLED, no
       burst issued, the ROB drains.
     - Host rings
     - passing
   * - ``axi_slverr``, ``axi_decerr``
     - both
     - An error response on the fourth record burst with others in flight:
       ring stopped, ENABLE clear, ERR_ADDR equal to the head, response code,
       REC_ERROR; records plus drops equal triggers; re-enable after idle.
     - Host rings, Error outcomes; DR9
     - passing
   * - ``stray_response``
     - both
     - Two write responses for no burst in flight (IDs 0 and 1):
       DMA_PROTOCOL_ERRORS counts them and traffic is unaffected.
     - Reset, Error outcomes; DR7
     - passing
   * - ``reset_mid_traffic``
     - both
     - Reset while a burst and an APB access are open, with the AXI slave
       reset too; an ID read in the first cycle after reset; then a full
       checked run.
     - Reset; DR7
     - passing
   * - ``drain_then_reset``
     - both
     - RUN cleared, ring disabled, IDLE awaited, then the block reset alone
       with the slave left running; a checked run after it and no protocol
       error.
     - Reset; DR7
     - passing
   * - ``bank_swap``
     - both
     - Bank 0 loaded with an inverted forest while bank 1 is active; SWAP
       completing among triggers one cycle apart; BANK and CLASS of every
       record; a trigger in the swap cycle and one in the cycle after.
     - Bank use, Requests that meet; use case 4
     - passing
   * - ``baseline_commit``
     - both
     - CH_BASELINE read back to back at reset settings, through plain commits
       and through pulses; a read at edge ``e`` must return B of sample
       ``e - 1``.
     - Baseline restorer, Configuration and commit
     - passing
   * - ``register_reset``
     - both
     - Reset value of every global, channel, ring, counter and tree register;
       TIME_LO at the edge of the read; CH_BASELINE; an access in the first
       cycle after reset; a partial-strobe write refused; unmapped regions
       refused; on the minimal build the spaces of the units left out
       (capture, coincidence, PSD boundaries and the map part of the window)
       refused.
     - Register map, Reset
     - passing
   * - ``tree_load_rules``
     - both
     - Every load rule against the model: the active bank refused, count 0
       and 9, node 31, TYPE 3, child kind 3, backward and out-of-range
       children, the failed flag until CLEAR, VALIDATE with a referenced node
       missing, a LEAF word with a node as TRUE refused and one with FALSE of
       kind 3 accepted, reads of the active bank refused, the old bank held
       (writes and CLEAR refused, failed flag clear) within the 32 cycles
       after SWAP and writable after them, SWAP to a loading bank, and a write
       making a valid bank loading again; TREE_STATUS after each step.
     - Load rules, Bank use
     - passing
   * - ``tree_validate_count``
     - both
     - VALIDATE while a bank's tree count is still 0 from reset, with nothing
       written and then with every node and both thresholds written, refused
       with PSLVERR and leaving the bank loading with its failed flag clear;
       SWAP to it refused, and events before any swap REJECT with FOREST and
       TABLE. The count alone then completes the bank, VALIDATE and SWAP are
       accepted and the events after the swap are classified by it; bank 0,
       past its hold, is refused for its count 0, then loaded, validated and
       made active for a third set of events. The model decides every
       command, TREE_STATUS after each step. The model's own hand-worked
       case, ``validate_rules`` in ``fit_model``, walks every refusal of
       VALIDATE on both builds.
     - Load rules, Bank use
     - passing (the model fails it from before it refused VALIDATE with
       count 0)
   * - ``time_load``
     - both
     - TIME_LOAD taken two edges after a PPS edge, timestamps of triggers on
       both sides of it, TIME_CTRL clearing, PPS and TIME_LOADED status, an
       unarmed PPS edge, and a TIME_LO and TIME_HI pair.
     - Time base
     - passing
   * - ``fault_undershoot``
     - both
     - Undershoot after a neutron-like pulse drives late tail gates negative:
       NEG_TAIL and REJECT in the records, never NEUTRON.
     - Close-time flags; use case 2
     - passing
   * - ``minimal_refused``
     - minimal
     - Reads and writes in the wave, coincidence and PSD boundary pages are
       refused with PSLVERR.
     - Register map
     - passing
   * - ``fault_stuck_bit``
     - both
     - 256-sample windows. Bit 3 stuck at 0 under 1500 LSB pulses (range
       rule), and bit 12 stuck at 1 on a lane at -70 LSB under 900 LSB pulses
       (higher-order rule): CH_LANE_STATUS, LANE_FAULT, every event after the
       first flagging window REJECT with STUCK, none NEUTRON. A clean lane and
       a stuck lane with the window off stay clear. After the fault ends, a
       clear holds and later pulses are clean. Then a plain commit restarts
       the windows, and CH_LANE_STATUS is polled across the first window end
       of a new fault. Every CH_LANE_STATUS read must equal the model's status
       as it stood before the read's edge, with a window's bits set at edge
       ``w + 6`` and OVR_FAULT at ``n + 4``, cycle for cycle.
     - Input faults
     - passing
   * - ``fault_gap``
     - both
     - Valid gaps of 1 to 100 samples before, inside and after each channel's
       event span, with a second pulse 350 samples on: GAP in the records,
       triggers and integrals against the model, GAP_SEEN cleared and set
       again, and the harm check (use case 2).
     - Input faults, Conditioned signal, Error outcomes
     - passing
   * - ``fault_overrange_run``
     - both
     - OVR_RUN_LIMIT 20 against over-range runs of 8, 20, 21 and 40 samples, a
       run split by one invalid sample, and a run of 100 with the detector
       off; saturated pulses under the runs give OVERRANGE; OVR_FAULT,
       GAP_SEEN and LANE_FAULT set and cleared.
     - Input faults, Interrupts
     - passing
   * - ``fault_drift``
     - both
     - +/-200 LSB baseline ramps, slow (0.01 LSB a sample) and fast (0.1 LSB
       a sample), with DRIFT_DIST 40 LSB and DRIFT_SLOPE 5 LSB, BL_REF written
       on even channels and captured as RUN rises on odd ones; events flagged
       by distance and by slope alone, none on the channels without a ramp,
       and no DRIFT record classed NEUTRON.
     - Input faults
     - passing
   * - ``fault_baseline_ramp_after_trigger``
     - both
     - A 200 LSB ramp at 0.1 LSB a sample from 20 samples after the trigger of
       a 1500 LSB gamma with a 200-sample gate, SHIFT_LIMIT 5 LSB: REJECT with
       SHIFT, never NEUTRON, and the harm check.
     - Close-time flags, Pile-up inspector; use case 2
     - passing
   * - ``close_reasons``
     - both
     - Every close-time reason on a channel of its own, three events each:
       STUCK (bit 3 stuck at 0), GAP, OVERRANGE (a muon), DRIFT (BL_REF 100
       LSB off), NONPOS (total gate disabled), NEG_TAIL (undershoot), PU_PRE
       (a pulse that cannot arm before the next event), PU_IN, SHIFT (a ramp
       after the trigger), FOREST (a reject leaf on a large peak), TABLE (a
       sixth test) and PADDLE; PU_POST on an event that stays unflagged, a
       measured SHIFT field, and a clean channel with no reason.
     - Close-time flags, Pile-up inspector, List-mode record
     - passing
   * - ``zero_total``
     - both
     - Noise-free lanes and a total gate at [400, 500] that sums exactly 0
       on channels 0 to 7: NONPOS, FOREST and TABLE clear, and TREE_FAULTS
       counting only the sixth tests of channels 8 to 15, whose forest on the
       total runs to the end. The forest's tests on the total come after
       close, so the cancel stops them.
     - Close-time flags, Evaluation
     - passing
   * - ``trigger_in_freeze``
     - both
     - Triggers while the restorer is frozen: 70 samples after a pulse that
       could not arm because RUN was clear (level freeze, and a control pair
       with the freeze off), 1 to 10 samples after valid gaps of 1 to 30, and
       3 to 12 samples after the end of an event held open by a holdoff of
       300. Each corner is checked on the model's record of why the restorer
       was frozen before the arm, and every record against the model.
     - Baseline restorer, Events and live time
     - passing
   * - ``stuck_window_edges``
     - both
     - Clean lanes with 256-sample stuck windows restarted by a plain commit,
       so that the 256th sample of a window is the first sample over the arm
       threshold of a 1500 LSB pulse (channels 0 to 7) or lies on a muon's
       flat top (8 to 11): no STUCK bit in CH_LANE_STATUS or in any record,
       and each window end checked on the model's samples.
     - Input faults
     - passing
   * - ``fault_muon``
     - both
     - Use-case settings. Muons held at full scale with over-range for 40
       samples on channels 0 to 7, ordinary pulses on the others, and a
       pulse of 300 to 2,300 LSB 450 samples after each: every muon event
       OVERRANGE, the harm check, and no reason on any good event.
     - Close-time flags; use case 2
     - passing
   * - ``fault_stuck_rate``
     - both
     - Use-case settings, Poisson pulses at 1 Mcps per channel, half small
       (60 to 200 LSB) and half large (1,000 to 3,000 LSB). A bit sticks in a
       quiet stretch between two events: bit 2 at 0, bit 5 at 1, bit 9 at 0
       on four channels each. The harm check, and STUCK on events before any
       window could flag the bit. Six of its 399 good events carry a reason in
       the model and the design alike, none of them STUCK: five NEG_TAIL, where
       noise drives a tail gate of a pulse under 200 LSB negative, and one
       DRIFT (channel 10, t 32105), where the baseline's slope over its last
       eight updates passes DRIFT_SLOPE. Both follow the specification and are
       allowed. With pulses of 300 LSB and more, ``clean_use_case`` flags no
       good event.
     - Input faults; use case 2
     - passing (all 593 harmed events REJECT, 442 of them STUCK)
   * - ``fault_stuck_sweep``
     - both
     - Use-case settings, Poisson pulses at 1 Mcps per channel, half of 60 to
       200 LSB and half large (1,000 to 3,000 LSB, or 4,000 to 12,000 LSB for
       bits 11 and 12). Bits 2, 5, 7, 9, 11 and 12 stick at 0 on one channel
       and at 1 on another (channels 0 to 11, in that order), each in a quiet
       stretch between two events, and channels 12 to 15 stay clean. An event
       is harmed when the bit changed some samples of its span and not others,
       or changed all of them while the baseline had not yet followed the
       shift. Every harmed event must be REJECT and never NEUTRON, and STUCK
       unless another close-time reason (bits 1 to 7 or 11) or SHIFT rejects
       it. SHIFT catches a bit that sticks in the last samples of a span or
       steps the level by its weight, and the event is then flagged and
       counted as use case 2 asks. A folded pulse top often looks like a second pulse and is rejected by
       PU_IN, which flags and counts it as use case 2 asks. REASON_STUCK over
       APB must count every STUCK record and at least the harmed events that
       owe STUCK, every reason counter must equal the model's, and the run
       prints the harmed events without STUCK by bit. STUCK on a clean
       channel or before the fault is an error unless the event also has
       PU_IN or PU_PRE, or another pulse starts in its span, because the
       rules for a bit that changes inside the span can take a second pulse
       or the tail of an earlier one for a stuck bit. An event the bit left
       unchanged may carry STUCK once the fault has shown on its lane, and is
       otherwise classed as its samples say, so some of them are NEUTRON
       (small pulses under bits 11 and 12 stuck at 0, for example). The bit
       comes free 1,000 samples after the last pulse, and the events it meets
       there are not judged. Good events may carry NEG_TAIL (pulses under 200
       LSB) or SHIFT (pulses over 4,000 LSB, which still stand more than
       SHIFT_LIMIT high after the gate), as the model does. Corners: each bit
       changed samples and harmed at least two events, bits 2 and 5 harmed
       small pulses, and bit 9 at 0 harmed a pulse peaking below 1,024 LSB.
     - Input faults, Counts; use case 2
     - passing, 578 harmed events, 576 STUCK and 2 without STUCK rejected by
       another reason, and three pile-up events on clean lanes or before the
       fault STUCK beside PU_IN
   * - ``fault_stuck_loose``
     - both
     - The ``fault_stuck_sweep`` run with an intermittent bit, a probe beyond
       use case 2: from a third of the run each bit sticks for 500 to 3,000
       samples and comes free for 500 to 3,000, wherever the pulses are, so
       it also sticks or comes free inside a span. Same checks, and at least
       20 harmed events with such an edge inside their span (83 in the run).
     - Input faults; use case 2
     - passing with NOISE_BITS 3: all 361 harmed events REJECT, 352 STUCK
       and the 9 others rejected by another reason, SHIFT among them
   * - ``fault_ramp_after_trigger_case``
     - both
     - Use-case settings with the band forest (section Use-case settings). A 2,033 LSB gamma on
       every channel, and from ``t + 5`` a ramp of 0.363 LSB a sample up to
       +200 LSB and back down at the same slope. The trigger ``t`` is found
       before the run by copies of the model and the lanes. Every event must
       be REJECT with a reason, and every record equals the model's.
     - Pile-up inspector; use case 2
     - passing: all 16 events REJECT with SHIFT, 5 of them with PU_IN
   * - ``fault_ramp_after_trigger_1`` to ``_4``
     - both
     - Use-case settings with the band forest, four seeds. 112 gamma and
       neutron pulses of 300 to 3,000 LSB, seven a channel, each followed 0
       to 40 samples after its start by a ramp of 0.1 to 1 LSB a sample, up
       to +200 or down to -200 LSB and back. Every harmed event (section Harm
       check) must be REJECT with a reason and never NEUTRON, every pulse
       must give a harmed event, and the reason counts are read from the rate
       unit. The run prints the outcomes of the ramp events and of the other
       events that a ramp harms, by class and by reason.
     - Pile-up inspector; use case 2
     - passing: all 448 ramp events REJECT with SHIFT, and the 5 to 8 other
       events a ramp harms in each run REJECT with DRIFT and SHIFT
   * - ``fault_stuck_inside_span_case``
     - both
     - Use-case settings with the band forest. On eight channels whose level
       keeps bit 5 set, bit 5 sticks at 1 from ``t - 52`` to ``t + 177`` under
       a 1,253 LSB gamma and comes free inside the span, with ``t`` found
       before the run as above. On the other eight, bit 12 sticks at 1 for
       146 samples, its step arms the event, a 2,900 LSB neutron starts 20
       samples later, and the bit comes free inside the span (a raw TOTAL of
       about 635,000 LSB-samples).
       Every event must be REJECT with a reason, and every record equals the
       model's.
     - Input faults; use case 2
     - passing: all 16 events REJECT with STUCK
   * - ``fault_stuck_inside_span_1`` to ``_10``
     - both
     - Use-case settings with the band forest, ten seeds. 368 gamma and
       neutron pulses of 300 to 3,000 LSB, 1,000 to 1,400 samples apart on
       each channel. At every pulse one bit of 5 to 12 sticks at 0 or 1 for
       20 to 400 samples, starting from 60 samples before the pulse to 150
       after it. An event is harmed when the bit harms it as in
       ``fault_stuck_sweep``, or when the harm check finds another harm, such
       as a baseline that the bit moved. Every harmed event must be REJECT
       with a reason and never NEUTRON, and at least 200 events are harmed.
     - Input faults; use case 2
     - 8 pass, 2 known failures: of 251, 265, 255, 258, 269, 252, 255, 254,
       250 and 273 harmed events, seeds 1 and 6 leave one each without a
       reason, both GAMMA, a bit that differs from the true one only on
       samples of the pulse's rise and top
   * - ``fault_stuck_span_a`` to ``_d``
     - both
     - Use-case settings with the band forest, one directed case of each
       kind that the older span rules let through, with the trigger found
       before the run and the case's samples checked. ``_a``: bit 9 stuck
       at 1 from ``t - 2`` on lanes at 172 and 123 LSB arms the event, and a
       gamma of 1,559 or 2,497 LSB on the shelf hides the bit's release.
       ``_b``: bit 5 stuck at 1 from ``t - 60`` comes free at ``t + 6``
       under a 1,467 LSB neutron on a lane at 264 LSB, and one stuck up to
       ``t - 4`` before a gamma on a lane at 218 LSB. ``_c``: bit 5 stuck at
       0 from ``t + 20`` to ``t + 41`` under a 931 LSB neutron's tail, whose
       sawtooth rises before it falls. ``_d``: bit 5 stuck at 1 late in a
       1,323 LSB gamma's tail lifts one noise sample 23 and 24 LSB above its
       neighbours. Every event a stuck bit harms must be REJECT with a
       reason.
     - Input faults; use case 2
     - passing: all six events REJECT with STUCK (by the shelf, the offset
       start, the fall between flats and the sawtooth, and the spike between
       flats)
   * - ``fault_stuck_span_e`` to ``_h``
     - both
     - As ``_a`` to ``_d``, for the kinds that the six later span rules take.
       ``_e``: bit 7 stuck at 0 on a lane at 142 LSB and bit 5 on one at
       187 LSB come free at ``t - 5``, so the span's first samples sink
       below the baseline before a gamma and a neutron. ``_f``: bit 5 stuck
       at 1 from ``t + 87`` lifts four samples of a neutron's tail on a lane
       at 151 LSB between two flat fours. ``_g``: bit 5 stuck at 1 from
       ``t - 13`` to ``t + 6`` on a lane at 120 LSB lifts a gamma's first
       fall but for ``t + 4``. ``_h``: bit 5 stuck at 1 on a lane at 117 LSB
       and bit 6 on one at 102 LSB lift only the rise and top of two
       neutrons and come free before the fall. Every event a stuck bit harms
       must be REJECT with a reason.
     - Input faults; use case 2
     - ``_e`` to ``_g`` passing, every event REJECT with STUCK (below the
       baseline, the spike between flats of four, the kink in the fall);
       ``_h`` known failure, both neutrons NEUTRON with no reason, which the
       specification names as the limit of the span's rules
   * - ``fault_pileup_tail``
     - both
     - Use-case settings. A second pulse of 300 to 1,560 LSB swept from 13 to
       199 samples after a 1500 LSB gamma over 64 events: PU_IN on all 64,
       the harm check, none NEUTRON.
     - Pile-up inspector; use case 2
     - passing
   * - ``clean_use_case``
     - both
     - Use-case settings, Poisson pulses at 1 Mcps per channel with 3 LSB
       noise and no fault: the harm check (natural pile-up flagged) and no
       reason on any of the more than 500 good events.
     - Use case 2
     - passing, 414 harmed events flagged, 662 good events unflagged
   * - ``use_case_faults``
     - both
     - Use case 2 acceptance: Poisson pulses at 1 Mcps on every channel for
       200,000 cycles with the six faults mixed in, muons (0, 1), stuck bits
       from a third of the run (2, 3), valid gaps of 1 to 100 (4, 5), ramps of
       +200 LSB fast and -200 LSB slow from half the run (6, 7), undershoot of
       40 to 200 LSB (8, 9) and pile-up in the tail gate (10, 11): every
       harmed event REJECT in its record, none NEUTRON, and every fault reason
       present, and the rate unit's reason, class and veto counts over APB
       against the model.
     - Use case 2
     - passing: every one of the 2,134 harmed events is REJECT in its record,
       none NEUTRON, and the reason counts equal the model's
   * - ``use_case_faults_recover``
     - both
     - ``use_case_faults`` with recovery on every channel and ramps after the
       trigger on channels 12 to 15 (section Pile-up recovery runs): every
       harmed event REJECT and none NEUTRON, a recovered one judged before
       its cut, every event with a PU_IN edge REJECT or RECOVERED, and none
       whose cut falls before ``RECOVER_MIN`` classified.
     - Pile-up recovery; use case 2
     - failing (known issue): 3 of 1,606 harmed events classified, 1
       NEUTRON; before the decay test 32 not REJECT, 15 NEUTRON
   * - ``forest_rate``
     - full
     - Poisson pulses offered at 2 Mcps on each channel with a 100-sample
       long gate for 2,800,000 cycles, so that the sixteen channels together
       trigger at 16 Mcps or more for at least 100,000 events: every record
       against the model, zero ROB and ring drops, and the trigger rate
       printed. Not in CI (``make top-long``).
     - Classification; requirements' forest rate
     - passing (section Long runs)
   * - ``use_case_psd_short``
     - minimal
     - The use-case-3 path on 1,920 pulses: every record against the model,
       and the files for the reference written. ``use_case_psd`` is the full
       run of section Use case 3 reference (``make top-psd``, not in CI).
     - Use case 3
     - passing; full run 0.306 % against 0.298 %
   * - ``use_case_psd_guarded_short``
     - minimal
     - The pulses and forest of use case 3 on the use-case-2 channel set
       with use case 3's ``CH_CTRL`` and tail3 put back, so that every
       detector is on and the span's stuck rules judge clean pulses (``PU_THR``
       40 LSB), on 1,920 pulses: every record and the reason counters against
       the model, the clean events that each reason rejects printed, and the
       files for the reference written. ``use_case_psd_guarded`` is the full
       run (``make top-psd-guarded``, not in CI), which also runs the NumPy
       comparison of use case 3.
     - Input faults; use case 3
     - passing, no STUCK among the 1,920; full run in section Use case 3
       reference
   * - ``use_case_psd_recover``
     - minimal
     - Use case 3 with recovery on and a second pulse on half the pulses,
       against the reference on the first pulses alone. Not in CI
       (``make top-psd-recover``).
     - Pile-up recovery; use case 3
     - passing, 0.275 % against 0.328 %; before the decay test 0.263 %
       against 0.330 %
   * - ``recover_pairs``
     - minimal
     - Recovered pairs of use case 3 against the reference on the first
       pulses alone. Not in CI (``make recover-pairs``).
     - Pile-up recovery
     - passing, gammas 0.187 % against 0.290 %, neutrons 96.59 % against
       96.64 %; before the decay test the figures of section Pile-up
       recovery runs
   * - ``bank_swap_edges``
     - both
     - Six SWAPs, each among noise-free pulses on all sixteen channels one
       sample apart, so that triggers fall at the edges before, at and after
       the SWAP completes. Records of triggers at ``w - 1`` and ``w`` carry the
       old bank and at ``w + 1`` the new one, with the class of that bank's
       (inverted) forest. At least three triggers at each of the three edges.
     - Bank use, Requests that meet; use case 4
     - passing
   * - ``close_order``
     - both
     - Noise-free pulse pairs: three pairs whose gates close in the same cycle
       and two a cycle apart with the higher channel closing first. Records
       leave in channel order for the first and in close order for the second,
       so a design that sorts by channel alone fails.
     - Event order and drops, Requests that meet
     - passing
   * - ``slot_free_late``
     - both
     - Gates ending at sample 23, holdoff 125, and three noise-free pulses a
       case: the second arms two indices after the first event ends and the
       third in turn at every index of a sweep. Post-gate windows of 223 and
       255 (coincidence window 255 on the full build), with the third pulse
       from ``P + 29`` to ``P + 113`` edges past the first close: the design
       never arms where the model holds the slot surely and always arms where
       the model has freed it, frees it at one edge, and frees it 32 edges
       later for the longer window. On the full build also no post-gate window
       and a coincidence window of 255, with the third pulse at ``t + 264`` to
       ``t + 276``: the slot is freed at ``t + 272``, and every record, count
       and live and dead time equals the model's with no ambiguous case.
     - Late fields, Arm, Coincidence
     - passing
   * - ``reconfigure``
     - both
     - Use case 4: Poisson pulses at 1 Mcps a channel with AXI back-pressure.
       The idle tree bank is reloaded with another forest and swapped in
       every 9,000 cycles, and all sixteen channels get a new set (arm
       threshold, CFD, tail gate, ToT threshold, tail choice) and a plain
       COMMIT every 13,000 cycles. Every record's BANK, CLASS, TAIL and
       features against the model, which takes each change at the edge the
       specification gives. No gap in SEQUENCE or TRIGGERS. Over 1,000 events
       on each bank and each channel set. On the full build (150,000 cycles)
       the idle boundary bank is also reloaded and swapped every 11,000
       cycles and a PPS latch falls every 17,000. The histograms of the whole
       run (touched spectrum bins and the whole map) and every latched set are
       then checked against the histogram and rate models, which split the
       records at PSD_SWAP_SEQUENCE and at each latch's sequence number. The
       minimal build runs 240,000 cycles without the counter part.
     - Bank use, Configuration and commit, PSD map, Rates; use case 4
     - passing (minimal: 27 swaps, 18 commits, 4,985 events; full: 17 tree
       swaps, 11 commits, 14 boundary swaps and 9 latches over 3,149 events)
   * - ``capture_poisson``
     - full
     - Use case 5: Poisson pulses at 1 Mcps on all sixteen channels, all
       selected with prescales 0 to 16, AXI ready low half the time on both
       rings. Six shapes (LENGTH, PRE) of (1, 0), (64, 0), (1000, 64),
       (1024, 64), (100, 64) and (1024, 0), each written while engines are
       busy, and a prescale rewritten in every phase. Valid gaps and
       over-range runs on some lanes fall inside traces. Section Capture
       checks on every trace, CAPTURED on every record. Corners: traces of
       each length and both PRE values, invalid and over-range samples in
       traces, skips with both engines busy, triggers passed over.
     - Waveform capture, Trace format; use case 5
     - passing (1,194 candidates, 436 traces, 571 settled by the design)
   * - ``capture_poisson_ready``
     - full
     - As ``capture_poisson`` with the bus always ready and a trace ring
       FLUSH_TIMEOUT of 1, so the last beat of a trace reaches the bus soon
       after the DMA master takes it. At least nine in ten candidates must
       be decided by the model alone (section Capture checks).
     - Waveform capture; use case 5
     - passing (1,159 candidates, 487 traces, 27 settled by the design)
   * - ``capture_ring_cases``
     - full
     - Sparse pulses on four selected channels: six traces to a disabled trace
       ring (DROP_DISABLED, CAPTURED still set, no trace burst), nine to a
       1 KiB ring the host does not read (six written, three DROP_FULL,
       RING_DROP), then SLVERR on a trace burst (ring stopped, TRC_ERROR,
       DROP_ERROR), SIZE rewritten and two more traces checked.
     - Trace format, Host rings, Error outcomes
     - passing (six written and three DROP_FULL at the full ring)
   * - ``capture_reset``
     - full
     - Reset while an engine captures a 1,024-sample trace, and again while
       its beats drain under back-pressure; a WAVE_SHAPE read in the first
       cycle after each reset returns the reset value, and the counters,
       prescale and trace ring head are 0. Then a checked run whose sequence
       starts at 0.
     - Waveform capture, Reset
     - passing (54 traces after the resets)
   * - ``capture_meets``
     - full
     - Noise-free pulses with host polling paused, so that register writes
       can be timed to the edge: three selected channels triggering at one
       edge (two taken in channel order, the third skipped), a WAVE_PRESCALE
       write completing at ``t + 11`` of a trigger that the old count passes
       over, and WAVE_SHAPE writes completing at ``t + 11`` (the decision
       takes the new shape) and at the decision edge ``t + 12`` (it keeps the
       old one). Each write is checked to complete at its edge.
     - Waveform capture, Requests that meet
     - passing (every candidate decided by the model)
   * - ``capture_minimal``
     - minimal
     - CAPTURE set on every channel: CAPTURED 0 in every record, PSLVERR for
       reads and writes across the capture region, no trace burst and no trace
       written.
     - Waveform capture, Register map
     - passing
   * - ``trace_cut_rewrite``
     - full
     - A 4 KiB trace ring with FLUSH_TIMEOUT 600 and one selected channel.
       An 80-sample trace fills slots 0x000 to 0x0BF and HEAD reads 0x0C0. A
       51-sample trace follows. Its first two slots close the 256-byte block
       and are answered OKAY, HEAD stays at 0x0C0, and its last three slots
       are staged. ENABLE is cleared with no trace burst in flight, which
       counts the trace once in DROP_DISABLED, and set again 300 cycles
       later. A third 51-sample trace must then be written from 0x0C0 with
       HEAD 0x160 after it, and the host must read the first and third traces
       whole and equal to the port samples. HEAD is read after each step.
     - Trace format, Host rings
     - passing
   * - ``trace_cut_open``
     - full
     - As ``trace_cut_rewrite``, with a 32-sample trace from 0x0C0 whose first
       block is answered and whose last slot is staged, then a 256-sample
       trace from 0x120 that is cut 16 cycles after its capture ends, with its
       header and first beats staged and none of its slots in a burst. Both
       traces count in DROP_DISABLED, HEAD stays at 0x0C0, and the next trace
       must be written from 0x0C0.
     - Trace format, Host rings
     - passing
   * - ``trace_ring_toggle``
     - full
     - Poisson pulses on eight selected channels for 125,000 cycles, traces
       of seven shapes from 1 to 700 samples, AXI ready low half the time and
       a trace ring FLUSH_TIMEOUT of 200. ENABLE of the trace ring is cleared
       every 300 to 2,800 cycles, at once, once a trace burst is in flight or
       once slots are staged with none in flight (RING_STATUS tells), and set
       again 0 to 800 cycles later. Section Capture checks on every trace the
       host reads. Every trace taken is read once or is missing, the missing
       ones equal DROP_DISABLED, and each of them must have met a cleared
       ENABLE between its capture's end and the last beat of the next trace
       read. Corners: 200 traces taken, ten disables with bursts in flight and
       ten with slots staged, five re-enables with bursts from before still in
       flight, ten traces dropped while disabled.
     - Trace format, Host rings; use case 5
     - passing (62 disables, 30 with bursts in flight and 24 with slots
       staged, 12 re-enables with bursts in flight; 239 traces taken, 158
       read, 81 dropped while disabled)

Histograms, rates and coincidence
---------------------------------

These tests are in ``dv/tb/kp_top_tests_count.cpp``, and the host steps they
share with the use-case runs are in ``dv/tb/kp_count_host``. All of them pass.

A histogram test logs what the host does (HIST_SHIFT, boundaries, SNAPSHOT,
SWAP, CLEAR, window reads) and replays the log on the model after the run,
once every record is known. The sequence numbers in HIST_SNAP_SEQUENCE and
PSD_SWAP_SEQUENCE say which records went into which bank, so the check is
exact even when a snapshot lands inside a burst of retires. A window read
takes about five cycles, so a whole bank (131,072 words) takes some 700,000
cycles. Where that is too slow a test reads every bin that a record of the
run can reach, with either boundary bank, and every n-th bin besides, and
compares the bins it read. Before counting,
every test clears both banks (CLEAR, SNAPSHOT, CLEAR), because their contents
are unknown after power-up. Channels use HIST_SHIFT 9, 10 and 11 in turn, so
the standard pulses spread over the spectrum and the largest totals land in
bin 2047. Boundary bank 1 rises in even steps from ``0x0200``, and bank 0
rises too but halves every seventeenth boundary, so the search meets
decreasing boundaries.

A rate test reads every latched set after its PPS edge, between two reads of
RATE_LATCHES that must agree. Elapsed, live and dead are compared with the
model for every set, and live plus dead must equal elapsed on every channel.
The class, veto, reason and RECOVERED counts are compared for every interval
whose previous latch was read too. The records of an interval are those between two
RATE_SEQUENCE values. ROB_DROPS summed over the intervals must equal the
channels' ROB_DROP counters, and RING_DROPS must equal the sequence numbers in
the interval that never reached the host.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``count_model``
     - none
     - Hand-worked cases of the three models: spectrum bins with SHIFT 6 and
       the clamp, ratio bins with every boundary at one half, on even steps
       and with a dip on and off the search path; bank order after clear,
       snapshot and clear, two records in one bin, REJECT and vetoed records
       left out; MULT 16 in one cycle, a channel counted once, ``W`` and
       ``W + 1``, a paddle vetoing itself, the ``t + 11`` rule of a window
       write; latch edges and elapsed for PPS edges at 10, 30 and 33, live
       plus dead, and veto before class in the counts; RECOVERED counting a
       plain, a vetoed and a REJECT recovered record of one channel and
       nothing for the others.
     - Histograms, Coincidence, Rates and live time
     - passing
   * - ``hist_poisson``
     - both
     - A 40,000-cycle Poisson run, one snapshot after it, and the frozen bank
       read back bin by bin: every spectrum bin on the minimal build, and on
       the full build every map bin with every eighth spectrum bin and the
       bins records reach; every record in the snapshot.
     - Histograms
     - passing, 822 and 821 records counted
   * - ``hist_boundary_swap``
     - full
     - Use case 4's histogram part: boundary bank 0 loaded while bank 1 is
       active (writes to the active bank refused), SWAP mid-run, and the map
       read back with each record searched with one complete bank, split at
       PSD_SWAP_SEQUENCE.
     - PSD map; use case 4
     - passing
   * - ``hist_snapshot_rate``
     - minimal
     - 24 bursts of sixteen noise-free pulses closing together, so records
       retire back to back, with the snapshot five cycles later against its
       burst each round; the bins the records can reach are read after each
       snapshot. No record lost or counted twice, and at least one snapshot
       falls inside a burst.
     - Banks, Requests that meet
     - passing
   * - ``hist_clear``
     - both
     - CLEAR after a run: window reads back to back through the clear, each
       refused (returning 0) exactly when it completes in ``[w + 1, w + 2050]``,
       SNAPSHOT and CLEAR refused during it, CLEARING seen, the irq for
       HIST_CLEARED at ``w + 2048`` or one edge later, and 0 after it in every
       bin that held a count and in every seventh bin.
     - Snapshot and clear, Interrupts
     - passing, 391 reads refused and 11 answered
   * - ``hist_reset_clear``
     - full
     - Reset 700 cycles into a clear of bank 1: a window read in the first
       cycle after reset, every bin that held a count and every sixteenth bin
       either 0 or its old count, no HIST_CLEARED, and the histogram and
       boundary registers at reset values.
     - Histograms (Reset)
     - passing, 76 bins cleared and 58 kept
   * - ``hist_minimal_refused``
     - minimal
     - Map reads refused with 0, the boundary region refused for reads and
       writes, the spectra and HIST_SHIFT still answered, command 3 and
       window writes refused.
     - Histogram registers, Error outcomes
     - passing
   * - ``rate_counters``
     - both
     - Poisson run with PPS edges 20,000 cycles apart and one after the
       drain: every latched count against the model, the set before the first
       PPS edge reading 0.
     - Rates and live time
     - passing
   * - ``rate_pps_retire``
     - minimal
     - 48 bursts of sixteen records retiring back to back, the PPS edge one
       cycle later each round, sweeping the latch across the burst; at least
       ten latches split a burst.
     - Intervals
     - passing
   * - ``rate_pps_ring_full``
     - minimal
     - The same sweep with a 1 KiB record ring the host leaves alone, so every
       record after the 31st is dropped as full at its handover. HEAD, TAIL
       and RING_STATUS.FULL show the ring full at every latch from the third
       round on, and RING_DROPS follows the missing sequence numbers.
     - Intervals; requirements corner case
     - passing
   * - ``rate_back_to_back``
     - minimal
     - PPS edges three edges apart (pairs and a triple) among Poisson
       traffic: a latch for each, RATE_LATCHES jumping by the edges the host
       missed, and a latched interval of three edges.
     - Reading the latched set
     - passing
   * - ``rate_reset``
     - minimal
     - Reset in mid-interval under traffic, RATE_LATCHES read in the first
       cycle after reset (0, no PSLVERR), the set reading 0 before the first
       PPS edge, then a first interval counted from edge 0 with indices -3 to
       -1 dead.
     - Rates and live time (Reset)
     - passing
   * - ``rate_alarm``
     - minimal
     - ALARM_THRESHOLD 4 and windows of 60,000 cycles with 3, 4, 5, 2 and 6
       neutron-like pulses: the alarm fires after the pulse whose record is
       the model's fourth neutron, at most once a window, with IRQ ALARM, and
       never with ALARM_WINDOW 0.
     - Neutron rate alarm
     - passing
   * - ``coinc_window``, ``coinc_window_255``
     - full
     - Channel pairs triggering ``W``, ``W + 1``, ``-W``, ``-(W + 1)``, 0 and
       ``W - 1`` samples apart with noise-free pulses, for ``W`` of 20 and
       255; MULT and VETO of every record.
     - Coincidence
     - passing
   * - ``coinc_all_channels``
     - full
     - All sixteen channels triggering in one cycle, three times: MULT 16 on
       every record.
     - Coincidence
     - passing
   * - ``coinc_paddle``
     - full
     - Channel 15 a paddle with saturated muon pulses near half of the rounds:
       VETO in the records, vetoed records out of the spectra, and VETOED,
       class and reason counts from one PPS latch after the run.
     - Coincidence, Counts
     - passing
   * - ``coinc_minimal``
     - minimal
     - A paddle channel on the minimal build: MULT 0 and VETO 0 on every
       record, the coincidence page refused.
     - Coincidence
     - passing

``check_reason_counts`` (declared in ``dv/tb/kp_top_tests.h``) latches a
drained run with one PPS edge and checks every REASON counter, the class and
VETOED counts against the model. The use-case-2 run calls it so that every
affected event is seen counted by reason over APB.

Live time, step arm and half freeze
-----------------------------------

These tests are in ``dv/tb/kp_top_tests_live.cpp``. Each live-time run offers
Poisson pulses of 300 to 3,000 LSB at 2 Mcps on every channel, with a PPS edge
every 50,000 cycles, and compares LIVE of every channel and interval with the
harness's own live time (``dv/tb/kp_true_live``). The settings are those of use
case 3: BL_LOG2 8, FREEZE_TIMEOUT 1024, TAIL_GUARD 128 and ARM_THR 40.
ARM_TIMEOUT is 6 (a pulse triggers within five edges of its arm), because every
arm that times out costs ``ARM_TIMEOUT + 1`` dead cycles. The step-arm runs
add STEP_ARM and take the test's seed and then a second lane seed, each on
fresh lanes, so that a rule is never judged on the stimulus it was tuned on.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``live_time``
     - both
     - LIVE of every channel and interval within 0.1% of the harness's live
       time, with the level re-arm alone (STEP_ARM clear), seed 22 on the
       minimal build and 27 on the full one. ``make live-time-long`` runs four
       intervals of 1,000,000 cycles outside CI.
     - Events and live time; use case 3, DR10
     - failing (known issue): LIVE equals the model's, up to 0.54%
       (minimal) and 0.92% (full) from the harness's live time (below)
   * - ``live_time_offset``
     - both
     - The ``live_time`` run with lane offsets that are not whole LSB: lane
       ``c`` sits ``0.03 + 0.06c`` LSB above its whole offset before the
       converter rounds, and the harness takes the exact offset.
     - Events and live time, Conditioned signal; use case 3
     - failing (known issue): up to 0.34% (minimal) and 0.91% (full), on
       lanes whose offset lies within a quarter LSB of a whole LSB
   * - ``live_time_step``
     - both
     - The ``live_time`` run with STEP_ARM set, on the test's seed (22
       minimal, 27 full) and a second lane seed. Same check, and at least one
       arm by the step rule alone.
     - Arm, Events and live time, Constant-fraction trigger; use case 3, DR10
     - passing, at most 0.0044%
   * - ``live_time_step_offset``
     - both
     - ``live_time_offset`` with STEP_ARM set, on the same two seeds.
     - Arm, Events and live time, Conditioned signal; use case 3
     - passing, at most 0.0041%
   * - ``step_arm``
     - both
     - Directed, four rounds on use-case channels. A pulse triggers, a
       neutron-like pulse piles up 240 samples later inside its event, and
       its tail holds the channel above half the threshold past the event's
       end. A steep pulse on that tail before the re-arm must arm by the step
       rule alone on channels 0 to 3, give one record with PU_PRE and never
       NEUTRON, and be left alone on channels 4 to 7, which have STEP_ARM
       clear. A pulse rising 15 LSB a sample at most on the same tail must not
       arm on channels 8 to 11, and on a quiet re-armed lane (channels 12 to
       15) it arms by the level rule. CH_ARM reads back as the model holds it,
       the wait for the re-arm is live exactly on the STEP_ARM channels, and
       LIVE and DEAD of every PPS interval equal the model's.
     - Arm, Events and live time, Pile-up inspector
     - passing, every corner reached in all 16 rounds
   * - ``freeze_half``
     - both
     - Bumps peaking at about 30 to 40 LSB, between half and all of ARM_THR
       50, every 150 samples on every lane for 30,000 cycles, with FREEZE_HALF
       on channels 0 to 7. CH_BASELINE of every channel is read every 500
       cycles and must equal the model's. Averaged over the second half of
       the run, the baseline of a FREEZE_HALF channel must stay within 1 LSB
       of the lane's true offset, and (corner) the bumps must pull every
       other channel's baseline more than 2 LSB up.
     - Baseline restorer
     - passing, 0.20 LSB at worst with FREEZE_HALF and 2.78 LSB at least
       without, 928 reads equal to the model (both builds)

Live time at 2 Mcps
~~~~~~~~~~~~~~~~~~~

The rate unit's LIVE equals the model's on every channel and interval of these
runs, so the counting follows section Events and live time exactly. The table
gives the worst error of LIVE against the harness's own live time over two
intervals of 50,000 cycles on every channel. The step-arm figures are the worse
of the test's two lane seeds.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run
     - Level re-arm alone, whole-LSB offsets
     - Level re-arm alone, offsets 0.03 to 0.93 LSB above
     - STEP_ARM, whole-LSB offsets
     - STEP_ARM, offsets 0.03 to 0.93 LSB above
   * - Minimal build, seed 22
     - 0.54% (``make test-top_live_time_min``)
     - 0.34% (``make test-top_live_time_offset_min``)
     - 0.0042% (``make test-top_live_time_step_min``)
     - 0.0000% (``make test-top_live_time_step_offset_min``)
   * - Full build, seed 27
     - 0.92% (``make test-top_live_time``)
     - 0.91% (``make test-top_live_time_offset``)
     - 0.0044% (``make test-top_live_time_step``)
     - 0.0041% (``make test-top_live_time_step_offset``)

The target of use case 3 is 0.1% on every channel and interval. With the level
re-arm alone, every miss lies on a lane whose offset is within a quarter LSB of
a whole LSB. The arm and re-arm compares act on ``x - B/64`` against whole LSB,
so at such an offset the code edge of a decision sits within the noise of the
256-sample baseline (0.19 LSB rms), and a re-arm on a slow tail flips with it.
Whether the next pulse arms then flips too, and that is a whole event of dead
time. For a while the level compares rounded ``y`` to whole LSB. That moved the
edge half an LSB away from whole-LSB offsets and gave 0.017% and 0.090% in the
first column, but 1.05% and 0.16% in the second, and it let a pulse peaking at
ARM_THR into the baseline average in ``fault_stuck_rate``, so it was taken out
again. Before the tail hold the same settings gave 0.99% and 0.75% in the first
column, and BL_LOG2 6 with FREEZE_TIMEOUT 256 gave 1.9% on the minimal build.

With STEP_ARM the wait for the re-arm is live and a steep pulse in it arms, so
live time hangs on arm and trigger indices only. What is left is one cycle
here and there, where the level rule arms one index ahead of the step rule on
a lane at a whole-LSB offset. Before the trigger of a step arm was measured from
the sample before the arm, one event of the full build's first seed went the
other way: the harness's CFD sum was exactly 0 one sample after the arm, so it
found no crossing and timed out, while the channel, whose baseline stood 0.27
LSB above the offset, triggered. That cost 1.07% on one channel.

Before the re-arm condition of section Arm, the model was 0.38% off over four
intervals of 1,000,000 cycles (``make live-time-long``, seed 23). Noise on the
tail of a pulse that piled up late in an event crossed ARM_THR after the event
ended, and 21,303 of 142,930 arms timed out. The re-arm condition removed
those arms (none times out now). Arm and re-arm on the slow tails then
depended on a restored baseline that stood a few LSB from the lane's true
offset at 2 Mcps, until the tail hold kept the tails out of the average.
With STEP_ARM the same long run (``make live-time-step-long``, seed 23) is
0.0006% off at worst, with none of the 64 channel intervals over 0.1%. Of its
124,326 arms 6,742 came by the step rule alone, and 6 timed out.

Probes
------

These tests are in ``dv/tb/kp_top_tests_probe.cpp``. They drive what the other
tests leave alone: several faults in one event, faults on the first and last
sample of a span, and random channel settings across the legal register space.
Besides the record and counter checks of the harness, each probe keeps a log of
every sample it drove and the set each channel took, and checks every record
against the span rules of section Close-time flags from that log alone. GAP
must be set exactly when a sample of the span was invalid, OVERRANGE exactly
when a valid sample of the span had its over-range bit, and STUCK whenever a
bit held one value over the span while the range, a higher bit or a step
said it should move (exactly, where the stuck windows and the hold window are
off). A record is
REJECT exactly when it has a reason, NONPOS follows TOTAL, a negative TAIL
carries NEG_TAIL, PADDLE follows ``CH_CTRL``, FOREST and TABLE are clear after
a close-time reason, with no span there is no pile-up result, and with no span
or ``PU_THR`` 0 SHIFT reads ``0x8000``. The probes also run the pile-up edge
detector of section Pile-up inspector over the logged samples, with the
baseline the model held for each, and PU_PRE, PU_IN, PU_POST, the SHIFT value
and reason SHIFT of every record must equal what its windows give.

The probes of both builds run 1.39 million cycles, about 390 CPU seconds with
coverage on the shared machine, which adds under a minute to CI on eight
cores. The fault mix, swap race, reset, ring toggle, reorder-buffer and PPS read
probes also passed on three further seeds on the minimal build. The two random
probes ran on 37 further seeds on the minimal build and 28 on the full build,
where the only errors were corners that a seed's random draw missed.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``probe_fault_mix``
     - both
     - Use-case settings, eight rounds of one fault combination per channel
       on neutron-like pulses of 1,000 to 2,500 LSB: a gap inside a pile-up, an
       over-range sample on a ramp, a stuck bit under a muon, undershoot after
       a gap, invalid samples that also carry over-range (GAP without
       OVERRANGE), a muon in the tail, a stuck bit with pile-up, undershoot
       with pile-up and a gap, a gap in a muon's flat top, a ramp with
       undershoot, a gap on the leading edge and a ramp with pile-up. Every
       such event REJECT and never NEUTRON, the span rules on every record,
       the rate unit's reason counts against the model. Corners: each
       combination lands in its event's span at least three times, and clean
       pulses of the same kind are classed NEUTRON.
     - Close-time flags, Input faults; use case 2
     - passing
   * - ``probe_span_edges``
     - both
     - Noise-free pulses whose trigger sample is learned from a first pulse,
       then one invalid or over-range sample at ``t + S - 1``, ``t + S``,
       ``t + E`` and ``t + E + 1`` of the span, with the standard gates, the
       widest span (-64 to 1,023, with a tail gate on sample 1,023 alone), and a
       span of -8 to 100 with the peak window at 110 to 141, where a fault must
       not flag the event. GAP and OVERRANGE exactly for the samples inside
       the span. Corner: each case lands on its planned sample at least four
       times.
     - Close-time flags, Gates and features
     - passing
   * - ``probe_random_settings``
     - both
     - Three segments, each with a new random set on every channel (every
       field of the channel page, random gates, PADDLE and STEP_ARM now and
       then, NOISE_BITS 0 to 3), a plain COMMIT under traffic and a SWAP to a
       random forest of one to eight trees with reject leaves and the odd
       sixth test. Twelve extremes rotate over
       the channels: a gate from -64 to 1,023, a gate on sample 1,023 alone,
       CFD delay 1 and 32, fraction 0 and 63, HOLDOFF 0, BL_LOG2 below 4 and
       above 10, ARM_THR 0 and 16,383 (no trigger at all) and ARM_TIMEOUT 0.
       Refused gate words leave the shadow as it was. Every record against
       the model, the span rules, the reason counts, and each extreme that
       can trigger triggered. Pulses of 30 to 8,000 LSB, the coincidence
       window random up to 40 on the full build.
     - Channel registers, Configuration and commit, Evaluation, Close-time
       flags
     - passing (it found FOREST kept beside PADDLE and NEG_TAIL when the
       forest reached a reject leaf before close, and the model keeping FOREST
       beside PU_IN, both since fixed)
   * - ``probe_swap_commit_race``
     - both
     - Poisson pulses at 1 Mcps a channel with ready low half the time in runs
       of up to 300 cycles. Every 20 to 320 cycles a SWAP between two valid
       banks (normal and inverted forest), a COMMIT of a new set on one to four
       channels (two sets that differ in arm threshold, CFD, holdoff, gates,
       ToT threshold and tail choice), or both, and now and then a shadow
       write between a COMMIT and the take. Every record's BANK, CLASS and
       features against the model, the span rules and the reason counts.
       Corners: a hundred swaps and commits, triggers at a swap edge and at
       the edge after, an arm at the edge of a COMMIT, and a hundred events
       on each set and each bank.
     - Bank use, Configuration and commit, Requests that meet; use case 4
     - passing (124 swaps, 196 commits, 1,261 events on the minimal build)
   * - ``probe_reset_phases``
     - both
     - Seven epochs of Poisson traffic, each cut by a reset of the block and
       the AXI slave (1 to 8 cycles) with a burst open, a COMMIT pending, just
       after a SWAP with the old bank held, one to four edges after a PPS
       edge, between the two words of a node write, with a register read
       open, or at a random cycle. Before each reset the records so far match
       the model's events in order. After it an access starts in the first
       cycle (ID, RATE_LATCHES, TIME_LO, HEAD, COMMIT, TREE_STATUS, a gate
       shadow, COINC_WINDOW, LIVE_LO in turn) and completes normally, and the
       control, ring, rate, tree and trigger registers read their reset
       values. A last epoch is checked to the end.
     - Reset; DR7
     - passing
   * - ``probe_backpressure_long``
     - both
     - Use case 1 for 150,000 cycles with ready low half the time in runs of
       up to 1,000 cycles and write responses up to 300 cycles late, PPS
       every 37,000 cycles with every latched set read and checked, and on
       the full build the widest coincidence window. No drop, every record,
       CLASS_LATENCY_MAX within 40.
     - Host rings, Rates and live time; use case 1, DR11
     - passing (CLASS_LATENCY_MAX 19 on both builds)
   * - ``probe_pps_read_edges``
     - both
     - Forty PPS edges among light traffic with host polling paused, each
       with one read timed to complete from ``k + 1`` to ``k + 7``: ELAPSED_LO
       (against the PPS edges the test placed), RATE_LATCHES, a channel's
       LIVE_LO (against the rate model) and IRQ_STATUS.PPS. A latched read
       completing at ``k + 5`` or later returns the new set and an earlier one
       the previous set, and PPS is seen from ``k + 3``. Corners: reads
       completing at ``k + 4`` and ``k + 5`` of each latched kind, and at
       ``k + 2`` and ``k + 3`` of IRQ_STATUS.
     - Reading the latched set, Time base
     - passing
   * - ``probe_rob_pressure``
     - both
     - Poisson pulses at 1 Mcps a channel with ready low half the time in runs
       of up to 20,000 cycles, so the reorder buffer fills and drops, a SWAP
       between two valid banks every 900 cycles and a PPS edge every 13,000
       with each latched set read. Every record that arrives matches the
       model's event in close order. Per channel TRIGGERS equals the records
       received plus ROB_DROP, SEQUENCE runs without a gap, ROB_DROP is set in
       IRQ_STATUS, every latched set's elapsed, live and dead equal the rate
       model's and its class, veto and reason counts equal those of the
       records between two RATE_SEQUENCE values, and the latched ROB_DROPS add
       up to the channels' counters.
     - Event order and drops, Rates and live time
     - passing (954 drops of 1,630 triggers)
   * - ``probe_commit_edges``
     - both
     - Noise-free pulse pairs with host polling paused. Each round writes a
       new CFD fraction and ToT threshold into one channel's shadows and a
       COMMIT inside the first event, which the channel takes at the index
       ``j`` after the event's end, then one more shadow write and a second
       COMMIT timed to complete at the arm of the second pulse, the edge
       before it, or at ``j - 1``, ``j``, ``j + 2`` and ``j + 3``. ToT and
       fine time in the records show which
       set each event used, and a PPS latch after the run checks every take's
       dead indices against the model. Corner: each COMMIT completes on its
       planned edge.
     - Configuration and commit, Requests that meet
     - passing (it found the model taking the set again for a COMMIT at
       ``j`` or ``j + 2``, which the take at ``j`` serves, since specified so
       and fixed in the model)
   * - ``recover_smoke``
     - both
     - Pile-up recovery on the use-case settings with four settings in turn
       over the channels: the example of section Pile-up recovery, FIT_LOG2 0
       with CUT_BACK 0, FIT_LOG2 4 with a margin of 0, and RECOVER clear. Each
       channel takes four pairs of a 1500 LSB gamma and a 300 to 1560 LSB
       pulse 13 to 199 samples after it. Every record against the model,
       RECOVERED and the reserved bits included, and the latched RECOVERED
       counts. A ``CH_RECOVER`` word with FIT_LOG2 5 is refused, and the five
       recovery registers of every channel read back their shadows. Corners:
       recovered pairs, pairs refused by a condition, and every pair of the
       channels with RECOVER clear.
     - Pile-up recovery, Channel registers, Rate registers
     - passing (27 recovered and 21 refused of 64 events on both builds)
   * - ``recover_random``
     - both
     - Poisson pulses at 400 kcps a channel on the use-case settings with
       random gates, peak windows up to 410 samples and random recovery
       words (RECOVER clear one time in six, any CUT_BACK and FIT_LOG2,
       RECOVER_MIN up to 59, margins up to 39 LSB, and fractions of a random
       decay with their low bits disturbed). The decay test is drawn from a
       generator of its own, so the other words stay as before:
       CHECK_MARGIN 0 one time in three, else 1 to 24 LSB, and R32 of the
       same decay with its low bits disturbed. Every 10,000 cycles four
       channels take new recovery words with a COMMIT, and short valid gaps
       and over-range runs land on random lanes. Every record against the
       model and the reason and RECOVERED counts of the run. Corners: 200
       recovered events, 10 refused by the falling-tail test, 10 refused by
       the decay test and 100 recovered with the decay test on.
     - Pile-up recovery, Configuration and commit
     - passing on both builds: 388 recovered of 1,560 events, 37 refused by
       the decay test and 178 recovered with it on
   * - ``probe_random_faults``
     - both
     - Two segments of random sets and forests as in
       ``probe_random_settings``, with a fault of a random kind every 300 to
       1,200 samples on every lane: valid gaps and over-range runs of 1 to 100
       samples, muons of 20 to 60 saturated samples, a random bit (0 to 12)
       stuck at a random value for 200 to 2,200 samples, ramps that go and
       come back, and undershoot under a neutron-like pulse. The stuck windows
       stay off on the even channels, so STUCK there follows the span verdict
       exactly. Every record against the model, the span rules and the reason
       counts.
     - Close-time flags, Input faults; use case 2
     - passing
   * - ``probe_ring_toggle``
     - both
     - Poisson pulses at 1 Mcps a channel into a 1 KiB record ring read by a
       host that polls every 100 to 1,600 cycles, ENABLE cleared and set again
       at random, and SLVERR or DECERR on six bursts (two of them in a row).
       Right after each error response ENABLE is written, and it must be
       refused while a burst is still out; once none is, it is accepted and
       STOPPED clears. Every received record matches the model in order,
       records plus drops equal the triggers, SEQUENCE rises, and the numbers
       the host never saw equal DROP_FULL plus DROP_ERROR plus DROP_DISABLED.
       Corners: drops of each kind, toggles, stops and a refused ENABLE.
     - Host rings, Error outcomes, Requests that meet; DR9
     - passing
   * - ``probe_bl_ref_capture``
     - both
     - Noise-free lanes and DRIFT_DIST 20 LSB. BL_REF at the lane's level
       (channels 0 to 3) and 50 LSB off (4 to 7), bit 31 of CH_BL_REF set
       from the start (8 to 11), and a set with bit 31 and BL_REF 70 LSB off
       taken after RUN rose (12 to 15), so that the reference is the baseline
       captured at that rise. Then RUN falls, lanes 0 to 3 and 8 to 15 rise by
       40 LSB and RUN rises again. DRIFT of every record is judged from the
       lane levels as well as against the model.
     - Input faults (drift)
     - passing (it found the model taking the programmed BL_REF for the set
       taken after RUN rose, since fixed)
   * - ``probe_pileup_edges``
     - both
     - Noise-free gamma pulses with PU_THR 20 LSB, a pre-gate window of 32
       and a post-gate window of 64, each with a small pulse (about 30 LSB,
       under ARM_THR) whose edge lands one index before the pre-gate window,
       on its first and last index, on the last index of the span, on the
       first index after it, on the last shift sample, on the last guard
       sample and the one after, and on the last index of the post-gate window
       and the one after. PU_PRE, PU_IN, PU_POST and whether the shift test
       abstains follow from the window each edge falls in. Corner: every
       edge lands on its planned index at least five times.
     - Pile-up inspector
     - passing

Pile-up recovery
----------------

These tests are in ``dv/tb/kp_top_tests_recover.cpp``. Most of them run on
noise-free lanes, where each event is planned. A second pulse is placed so
that its first sample over the pile-up threshold falls on a chosen index, and
before the run the test rehearses the event on a noise-free lane of its own,
so that a stimulus that would not give the cut and the outcome it was built
for fails at once. During the run the test keeps every sample it drove with
the baseline the model held for it, and after it runs the pile-up edge
detector and the recovery rules of section Pile-up recovery over those
samples. Every planned event must then show the outcome it was built for, and
its record must agree: RECOVERED as planned, PU_IN and SHIFT clear and the
SHIFT field ``0x8000`` when recovered, PU_IN when a PU_IN edge did not lead to
a recovery, the reasons its stimulus must set or leave clear, REJECT exactly
when a reason is set, and TOTAL, SHORT, TAIL, PEAK, RISE and TOT equal to the
sums over the samples with the extrapolated stream from the cut on. The
model's edge, peak, reference, cut, level, verdict and features of each
planned event, and its check level when the decay test is on, must equal
those found on the samples too, so a fault shared by
the model and the design still fails the test. On the RTL before the channel
had its recovery engine, all fourteen runs failed on every event planned as
recovered, and the model already agreed with the samples on every event.

Unless a row says otherwise, PU_THR is 40 LSB with a pre-gate window of 32 and
a post-gate window of 64, the gates are the standard ones (span ``t - 8`` to
``t + 199``), and recovery runs with CUT_BACK 2, FIT_LOG2 3, RECOVER_MIN 30,
the fractions of a 40-sample decay and a RECOVER_MARGIN of 2,000 LSB, which
keeps the falling-tail test out of the way. The decay test is off
(CH_RECOVER_CHECK 0) except in ``recover_check``.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``recover_cut``
     - both
     - Every channel has its own CUT_BACK (0, 1, 2, 3, 7 or 15), FIT_LOG2 (0
       to 4) and RECOVER_MIN (0 to 183), one has recovery off and one a
       RECOVER_MIN of 1,023. Eight rounds: the cut one sample before the
       earliest cut that meets RECOVER_MIN and lies ``L + 1`` past the
       qualifying peak (PU_IN), on that cut and with the edge on the last
       span sample (recovered), on a neutron-like pulse, a third pulse 40
       samples after the second behind a cut that fails (PU_IN, although the
       third pulse alone would be recovered) and behind one that holds
       (ignored), a saturated second pulse (recovered, no OVERRANGE), and a
       300 LSB pulse three samples after a 3,000 LSB one (no PU_IN edge, not
       recovered). On the channel with RECOVER_MIN 0 and FIT_LOG2 4 the
       qualifying peak sets the earliest cut, so the first round puts that
       peak on the first sample of the level window. RECOVERED_c of every
       channel after a PPS latch against the model and the plan, and
       CLASS_LATENCY_MAX within 40.
     - Pile-up recovery, Rate registers; RC4
     - passing on both builds: 70 of 128 events recovered,
       CLASS_LATENCY_MAX 17
   * - ``recover_faults``
     - both
     - Cut at ``t + 60``, each case under a gamma and a neutron. An invalid
       sample on the last or the first sample of the level window (GAP and
       PU_IN), one just before the window (recovered, GAP), on the cut, on
       the last span sample, a run after the cut, and one on the edge
       itself, which moves the edge and the cut one sample on (recovered, no
       GAP). An over-range sample on the last or the first sample of the
       level window (recovered, OVERRANGE, so REJECT), on the cut, on the
       last span sample and a run from the cut to the end of the span
       (recovered, no OVERRANGE). Undershoot of 40 to 250 LSB from
       ``t + 20`` takes the level below the baseline on at least six
       recovered events, so the level and the stream round towards minus
       infinity.
     - Pile-up recovery, Close-time flags, Error outcomes
     - passing on both builds: 28 of 32 events recovered, 8 of them
       with a negative level
   * - ``recover_stuck``
     - both
     - 3 LSB noise, NOISE_BITS 3, RECOVER_MARGIN 30 LSB and a 600 LSB second
       pulse with the cut at ``t + 78``. Bit 2 sticks at 0 or at 1 from each
       of the 32 indices before the cut until 60 samples past the span:
       every event recovered and STUCK. A third round without the fault is
       recovered without STUCK.
     - Pile-up recovery, Input faults; RC2
     - passing on both builds: all 48 events recovered, the 32 with a
       stuck bit STUCK
   * - ``recover_margin``
     - both
     - Eight channel pairs, each with its own CUT_BACK, FIT_LOG2, cut and
       first pulse. The rehearsal gives the level above the lowest point of
       each, one channel of a pair gets the smallest RECOVER_MARGIN that
       passes it and the other one LSB less, and a commit swaps them for the
       second round: recovered on the first, PU_IN on the second. With
       FIT_LOG2 0 the level lies exactly on the margin.
     - Pile-up recovery; RC1
     - passing on both builds: 16 events recovered and 16 PU_IN, 6
       levels exactly on the margin
   * - ``recover_ramp``
     - both
     - The case of RC1 on 3 LSB noise: a 300 LSB gamma, RECOVER_MARGIN and
       SHIFT_LIMIT of 10 LSB, and a +200 LSB ramp of 0.5 LSB a sample from
       ``t + 10``, alone on eight channels and with a second pulse of 300 to
       1,000 LSB from ``t + 60`` to ``t + 130`` on the other eight, in two
       rounds. Every ramp event is PU_IN and REJECT and none is recovered.
       In a third round without the ramp, RECOVERED follows the samples and
       at least eight events are recovered.
     - Pile-up recovery; RC1
     - passing on both builds: all 32 ramp events REJECT, all 16 second
       pulses without a ramp recovered
   * - ``recover_meets``
     - both
     - Sixteen events two samples apart. A COMMIT after every trigger and
       before every cut, whose set turns recovery off on the even channels
       and sets CUT_BACK 15 and FIT_LOG2 1, with their fractions, on the odd
       ones: the open events recover with
       their own set, COMMIT reads ``0xFFFF`` until they end, and the next
       events use the new set. A COMMIT after every cut brings the old set
       back for the events after it. A SWAP inside open recovered events
       leaves them on bank 1, and the next events take bank 0 with the
       inverted forest. Then a reset after every cut and before the first
       close, a CH_RECOVER read in the first cycle after it (0, no PSLVERR),
       the recovery registers, RECOVERED_c and TRIGGERS at 0, and a checked
       epoch after it.
     - Configuration and commit, Bank use, Reset
     - passing on both builds: 72 of 80 events recovered
   * - ``recover_registers``
     - both
     - Reset value 0 of the four recovery registers of every channel and of
       RECOVERED_c. Random words with FIT_LOG2 0 to 4 read back with the
       unnamed bits clear, FIT_LOG2 5 to 7 refused with PSLVERR and the
       shadow unchanged, also after a COMMIT. Then one to five events with a
       second pulse per channel, recovery off on every fourth channel, and
       RECOVERED_c after a PPS latch against the model and the plan, then 0
       for an interval without records.
     - Channel registers, Rate registers, Error outcomes
     - passing on both builds: 33 recovered records counted
   * - ``recover_check``
     - both
     - The decay test with the use-case settings (CHECK_MARGIN 4 LSB, R32
       29447) on quiet lanes, one case a channel: a clean gamma and a clean
       neutron tail (recovered), R32 set from a rehearsal so that the level
       lies 256 and 257 (1/64 LSB) above and below the prediction
       (recovered, PU_IN), ramps of -0.5 and +0.1 LSB a sample under a gamma
       and of -0.1 and +0.1 under a neutron from ``t + 10``, each with a
       second pulse that passes the falling-tail test (PU_IN, REJECT, never
       NEUTRON), an invalid sample on the first and the last index of the
       check window (PU_IN with GAP) and just before it (recovered with
       GAP), the qualifying peak at ``c - L - 33`` (recovered) and
       ``c - L - 32`` (PU_IN) with RECOVER_MIN 30, and ``FIT_LOG2`` 3 with
       CUT_BACK 5 (recovered). A rehearsal checks that only the condition
       the case is about fails. Five rounds: the test on, CHECK_MARGIN 0
       after a COMMIT (every event recovered), the test written before the
       round and committed inside every open event before its cut (the
       events keep it off), the reverse (they keep it on), and a last round
       with the test off. Before the run, CH_RECOVER_CHECK reads 0 after
       reset and reads back random words with bits 14 and 15 clear, before
       and after a COMMIT. Every record against the model, the model's check
       level against the samples, and RECOVERED_c after a PPS latch.
     - Pile-up recovery, Configuration and commit, Channel registers
     - passing on both builds: 62 of 80 events recovered, the four levels
       on the margin exactly 4 LSB from their prediction, and all 8 ramp
       events with the test on REJECT (on the RTL before the decay test, the
       18 events planned to fail it were recovered, the neutron ramps
       NEUTRON, and CH_RECOVER_CHECK read 0)

Template fit
------------

These tests are in ``dv/tb/kp_top_tests_fit.cpp``. They load fit settings and
weights through the harness, which has the model decide every fit write and
read, checks that nothing that must wait for a CLEAR walk completes inside
it, and compares TREE_STATUS bits 7 to 9 with the model. A monitor bound into
``kp_tree`` reports the twelve features of every closing slot, and the harness
compares the four fit features of every event with the model's, besides its
record (bit 237 and SHORT and TAIL carrying ``FIT_A`` and ``FIT_B`` with
FIT_RECORD set). The weights come from the recipe of section Template fit,
applied to the use cases' gamma and neutron shapes through their CFD crossing
(``dv/tb/kp_fit_weights.h``), or are random words where a test needs every
product to count. Unless a row says otherwise the window is ``FIT_START`` -8
with ``FIT_LEN`` 128, inside the standard gates. The use-case runs take the
window of the use-case table, ``FIT_START`` 0 with ``FIT_LEN`` 128.

The use-case residual tree is a tree of its own: a THRESHOLD node on
``FIT_RESIDUAL`` against twice the noise energy of the window (3 LSB rms is
0.5625 a sample at the features' scale, 72 over 128 samples) and a RATIO node,
with at most two tests after the residual. The RATIO node rejects a residual of
1/128 of ``FIT_ENERGY`` or more when the window starts at the trigger sample or
later, as in the use cases, and of an eighth or more when it starts before,
where the window holds the pulse's rise and a clean pulse leaves up to about
10% of its energy off the plane.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``fit_start_edges``
     - full
     - ``FIT_START`` -64, -63 and -62 and a window ending at 1023, four
       channels each, every window seeing a gamma and a neutron aimed at the
       middle of each phase.
     - Template fit, TF4
     - passing
   * - ``fit_lengths``
     - full
     - One-sample and 128-sample windows at either end of the offsets and a
       few lengths between, and weights at their top under saturated muons,
       which clamp ``FIT_A``, ``FIT_B`` and ``FIT_RESIDUAL``.
     - Template fit
     - passing
   * - ``fit_phase_boundaries``
     - full
     - Fine times on each side of each phase boundary on noise-free lanes with
       random weights, so that a wrong phase changes every feature.
     - Template fit
     - passing
   * - ``fit_span_faults``
     - full
     - A window of 150 to 277 past the gates' end at 199, with a gap, an
       over-range sample or a pile-up edge at 200, 240 or 277 (in the span
       with the fit on, outside it without) and at 279 (outside both).
     - Template fit, Close-time flags, Pile-up inspector
     - passing
   * - ``fit_clear``
     - full
     - FIT clear with a window written (features 0), FIT set over weights that
       only the CLEAR wrote, and FIT set with weights, with the records
       carrying ``FIT_A`` and ``FIT_B``, and a gap that lies in the span of the
       last group only.
     - Template fit, Load rules, TF2
     - passing
   * - ``fit_swap_edges``
     - full
     - SWAP against events that arm and trigger in the cycles around it, with
       other windows, weights and trees in the two banks, then windows and
       weights changed by swaps under Poisson pulses.
     - Bank use, TF1
     - passing
   * - ``fit_load_rules``
     - full
     - The write rules with the examples of section Fit registers, addresses
       of the region that name no register, broadcasts, VALIDATE with and
       without FIT before a CLEAR since reset, and writes to the active bank
       and to a bank that slots hold.
     - Load rules, Fit registers, Error outcomes, TF2
     - passing
   * - ``fit_first_swap``
     - full
     - Events before the first swap latch an invalid bank (features 0, REJECT
       with FOREST and TABLE), and a bank whose weights only the CLEAR wrote
       fits with ``w1 = w2 = 0``.
     - Evaluation, Template fit, TF2
     - passing (it found the model classifying events of an invalid bank,
       since fixed in the model)
   * - ``fit_clear_walk``
     - full
     - CLEAR walks with accesses during them: node, count, status, ID and SWAP
       complete inside the walk, a weight read, VALIDATE, CLEAR and fit writes
       after it, and TREE_STATUS read back to back through a walk.
     - Load rules, Requests that meet
     - passing (it found the model clearing CLEARED at a second CLEAR, since
       fixed in the model)
   * - ``fit_held_read``
     - full
     - Host reads of the bank a channel fits with, active or held after a
       swap in the middle of a window, each within 160 cycles.
     - Load rules, Requests that meet
     - passing
   * - ``fit_record_select``
     - full
     - FIT_RECORD changed by commits under Poisson pulses, on the odd channels
       one commit later than on the even ones.
     - List-mode record, TF5
     - passing
   * - ``fit_close_together``
     - full
     - Pairs of channels with the same noise-free pulse, one closing by its
       window and one by its gates at the same offset, and every channel at
       once.
     - Gates and features, Event order and drops
     - passing
   * - ``fit_reset``
     - full
     - A reset in the middle of the windows with fit accesses from the first
       cycle after it, and a CLEAR walk cut by a reset.
     - Reset, Load rules
     - passing
   * - ``fit_latency``
     - full
     - The window ending last with the residual tree and every other round a
       second pulse in the window, so that events take both residual tests,
       ``CLASS_LATENCY_MAX`` at most 39 cycles (``29 + 5r`` for ``r = 2``).
     - Evaluation, TF6
     - passing: 33 cycles, 240 events with both residual tests
   * - ``use_case_rate_fit_short``
     - full
     - A short run of use case 1 with the fit and the residual tree.
     - TF6
     - passing: ``CLASS_LATENCY_MAX`` 19, 844 records
   * - ``reconfigure_fit``
     - full
     - Use case 4 with fit windows, weights and trees changed by swaps over
       80,000 cycles, every event fitted and classified by its latched bank.
     - Bank use, TF1
     - passing
   * - ``use_case_psd_fit_short``
     - full
     - A short run of use case 3 with the fit, the residual tree and the
       forests on the fit features and on both discriminants. ``make
       top-psd-fit`` runs the full use case on its model.
     - Template fit, TF3
     - passing: none of 960 clean pulses rejected by the residual tree
   * - ``recover_fit``
     - full
     - A recovered event's fit on its substitute. The even channels fit -8
       to 119 and the odd ones 60 to 187, and a second pulse in the tail gate
       puts cuts before, inside and after each window.
     - Pile-up recovery, Template fit
     - passing
   * - ``fit_minimal``
     - minimal
     - The fit region refused (reads 0), FIT_RECORD reading 0, nodes on
       features 8 to 11 reading 0, and CLEAR running no walk.
     - Build without the fit
     - passing (it found refused reads of the register block's own pages
       returning the page decode's word, since fixed in ``kp_csr``)
   * - ``fit_model``
     - none
     - Hand-worked cases of the fit on the model: the worked example from the
       recipe to the features, with a channel that has FIT clear, setting
       words and their refusals, the map of the fit region, feature indices
       8 to 15 in the node word, a window ending after the last gate and one
       from -64, the features' clamps and rounding, a recovered event's
       window, CLEAR walks and VALIDATE with FIT set, a reset during a walk,
       FIT_RECORD latched at each trigger, the build without the fit, and the
       use-case weights' shape.
     - Template fit, Load rules, Fit registers
     - passing
   * - ``use_case_rate_fit``, ``use_case_faults_fit``
     - full
     - Use cases 1 and 2 with the fit, outside CI (``make top-long-fit``).
     - TF6, Template fit
     - ``use_case_rate_fit`` passing (41,405 records, 0 drops, 19 cycles);
       ``use_case_faults_fit`` passing (all 1,609 harmed events REJECT, none
       NEUTRON)

The unit tests of ``kp_fit`` (``fit_random``, ``fit_random_seed2``,
``fit_extremes``, ``fit_edges``, ``fit_timing``, ``fit_back_to_back``,
``fit_clear``, ``fit_residual``, ``fit_host`` and ``fit_reset``) drive the
engine as the channel and the table unit would and compare it with a reference
of their own in ``dv/unit/fit/fit_model.h``, written with 128-bit integers.
The forest's unit tests ``tree_fit`` and ``tree_fit_off`` check the fit
tables' rules and walk against the forest bench's model, and ``pu_fit`` the
window in the channel's span, close and event end.

LED pulser and gain tracking
----------------------------

The directed tests are in ``dv/tb/kp_top_tests_led.cpp`` and
``dv/tb/kp_top_tests_led_track.cpp``, the use-case runs in
``dv/tb/kp_top_tests_led_uc.cpp``. The harness plays the LED: at every rise
of ``led_fire`` it adds an LED pulse to each lit lane 20 samples after the
fire, with the shape, light and spread the test gives, and it can scale each
lane's detector gain over time for physics and LED pulses alike. Which lanes
are lit is the harness's own setting, apart from ``LED_MASK``, so a masked
lane that is not lit is a dark fibre. The model predicts every fire, window,
LED bit, latched gain, scaled feature, block, update and its edge, count and
alarm, and the harness compares every record with it, reads ``GAIN`` after
each update the model makes when a test asks, and at the end of each test
compares the LED page and the rate unit's ``LED_c`` counts. Each test also
checks expectations of its own worked from the specification.

.. list-table::
   :header-rows: 1
   :widths: 18 10 40 18 14

   * - Test
     - Build
     - Checks
     - Specification, review
     - Status
   * - ``led_smoke``
     - both
     - Fires on 16 lit channels and a dark one, one LED event per channel a
       fire, REJECT with bit 238, ``LED_FIRES``, ``LED_MEAN`` after a block,
       gain updates with TRACK set and the records scaled by them.
     - LED pulser and gain tracking
     - passing
   * - ``led_fire_period``
     - both
     - Periodic fires at 8,192 and 70,000 edges, widths 1, 4 and 255,
       ``LED_TIME`` across a 2^32 boundary and ``LED_FIRES``, the period
       restarting at ENABLE and at a command, FIRE refused 8,191 edges after
       a fire and accepted at 8,192, a command on a periodic fire's edge
       counted once, FIRE refused inside a window, refused settings and the
       edges of the LED region.
     - Fires, LED5
     - passing
   * - ``led_window_edges``
     - both
     - Triggers on the first and last index of a window and one outside each
       end, with ``LED_DELAY`` 0, 16 and 2,047 and ``LED_WINDOW`` 1, 16 and
       255, settings written inside a window applying to the next fire, and
       two LED triggers of one channel in one window.
     - Window and LED events
     - passing
   * - ``led_event_reasons``
     - both
     - LED events with each close-time reason, with SHIFT, recovered, out of
       band and on a paddle channel beside physics triggers of the same
       samples: REJECT, bit 238, FOREST and TABLE clear, no part in MULT or
       VETO (full build), ``LED_OUTLIER``, ``LED_RUN``, reason and class
       counts and ``LED_c``.
     - Window and LED events, Tracking
     - passing
   * - ``led_burst_latency``
     - both
     - SCALE set with the use-case forest and a reject tree the LED pulses
       would trip: two bursts of 16 LED events closing in one cycle (class
       latency at most 31), then 12 LED events with two physics events
       closing in the same cycle and up to four cycles either side (at most
       36).
     - Gain and scaling, Evaluation
     - passing
   * - ``led_scale_features``
     - both
     - All twelve features at the forest and in the records against the raw
       values times gains 0.5, 1.0 and ``0xFFFF``, with TOTAL and PEAK
       saturating, negative tails rounding down, a gain of 0 leaving NONPOS
       clear, a GAIN write at ``t + 10`` applying and one at ``t + 11`` not,
       LED events unscaled, SCALE refused while RUN is set or a slot is held,
       and FIT_A and FIT_B in the records on the full build.
     - Gain and scaling, LED1
     - passing
   * - ``led_track_control``
     - both
     - ``LED_REF`` written during an update and in the edges around its
       start, SMOOTH and the gain limits changed mid-queue (``GAIN_MIN``
       above ``GAIN_MAX`` too), TRACK cleared in the middle of a queue of 16
       updates and GAIN writes after it that stick, a GAIN write refused
       while TRACK is set, and ``LED_AVG`` lowered and raised mid-block.
     - Tracking, LED3
     - passing
   * - ``led_miss_busy``
     - both
     - A lane with a valid gap and a lane stuck at a constant reaching MISS,
       a channel inside a long event counting BUSY with its run kept, a dark
       fibre with physics at 2 Mcps reaching MISS and then neither summing
       nor updating, RANGE on both sides, W1C of the alarms and
       ``IRQ_STATUS.LED``.
     - Misses and alarms, LED2
     - passing
   * - ``led_reset``
     - both
     - A reset in mid-window with ``led_fire`` high and one in mid-update,
       each followed by a GAIN read or a FIRE command in the first cycle
       after reset, and the page at its reset values.
     - Reset
     - passing
   * - ``led_dead_window``
     - both
     - Live and dead counts over PPS intervals with a latch edge inside a
       window: masked quiet channels dead exactly on the window's indices,
       unmasked ones never, and ``LED_c`` adding up to the LED records.
     - Window and LED events, Rates and live time
     - passing
   * - ``led_model``
     - none
     - Hand-worked cases of the LED rules on the model: the bisection,
       smoothing and clamp, blocks and means, runs and MISS.
     - Tracking, Misses and alarms
     - passing
   * - ``led_use_case_rate_short``
     - both
     - Use case 1 with the LED on every channel at ``LED_PERIOD`` 8,192,
       SCALE and TRACK set, a short run; ``make top-long`` runs the full use
       case with the LED as ``led_use_case_rate``.
     - LED settings of the use cases, use case 1
     - passing: 0 drops, ``CLASS_LATENCY_MAX`` 34 cycles (35 on the long run)
   * - ``led_use_case_faults``
     - both
     - Use case 2's fault mix with the LED on every channel.
     - use case 2
     - passing: every harmed event REJECT, none NEUTRON
   * - ``led_live_time_step``
     - both
     - Use case 3's live time at 2 Mcps with ``STEP_ARM`` set and the LED on,
       the harness's true live time leaving out the window indices of masked
       channels.
     - Rates and live time, use case 3
     - passing: worst 0.0043%
   * - ``led_reconfigure``
     - both
     - Use case 4 with GAIN writes (accepted and refused), LED settings,
       TRACK cleared over queued updates, ``LED_AVG`` changed mid-block and
       ``LED_REF`` written during updates, beside the bank swaps, commits,
       boundary swaps and PPS latches of ``reconfigure``.
     - Tracking, LED3, use case 4
     - passing
   * - ``led_drift_short``
     - minimal
     - A short twin of the drift run: blocks of two fires, a 2% ramp and a
       step, every record, gain and count against the model, and looser
       limits stated in the test (5% line, 2% rms, the step below 3% within
       three updates). ``make top-led-drift`` runs the drift run of the
       specification's settings beside the same run without drift on the
       minimal build and compares the gammas classed NEUTRON with
       ``dv/uc3/led_drift_compare.py``.
     - LED settings of the use cases, LED4
     - passing; the long run meets its four targets (section LED pulser and
       gain tracking of the results)

The unit tests of ``kp_led`` compare it edge by edge with a reference of its
own in ``dv/unit/led/led_model.h``: ``led_engine_corners``,
``led_engine_random``, ``led_engine_smooth``, ``led_engine_clamp`` and
``led_engine_timing`` (the bisection against the exact quotient over 3,513
corner pairs and 300,000 log-uniform pairs, every ``LED_SMOOTH``, the clamp
and RANGE, done at 96 cycles, cancels), ``led_queue`` and ``led_track_clear``
(16 blocks in one fire, TRACK cleared at five points of the queue),
``led_periodic``, ``led_command``, ``led_width``, ``led_window`` and
``led_registers``, ``led_verdicts``, ``led_blocks``, ``led_block_1024``,
``led_misses``, ``led_random`` and ``led_tap_timing``, and ``led_reset`` (40
resets with an access in the first cycle after each). ``gain_random``,
``gain_worst`` and ``gain_reset`` check ``kp_gain`` against a reference of the
scaling, with the back-to-back worst case of the fixed lag. ``rob_led`` and
``coinc_led`` check the reorder buffer's LED records and tap and the
coincidence unit's LED triggers.

Coverage
--------

Every test model is built with Verilator's line coverage and its cover
properties, and every run writes its counts to ``coverage.dat`` in its own
folder. ``make coverage`` runs the registered tests, merges their counts with
``verilator_coverage`` and reports, for each file of ``rtl/design.f`` and in
total, the lines and branches that at least one test reached. The target of
the requirements is 90% of lines and 90% of branches. A branch is one arm of
an ``if`` or of a ``?:`` in procedural code, counted once however many
instances and parameter sets a test builds. Each case item counts as a line,
and continuous assignments carry no coverage point, which is why ``kp_top.v``
has no figure. The macro models and the bound checkers are left out.
``build/coverage/missed.txt`` lists every uncovered line and branch, and
``make coverage-annotate`` writes the sources with their counts to
``build/coverage/annotated``.

Six tests do not count. ``forest_model``, ``count_model``,
``channel_model``, ``fit_model`` and ``led_model`` never run their design
model, and
``gate_checker`` drives ``kp_gate`` outside its legal use to show that its
checker catches it.

The coverage build costs little. Instrumenting the models added about 22% to
the build of a top-level model (188 against 153 CPU seconds) and 15% to 36%
to a top-level run (``top_poisson_min`` 12.3 s against 9.0 s,
``top_use_case_faults_min`` 36.4 s against 31.6 s). A second build of every
model for coverage alone would cost a whole build and run more, so the test
models carry the coverage and CI runs ``make coverage`` in place of
``make test``. The mutant runs build without it (``COVERAGE=0``).

The target fails when a test fails, when a counted test left no data (a
known failure writes its data at its verdict too), when a file with
procedural code has no data, when the data cannot be read, or when a figure
is under 90%. A shortfall or a missed cover point can
stay in CI only as a known issue in ``dv/known_issues.txt``, under the names
``coverage.lines``, ``coverage.branches`` and ``cover.NAME``, with the check
``missed`` and its reason.

Code that no shipped build can reach is left out through
``dv/coverage_exclusions.txt``, one entry a line with its reason. An entry
names the file, the text of the line and the part left out (the whole line, or
one branch arm). Because it names the text and not the line number, it follows
the line when the file changes, and an entry whose text is missing or not
unique fails the report. An excluded line that a test reaches is reported, since
its reason is then wrong. The entries today are a branch on a constant, a
case item that its guard rules out, a state that is entered and left by the
same edge, and the default of a full state case.

Three tests were added for coverage. ``dma_counter`` runs the saturating
counter of the DMA and capture units with a 12-bit increment, so that it
reaches 0xFFFFFFFF in about a million cycles and must stay there.
``rob_full`` (below) fills the reorder buffer at the top level, which no other
top-level test does, and ``tree_command_zero`` writes TREE_CTRL with command
0.

With every test merged, all 3,272 lines and 1,247 of 1,248 branches are
reached (``make coverage`` at f4922e1). The missing branch is the saturation of TREE_FAULTS in
``kp_tree_table.v``, which takes 2^32 table faults and so stays out of reach
of simulation, although the chip can reach it.

Cover points
~~~~~~~~~~~~

Each corner case of the requirements and each outcome the use cases rely on
is a ``cover property`` in a bound checker (``dv/checkers/*_cover.sv``).
``make coverage`` prints every point with its count, and a point that no
test reaches fails the target. The points of ``kp_top_cover`` count at the
top level only, and the others count in the unit tests too.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Point
     - Checker
     - Reached when
   * - ``trigger_in_freeze``
     - ``kp_channel_cover``
     - A channel arms while its restorer adds no sample, because the restorer
       is frozen or its 16-sample guard is refilling after a freeze
       (requirements corner, test ``trigger_in_freeze``).
   * - ``swap_at_trigger``
     - ``kp_tree_cover``
     - A trigger latches the bank in the first cycle after a SWAP and takes
       the new bank (requirements corner, test ``bank_swap_edges``).
   * - ``swap_in_flight``
     - ``kp_tree_cover``
     - A SWAP while a slot still runs on the old bank (use case 4, test
       ``reconfigure``).
   * - ``zero_total``
     - ``kp_top_cover``
     - A record retires with TOTAL exactly 0 (requirements corner, test
       ``zero_total``).
   * - ``two_channels_close``
     - ``kp_top_cover``
     - Two or more channels close in the same cycle (requirements corner,
       test ``close_two``).
   * - ``ring_full_at_pps``
     - ``kp_top_cover``
     - A PPS latch while the record ring reads FULL (requirements corner,
       test ``rate_pps_ring_full``).
   * - ``class_neutron``, ``class_gamma``, ``class_ambiguous``
     - ``kp_top_cover``
     - A record of each forest class retires (use cases 1 and 3).
   * - ``reason_stuck`` to ``reason_paddle``
     - ``kp_top_cover``
     - A record retires with each of the twelve reject reasons (use case 2
       and the close-time flags).
   * - ``pu_post``, ``veto``, ``captured``
     - ``kp_top_cover``
     - A record retires with each late flag (use cases 2 and 5, coincidence).
   * - ``rob_full_drop``
     - ``kp_top_cover``
     - Admission drops an event because the reorder buffer is full.
   * - ``ring_full_drop``, ``ring_error_drop``, ``ring_disabled_drop``
     - ``kp_top_cover``
     - The record ring drops a record as full, after an error response, and
       while it is disabled.
   * - ``eight_bursts_in_flight``
     - ``kp_top_cover``
     - Eight AXI bursts are outstanding, the most the master may issue.
   * - ``pps_at_retire``
     - ``kp_top_cover``
     - A PPS latch in the cycle a record retires (test ``rate_pps_retire``).
   * - ``recovered``, ``recovered_classified``, ``recovered_reject``
     - ``kp_top_cover``
     - A record retires with RECOVERED, with RECOVERED and a class other
       than REJECT, and with RECOVERED and REJECT (tests ``recover_*``).
   * - ``snapshot_at_retire``, ``boundary_swap_at_retire``
     - ``kp_hist_cover``
     - A histogram snapshot, and a PSD boundary swap, in the cycle a record
       reaches the histograms (use case 4).
   * - ``trace_skipped``
     - ``kp_wave_cover``
     - A capture candidate that no engine can take is skipped (use case 5).

Formal proofs
-------------

Five units carry the properties that simulation misses most easily, and
SymbiYosys proves them at small sizes (``make formal``). Each harness in
``dv/formal`` drives the unit with free inputs, constrains them only as the
specification does, and checks the unit against a small reference of its own
written from the specification. A cover task with every proof shows that the
harness reaches the interesting cases, so no proof passes for want of
stimulus. Every proof starts with reset asserted in its first cycle, and the
forest, ROB and rate harnesses also allow reset again at any later cycle.
The histogram and DMA harnesses take reset in the first cycle only.

Yosys takes only immediate assertions, so each harness states its properties
that way. The same properties are written again as concurrent SVA in
``dv/formal/sva``, bound into the unit, and run in the second simulator on
existing tests (``make formal-sva``). A proof that fails, ends undecided or
runs out of time (``FORMAL_WALL``, 900 s a task, 1,800 s for the DMA proof)
fails ``make formal``. It is never read as a pass.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Unit
     - Property
     - Sizes and constraints
   * - ``kp_tree_eval``
     - Each tree of a slot ends exactly once, at the leaf (or reject leaf)
       that the reference traversal of section Evaluation gives for the
       slot's final features. An event alone whose features are all final
       at its start has each result within ``3 + 5k`` cycles, ``k`` the node
       words visited. This is the forest bound of ``7 + 5k`` less the two
       cycles of the final mask and the two of the sum and thresholds.
     - Two slots on one evaluator, each with two trees (the evaluator's low
       and high tree), so the two trees of a forest share the barrel. Each
       tree has depth 3: a root whose children are nodes 1 and 2 or leaves,
       and nodes whose children are leaves, so a path takes at most two
       tests. The node words are free within the load rules and are returned
       by a model of the table macro (``dv/formal/fakeregfile_128x64.v``), so
       no load phase is needed. Features and thresholds are free 4-bit signed
       values and ratio scales free 3-bit values, so the products stay small.
       A feature shows a free value until its final bit rises. Both slots
       start within two cycles of reset, so every result falls inside the
       depth.
   * - ``kp_rob``
     - Two marked events, the second closing after the first, are admitted
       in close order and each is admitted or dropped once. An admitted
       event retires exactly once, after every admitted event that closed
       before it, and its record carries the class its own slot gave. A drop
       shows on the dropped event's channel. A slot is released only after
       it closed and its results are in.
     - 2 entries and 4 slots (2 channels), so the buffer fills and drops
       within the depth. Slots open, close and take their forest, shift and
       late results at free times, and the record stream is free to stall.
   * - ``kp_rate``
     - Live plus dead equals elapsed on a freely chosen channel, in the
       running and in the latched set, and a latched elapsed count equals
       the edges between the two PPS pulses that bound its interval.
     - 4-bit time counts (they wrap, as the 48-bit ones do) and 2-bit event
       counts. Free live flags, records, drops and register traffic, PPS
       pulses at least three edges apart.
   * - ``kp_hist``
     - The chosen bin of the chosen spectrum never counts more than the
       records handed over that map to it (section Spectra, with its
       saturation), and counts exactly those once 40 cycles pass without a
       handover. A helper property, proved with them, says that the count
       in memory plus the chosen bin's records still in the pipeline always
       equals the reference count.
     - Minimal build, 4-bit counts so that saturation is reached, no
       register traffic (bank 0 live, ``SHIFT`` 0). A model of the spectrum
       macro (``dv/formal/fakeram7_2048x39.v``) keeps only the chosen word,
       and any other address reads a free value. The chosen bin starts at a
       free count. Records are at least two cycles apart.
   * - ``kp_dma``
     - The record ring's drop total handed to the rate unit in a cycle equals
       what ``DROP_FULL``, ``DROP_ERROR`` and ``DROP_DISABLED`` take from that
       cycle (section Rates and live time). The head moves only in the cycle
       after an OKAY response to a record-ring burst, and then to the end of
       the oldest burst in flight, so bursts complete in issue order, and a
       SIZE write is the only other thing that moves it. Every burst starts
       where the last one ended, at the head when writing restarts after an
       error, or at 0 after a SIZE write. It lies after the head and ends at
       least one slot short of the tail, so no record is written twice, none
       is skipped and no slot that the host still owns is written (section
       Host rings).
     - Rings of 256 or 512 bytes (8 or 16 slots) at base 0, ``FLUSH_TIMEOUT``
       0 to 3, and register writes only, since a read moves no record. The
       host moves ``TAIL`` only forward over written records. AXI ready
       signals, response IDs and response codes are free, but a response to
       a record-ring burst comes only after its last beat, and a response
       with no burst out (ignored by the unit) may come at any time. The
       trace ring is never written, so it stays disabled and empty.

The forest proof found one rule of the evaluator's ports that the unit
relies on: a feature's value must be in place at least one cycle before the
evaluator sees its final bit. ``kp_tree`` registers the final mask, so the
rule holds there, and the harness models it the same way. With the value and
its bit arriving together, a pass issued in the cycle before reads the old
value and fires on it.

The DMA proofs are unbounded. The drop total closes by k-induction on its
own, because both sides of it are registered from the same cycle. The order
properties do not: an induction step can start from a state that no reset
reaches, such as a queue entry that disagrees with the burst the harness
saw. The harness therefore also asserts helper invariants, which are proved
with the properties. They tie the harness's queue of bursts to the entries of
the ring's own response queue, keep the record ring free of partial items (so
the end of the last record taken is the issue offset) and the trace ring
empty, and keep the head, the bursts in flight, the issue offset and the
write offset in ring order from the tail with one slot free.
Because they name registers of the unit, a change of the ring's RTL can break
a helper without breaking the properties, and the proof then fails until the
helper is updated.

The record balance (once a ring is idle, the records taken equal
``WRITTEN`` plus the three drop counts) was tried the same way and did not
close: its induction also needs the write sequencer's queues and output
beats tied to the staging pointers, and each added helper exposed another
unreachable state. The last attempt, with those tied in as well, was still
undecided after 20 minutes. The balance stays a simulation check
(``kp_dma_ring_count_checker``).

Results
~~~~~~~

The ROB and forest proofs are bounded and hold to the depth given, counted
in cycles from reset. The rate and histogram proofs are unbounded. The times
are those of one ``make formal -j4`` on the shared machine, which took 4.6
minutes in all. Under heavier load the same tasks took up to twice as long.
The DMA rows were timed alone (``make formal-kp_dma``) with the machine's
8 cores loaded about three times over, so they are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 14 22 12 16 12 24

   * - Proof
     - Engine
     - Depth
     - Result
     - Time
     - Cover task
   * - ``kp_tree``
     - smtbmc with Bitwuzla
     - 16
     - pass
     - 146 s
     - 6 of 6 reached, 129 s
   * - ``kp_rob``
     - ABC ``bmc3``
     - 20
     - pass
     - 55 s
     - 3 of 3 reached, 33 s
   * - ``kp_rate``
     - ABC ``pdr``
     - unbounded
     - pass
     - 98 s
     - 1 of 1 reached, 5 s
   * - ``kp_hist``
     - smtbmc with Bitwuzla, k-induction
     - unbounded (k = 8)
     - pass
     - 38 s
     - 2 of 2 reached, 60 s
   * - ``kp_dma``, drop total
     - smtbmc with Bitwuzla, k-induction
     - unbounded (k = 4)
     - pass
     - 27 to 44 s
     - 5 of 5 reached, 370 to 568 s (depth 23, AXI always ready)
   * - ``kp_dma``, head and bursts
     - smtbmc with Bitwuzla, k-induction
     - unbounded (k = 4)
     - pass
     - 466 to 1,192 s
     - the same cover task

The DMA cover task runs with the bus always ready to keep its search short.
It reaches a response that moves the head while a later burst is in flight,
a response while the ring is stopped, a restart, a full drop and a disabled
drop after records were written. A wrap of the ring needs about 30 cycles
from reset and is not covered, though the induction holds for it. Plain
bounded checks of the DMA properties slowed down fast (ABC ``bmc3`` reached
depth 20 in about a minute and depth 23 in nearly seven), which is why they
are proved by induction. ABC ``pdr`` had not closed them after fifteen minutes.

The unbounded attempts on the ROB did not close: ABC ``pdr`` was still
working after ten minutes, and k-induction to depth 12 failed its induction
step from a state that reset cannot reach. The bounded proof covers every admission,
drop and retire pattern of two entries and four slots that fits in its
depth, including a full buffer that drops an event. The forest proof is
bounded by its size: a tree of depth 3 ends at most ``3 + 5 * 2`` cycles
after its start, and both slots start within two cycles of reset.

Twins in the simulator
~~~~~~~~~~~~~~~~~~~~~~

The concurrent twins check the same properties on every event of a test
rather than on chosen ones, against the test's own stimulus.
The DMA drop total and the record balance are checked in simulation by
``kp_dma_ring_count_checker`` in ``dv/checkers``, which is bound into both
rings in every test that builds the DMA master. Every cycle, the drop total
handed to the rate unit must equal what the three drop counters take one
edge later. In the cycle after a ring is idle, ``WRITTEN`` plus the three
drop counts must equal the items taken at its port up to the cycle before,
because the counters lag their decisions by two edges.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Twin
     - What it checks
     - Tests (``make formal-sva``)
   * - ``kp_tree_eval_sva``
     - Every tree result matches the reference traversal of the table as
       written and of the slot's features, comes once per start, and an
       event alone with its features final ends within ``3 + 5k``.
     - ``tree_random``, ``tree_latency``
   * - ``kp_rob_order_sva``
     - Admission takes the oldest close, once. Records leave in admission
       order, each exactly once, and none that was dropped (timestamp and
       channel of every record against a queue kept from the ports).
     - ``rob_random``, ``rob_burst``
   * - ``kp_rate_interval_sva``
     - The latched elapsed count against the PPS pulses. Live plus dead
       equals elapsed is checked by ``a_running_sum`` and ``a_latched_sum`` of
       the rate unit's own checker, which every test binds in.
     - ``rate_pps_phase``, ``rate_narrow``
   * - ``kp_hist_count_sva``
     - The bin of the first counted record after reset, followed until a
       clear: memory plus records in flight equals the reference count,
       never more, and exact after 40 quiet cycles. It follows the live bank
       and ``SHIFT`` as the unit holds them.
     - ``hist_rate``, ``hist_saturate``
   * - ``kp_dma_order_sva``
     - The record ring's head moves only on an OKAY response, to the end of
       the oldest burst in flight. Each burst starts where the last one
       ended (or at 0 after a BASE or SIZE write, at the head after a
       restart), lies inside the ring after the head and stops one slot
       short of the tail. At most eight bursts are in flight.
     - ``dma_error``, ``dma_disable``

Mutant equivalence
~~~~~~~~~~~~~~~~~~

``make mutant-proofs`` proves the surviving rows M027, M032, M036, M045, M049,
M053 and M061 of the mutant table equivalent to the design. It applies each fault to a copy of
``rtl/`` under ``build/mutant_proofs``, as ``make mutants`` does, and proves
the unit from ``rtl/`` against the unit from the copy in one of two ways.

M027 and M036 go through Yosys's equivalence passes (``equiv_make``,
``equiv_simple`` and ``equiv_induct`` over four cycles, then
``equiv_status``), with the macros as black boxes in both. Every signal of
the same name is matched except the register that the row changes and the
wires that only carry its value onward. The proof then shows that the unit's
outputs and every other register agree from any state in which the matched
registers agree. A reset puts both copies in such a state and differs only in
the changed register, so these rows need no separate reset constraint.

M032 changes the reset value of the write sequencer's half flag in
``kp_dma``. The flag and its delayed copy are harmless only in states that a
reset reaches, which the equivalence passes cannot be told, so the row is
proved on a miter (``dv/formal/kp_dma_miter.sv``). The mutated module is
renamed ``kp_dma_gate`` and shares the unchanged submodules with the design.
Both copies take the same free inputs and power up in the same state, every
register and memory word alike, and reset is asserted in the first cycle.
From the second cycle on every output of the two copies must agree. The
script lists the unit's registers and memory words from the flattened design
and asserts each equal in both copies, so that the induction has a strong
enough hypothesis. The two changed registers are asserted equal only where
they are read: the flag while a burst is active (``seq_active_reg``), its copy
while a read is in flight (``read_pending_reg``). SymbiYosys proves this by
k-induction at depth 3 with smtbmc and Bitwuzla, so the result holds for every
cycle after reset. Its cover task shows that the flag does differ between the
copies after reset, so the fault is live and the proof is not vacuous. A
fault in the same register that does change behaviour (the flag set to 1 when
a burst starts) fails the induction in about a minute.

M045 changes the reset value of ``sum_first_reg`` in ``kp_recover``, the flag
that starts the level window's sum from zero. It is read only while the window
sums (``sum_on_reg``), which reset clears, and from the first cycle after reset
both copies load it from the same logic. The row goes through the same script
on its own miter (``dv/formal/kp_recover_miter.sv``, with the engine's default
lags), with the flag asserted equal only while ``sum_on_reg`` is set. The
flag does differ after reset in the cover task. Setting the flag to 1 in
every cycle after reset instead fails the induction within seconds.

M053 drops bit 55 of the scaled ``Q`` from the residual's clamp test in
``kp_fit`` (``|scaled_reg[SCALED_W-2:ENERGY_W]``). The bit is set only when
``c1`` and ``c2`` are both -2^25 with ``s = 17``, that is when both sums have
wrapped past 2^42, which takes a sample of -2^20 in every one of 128 window
entries with both weights -2^15. The unit's contract rules that out: the
interface bounds the stream by ``|y| < 2^20`` (section Gates and features, with
the same bound for a recovered event's stream), and ``kp_fit_checker`` asserts
it on every sample the products take, so no test may drive -2^20 and the unit
bench does not. The row is therefore proved under that contract, on its own
miter (``dv/formal/kp_fit_miter.sv``). It assumes the three input rules of the
specification that the bound checker asserts in simulation: ``-2^20 < y <
2^20`` on every sample, a legal window at a start with ``FIT`` set
(``FIT_START`` -64 to 1023, ``FIT_LEN`` 1 to 128, ``FIT_END`` at most 1023),
and a start only when the engine is idle (the next event starts after
``Eclose``, 24 samples past the window). The constraints are assumed, not
proved upstream: ``kp_fe`` cannot form -2^20 because its sample is a signed
14-bit value times 64 and its baseline a signed 20-bit value, the recovery's
substitute is a level times a fraction below one, and the register interface
refuses an illegal window, but only the checker's assertions in the channel and
top-level runs hold the design to them. Helper invariants on the design copy
carry the bound from the stream to the residual: the stream delay never holds
-2^20, a window reads entries 0 to ``FIT_LEN - 1`` in order with ghost indices
along the pipeline, each product is within ``2^35 - 2^15`` and each sum within
that many times its sample count (at most 128), the residual runs alone and one
step at a time, with ``s = 17`` both magnitudes are below 2^25, ``Q`` stays at
most ``(2^25 - 1)(2^16 - 1)``, ``(2^25 - 1)^2``, their sum and twice the square
after its four passes, and so bit 55 of the scaled ``Q`` is clear at the
subtract step. The clamp bit is asserted equal in both copies only where it is
read, when the feature is written at step 11, because it is loaded from the
power-up state in the reset cycle. The weight memories are a proof model
(``dv/formal/fakeram7_256x32.v``) that returns a free word on every read, the
same in both copies, which covers any weights and host data. The registers
outside the clamp bit's fan-out (all but the clamp bit and ``feat_reg``) are
tied equal rather than proved: their logic is the same text in both copies and
reads nothing of the fan-out, and with every register proved the induction did
not finish in 15 minutes (two copies of one carry-save lane alone, asked to
agree on equal operands, did not finish in 5). k-induction at depth 5 proves
the row in about 35 seconds, and the cover task shows the clamp bit differing
after reset and the residual reached with a shift of 10 or more. Without the
bound on ``y`` the base case fails at once, and dropping bit 48 instead (a
fault that does change the clamp) fails the induction in about 20 seconds.

.. list-table::
   :header-rows: 1
   :widths: 10 14 46 30

   * - Row
     - Unit
     - Left unmatched
     - Result
   * - M027
     - ``kp_fe``
     - ``span_end_reg``, and ``span_diff`` computed from it
     - equivalent, 5,027 signals matched and proved, about 1 minute
   * - M032
     - ``kp_dma``
     - ``seq_high_reg`` and ``read_high_reg``, each matched only where it is
       read
     - equivalent, 158 registers and 52 memory words matched, k-induction
       from reset, 5 to 11 minutes
   * - M036
     - ``kp_hist``
     - ``do_clear_reg``
     - equivalent, 60,238 signals matched and proved, about 20 minutes
       (full build)
   * - M045
     - ``kp_recover``
     - ``sum_first_reg``, matched only while ``sum_on_reg`` is set
     - equivalent, 41 registers matched, k-induction from reset, about
       1 minute
   * - M053
     - ``kp_fit``
     - ``residual_low_reg``, matched only at step 11, and ``feat_reg``;
       under the input contract
     - equivalent, 2 registers of the fan-out proved and 60 tied,
       k-induction from reset, about 1.5 minutes with the cover task
   * - M061
     - ``kp_led``
     - ``dead_open_reg``, matched except while the age of the last fire
       rests at 8,192
     - equivalent, k-induction from reset with the unit's memories taken as
       registers, about 1 minute

M061 changes the reset value of the opening edge of the LED dead level in
``kp_led``. The edge is only compared with the age of the last fire, which
rests at 8,192 from reset to the first fire, above every 12-bit edge, and each
fire loads the edge in both copies. The row is proved on its own miter
(``dv/formal/kp_led_miter.sv``) with the edge asserted equal except while the
age rests there. The unit keeps its tracking state in ten 16-word memories,
and with them as arrays the induction step did not finish in 1,200 s, so this
row's solver takes every memory word as a register.

``eqy`` was tried first. Its partition step had not finished on ``kp_hist``
after eight minutes, so Yosys's equivalence passes are run directly from a
short script (``dv/mutants/prove.py``).
