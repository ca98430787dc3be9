kieserite-PSD design description
================================

kieserite-PSD sits between sixteen 500 MS/s converters and a host. Each
converter watches one cell of liquid or plastic scintillator in a fast-neutron
multiplicity counter. For every pulse we find the trigger time to 1/64 of a
sample, integrate the pulse over several gates, decide neutron, gamma,
ambiguous or reject with a decision forest, and write a 32-byte record into a
ring in host memory. Field input is rough (pile-up, saturated muons, drifting
baselines, flaky lanes), and the rule we design to is that bad input becomes a
flagged and counted event, never a neutron.

This note explains how the block is put together. The exact behaviour at the
ports and registers is in the interface specification, which is the document a
testbench is written from.

Clocking and reset
------------------

Everything runs on one clock, the converters' 500 MHz sample clock, and APB and
AXI are synchronous to it. The clock period is 2,000 ps. At the ASAP7 slow
corner a 32-bit add takes about 1,100 ps, so we allow one add, or one wide mux
and a compare, per pipeline stage. Products (32 by 16 bits) take three stages
in the shared product unit ``kp_mul32x16``.

The one reset, ``rst_n``, is synchronous and already synchronized by the SoC.
It clears every control register, counter, queue and pointer but no memory.
The only asynchronous input is ``pps``, which goes through the synchronizer
wrapper ``kp_sync``.

Units
-----

.. code-block:: text

                per channel x16 (kp_channel)                     shared
    samples -> kp_fe -> kp_trig ---------> kp_gate --features--> kp_tree --class--+
                 ^  baseline   | trigger     | delay line,        4 evaluators   |
                 |  freeze     v             | integrators, peak,                v
                 +--------- kp_pu <----------+ rise, ToT, 2 slots   kp_rob (64 entries)
                                                                       | retire
                     kp_coinc <- triggers                              +--> kp_hist
                     kp_wave  <- raw samples                           +--> kp_rate
                        |                                              +--> kp_dma records
                        +----------------------------------------------------> kp_dma traces -> AXI
    APB -> kp_csr: registers, shadows and commits, bank swaps, time base, PPS, IRQ

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Job
   * - ``kp_fe``
     - Lane register, gap handling, baseline restorer, baseline subtraction,
       and the stuck-bit, over-range and drift detectors.
   * - ``kp_trig``
     - Leading-edge arm, constant-fraction trigger, six-step fine time,
       holdoff, event end, live and dead per cycle.
   * - ``kp_gate``
     - Delay line, five integrators, peak, rise time, time over threshold,
       two event slots with final bits.
   * - ``kp_pu``
     - Pile-up inspector: edge detector, pre-gate, in-gate and post-gate
       windows, baseline shift after the last gate.
   * - ``kp_recover``
     - Pile-up recovery: the level before the cut and the tail recursion
       that stands in for the samples after it.
   * - ``kp_channel``
     - One channel: active configuration, ``kp_fe``, ``kp_trig``,
       ``kp_gate``, ``kp_pu``, ``kp_recover``.
   * - ``kp_tree``
     - Decision forest with two table banks and four barrel evaluators.
   * - ``kp_rob``
     - Reorder buffer of 64 events in gate-close order, record assembly and
       retire.
   * - ``kp_dma``
     - AXI4 write master for the record ring and the trace ring.
   * - ``kp_csr``
     - APB4 register file, configuration shadows and commits, time base,
       interrupts.
   * - ``kp_wave``
     - Waveform capture: lane history, prescales, two capture engines
       (``kp_wave_engine``) and the trace stream.
   * - ``kp_hist``
     - Spectra and PSD map in two banks of one-port memories
       (``kp_hist_rmw``), the ratio search (``kp_hist_search``), snapshot
       and clear.
   * - ``kp_coinc``
     - Multiplicity and paddle veto of every trigger, from the trigger bus.
   * - ``kp_rate``
     - Live and dead time, class, reason and drop counts latched at PPS
       (``kp_rate_counter``), and the neutron rate alarm.

The life of an event
--------------------

We follow one pulse through the block.

Conditioning
  ``kp_fe`` registers the lane. An invalid sample is replaced by the
  baseline, so the rest of the channel sees a zero, and the gap is remembered.
  The baseline is the average of ``2^k`` quiet samples held with six fractional
  bits. A sample only counts as quiet once the 16 samples after it have also
  been quiet, so the leading edge of a pulse, which rises a few samples before
  the arm, never gets into the average. The restorer stops from the arm to the
  end of the event, in gaps, and while any sample is above the arm threshold,
  even when the channel cannot arm because both its slots are busy. That last
  freeze gives up after ``FREEZE_TIMEOUT`` samples, so a real step of the
  baseline is followed. It starts at the arm threshold, so a pulse that peaks
  just under it would get into the average. With ``FREEZE_HALF`` set the
  freeze starts at half the threshold, the re-arm level, which 3 LSB noise
  still does not reach at the usual thresholds (``make
  test-fe_freeze_half``: 0.36 LSB of baseline error under 30 to 45 LSB
  pulses against ``ARM_THR`` 50, 6.1 LSB with the bit clear). With
  ``TAIL_GUARD`` set, the restorer also stays stopped after the event until
  ``TAIL_GUARD`` samples past the re-arm (the tail hold), within
  ``FREEZE_TIMEOUT`` of the event's end.

Trigger
  The conditioned signal ``y`` is compared with the arm threshold. When the
  channel is live and ``y`` crosses the threshold upwards, the channel arms,
  and from that cycle it is dead. The CFD signal ``64*y[n-D] - F*y[n]``
  crosses zero from below a few samples later. We take the sample before the
  crossing as the trigger sample and find where on the line between the two
  samples the crossing lies by six bisection steps, which gives the fine time
  to 1/64 sample without a divide. The timestamp is the time counter of the
  trigger sample. We get it exactly by reading a copy of the counter that
  lags by the trigger pipeline's depth, which also stays right across a
  ``TIME_LOAD``.

  After an event the channel only arms again once ``y`` has been below half
  the threshold. Without that, the noisy tail of a pulse that piled up late in
  the event crosses the threshold upwards, arms the channel and times out.
  With ``STEP_ARM`` set the channel also arms where a raw sample rises by the
  threshold over the one before, without waiting for the re-arm, and the wait
  counts as live (section Baseline and live time at high rate).

Event end
  An event holds the channel until the later of the holdoff and the point
  where a new gate could no longer overlap the current one. A gate may open 64
  samples before its trigger, so with the last gate ending at ``E`` after the
  trigger, the channel stays dead until ``E + 65``. This keeps the single set
  of integrators for one event at a time. All of these cycles count as dead.

Features
  ``kp_gate`` delays ``y`` by the trigger latency plus 64 samples, so at the
  trigger the integrators can start up to 64 samples in the past. Five exact
  32-bit sums run over the total, short and three tail gates. Peak and the
  10-90% rise time come from the last 32 samples of the peak window, and time
  over threshold counts samples in the total gate. Each feature is written into
  the slot with a final bit in the cycle it becomes exact. The slot closes a
  fixed number of cycles after the event's last sample, five cycles after that
  sample is integrated, by which time every feature is final. Integrals, peak
  and time over threshold are final one cycle after their last sample, and the
  rise time five cycles after the end of the peak window. The gate settings are
  latched at the trigger, because a commit can land while the last samples of an
  event are still in the delay line. Each gate has its own enable bit, and the
  registers refuse offsets outside -64..1023 and an enabled gate that ends
  before it starts. When every gate is off an event can end before its trigger
  reaches the integrators, so the trigger also holds back a commit until it
  has arrived.

Forest
  The forest starts on an event at its trigger. Its contexts walk the trees
  and fire a node as soon as the features it reads are final, so nodes on
  short-gate or peak features are decided while the long gate is still open.
  A context whose node needs a feature that is not final parks with the bits
  it needs and is woken by the level of those bits, never by an edge (an edge
  can be missed in the cycle the context parks). Leaf scores are summed and
  compared with the bank's NEUTRON and GAMMA thresholds.

Close and admission
  The close is the cycle the slot's final mask becomes complete. That cycle's
  mask of closing slots enters a small FIFO, and ``kp_rob`` admits one event a
  cycle from it, lowest channel first, copying the final payload into its
  64-entry memory. So records leave in the order in which gates closed.

Completion and retire
  A slot completes when its admission is done and the forest and the late
  units have reported. Only then is it released back to its channel. The head
  entry of the reorder buffer retires when complete, as one record on the
  retire stream, at most one record every two cycles.

Record ring
  ``kp_dma`` collects records into bursts that end at 256-byte boundaries and
  writes them with up to eight bursts in flight. The ring's head moves only
  when a burst's response is OKAY. A full ring drops the record and counts it,
  so the host can never stall the reorder buffer through the ring. AXI
  back-pressure, on the other hand, does stall retire, and the reorder buffer
  and the 16-record staging buffer together absorb the use case's ready-low
  runs.

Baseline and live time at high rate
-----------------------------------

Use case 3 asks for live time within 0.1% of the harness's own at 2 Mcps per
channel. The harness applies the arm and re-arm rules to the driven samples
minus the lane's true offset, so any difference comes from the restored
baseline ``B``. The arm sits on a leading edge that rises hundreds of LSB per
sample and hardly moves with ``B``. The re-arm is the sensitive part: after a
pile-up late in an event the channel waits for the slow tail to fall below
half the threshold, and a tail that falls half an LSB per sample moves the
re-arm by two cycles for each LSB of baseline error. A moved re-arm now and
then decides whether the next pulse arms, which costs up to a whole event of
dead time. At 2 Mcps 0.1% of live time is about 0.2 cycles per event.

Before the tail hold, ``make test-top_live_time_min`` was 1.9% off over two
intervals of 50,000 cycles and ``make live-time-long`` 0.67% over four of
1,000,000. We traced the error to three causes, in order of size:

* Pile-up chains. The freeze run counts from the first sample over threshold,
  inside the event too, so a chain of pulses that keeps the signal up for
  more than ``FREEZE_TIMEOUT`` samples let its own tail into the average. The
  baseline then jumped by tens of LSB for a whole window.
* Tails after the re-arm. The level freeze ends ``HOLDOFF`` samples after
  the last sample over the threshold, while the slow tail is still a few LSB
  high, so ``B`` stood a few LSB above the offset on average.
* Code edges. The samples are whole LSB, so a decision changes only when the
  baseline error carries the threshold across a code edge. The harness's
  offsets are whole LSB, which puts every threshold exactly on an edge: a
  baseline even 1/64 LSB above the offset moves the decision by a whole
  LSB, and a baseline centred on the offset is on the wrong side half of the
  time.

The startup does not count. The reset value ``B = 0`` is replaced by the first
average long before the first interval starts. The tail hold removes the first
two causes. With ``BL_LOG2 = 8``, ``TAIL_GUARD = 128`` (about three slow time
constants after the re-arm) and ``FREEZE_TIMEOUT = 1024`` the baseline no
longer carries the tails, and what remains is the noise of the average (0.19
LSB rms over 256 samples with 3 LSB noise) meeting the code edges. No restorer
of up to 2^10 samples removes that part. An offset whose fraction lies away
from the edges leaves a margin of a few tenths of an LSB, while a whole-LSB
offset, as in the harness, leaves none. A real step of the baseline that keeps
the channel from re-arming is still followed after ``FREEZE_TIMEOUT`` samples.
The figures are in the results document, section Use case 3.

We tried comparing ``y`` rounded to whole LSB, which centres a whole-LSB
offset between two edges and met 0.1% on the harness's offsets. It only
moves the edge, so lanes near half an LSB failed instead, and it tipped a
pulse that peaks at the threshold into the average of a fault test. We took
it out.

The step arm removes the baseline from the decision instead. With
``STEP_ARM`` set the channel also arms at ``n`` when ``x[n] - x[n-1] >=
ARM_THR`` on two valid raw samples, re-armed or not, and the indices spent
waiting for the re-arm count as live. The re-arm then only gates the level
rule. A steep pulse in the wait arms by its step, so whether the channel had
re-armed a cycle earlier or later no longer decides whether the pulse is
counted, and live time rests on the arm and trigger indices alone. Both sit on
edges that rise hundreds of LSB a sample, and the step is taken on raw codes,
which the harness sees exactly as the design does. A copy of the model with
the rule, run against the harness's rule on the settings of the live-time
tests, left one-cycle differences where the old rule missed by whole events.
We also tried a two-sample step (``x[n] - x[n-2]`` as well), which changed
nothing, so we kept one subtractor. The measured figures are in the results
document, section Use case 3.

One more decision still read ``B``. The CFD sum ``64*y[n-D] - F*y[n]``
carries ``(64 - F)`` times the baseline error, and after a step arm on a
pile-up tail it can sit right at zero: the pulse then triggers in the design
and times out in the harness, or the other way round, which moves a whole
event. At whole-LSB offsets the harness's sum can be exactly zero there, so
this showed up in the live-time runs with the step arm. A step arm therefore
searches on ``s' = s - (64 - F)*y[a-1]``, the CFD of the signal measured from
the sample before the arm, in which ``B`` cancels. It also gives a pulse on a
high tail a proper trigger, where ``s`` keeps ``(64 - F)`` times the tail and
can stay positive until the arm times out. With ``s'`` the copy of the model
lost its whole-event misses and nearly all of its arm timeouts. A level arm
alone keeps ``s``, so nothing changes with ``STEP_ARM`` clear.

What is left is a one-cycle effect. Where the first sample of a pulse stands
just at the level threshold, the level rule can arm one index before the step
rule, and which of the two it is still depends on ``B``.

Noise does not step-arm. With 3 LSB rms noise the difference of two samples is
4.2 LSB rms, so a 40 LSB threshold stands nearly ten sigma clear. Slow pulses
that never rise by the threshold in one sample still need the re-arm. A pulse
that step-arms on the tail of an earlier one is ordinary pile-up. A harness
pulse of up to 3,000 LSB leaves a tail above half the threshold for at most
about 145 samples, so the edge of the pulse that left it falls inside the
255-sample pre-gate window of the use-case settings, and the new event carries
PU_PRE. A muon arms on its leading edge by either rule, and its flat top and
fall give no upward step.

The step arm needed one change to the tail hold. Random unit configurations
found it: at 2 Mcps with the baseline still far from the lane, as after reset,
every pulse step-armed before the re-arm, each new event end restarted the
hold's ``FREEZE_TIMEOUT`` bound, and the restorer never took another sample.
The bound now counts from the end of the latest event whose arm found the
channel re-armed, so chained step arms cannot extend it
(``make test-trig_step_arm`` starts from ``B = 0`` with a lane at 100 LSB and
ends within 2 LSB of it). With ``STEP_ARM`` clear every arm finds the channel
re-armed, and nothing changes.

In ``kp_trig`` the raw difference is taken in the cycle the sample leaves the
front end, and the compare against ``ARM_THR`` sits beside the level compare
in the arm stage, so the arm stage gains a 15-bit compare and an OR. The
threshold comes from the active set without the take bypass that the level
compare has, because the three indices from a take on cannot arm anyway.

For ``s'`` we form ``K = (64 - F)*y[m-1]`` for every index ``m`` one cycle
ahead of its arm stage, from ``64*y[m-1]`` and the fraction sums that the CFD
already keeps for ``y[m-1]``, and a second stage-2 adder forms ``s - K``
beside ``s``. The arm index itself goes through stage 2 in the same cycle as
its arm decision, so that adder takes the ``K`` formed for an arm there
unless a step search is still going on, and the ``K`` held at the arm after
that. ``s'[a-1]`` is one subtraction of ``s[a-1]``, which stands in the CFD
register in the arm cycle. The search then reads ``s'`` or ``s`` through a
two-way mux, and the fine-time bisection follows the same pair. We widened the
CFD to 29 bits, because ``s'`` holds differences of two ``y`` values.

Lane faults
-----------

The front end also watches the raw lane. A stuck converter bit is found over
windows of valid samples: a bit that never changes while the signal's range is
wider than twice its weight, or while a higher-order bit changes, is stuck. The
second test catches a stuck high bit under small pulses, where the range alone
is too small. Both tests assume the samples fill the range densely, so a full
window waits for a sample under the arm threshold before it ends and never
cuts a pulse. A stuck bit sets a sticky status bit, and every later event on
the lane is rejected. Since a window may end long after the fault, every event
is also judged by the same rule over the raw samples of its own span, which
ride with ``y`` in the gate's delay line.

The span verdict has two more rules for a bit that folds part of the signal
instead of clipping it. A pulse that crosses a stuck bit's edge but not the
next one stays inside one aligned block of ``2^i``, so the range and
higher-bit tests never fire, yet its top comes out moved by ``2^i``. Take bit
9 stuck at 0 on a lane at 177 LSB: a pulse that truly reads 181, 648, 692,
608, 507 arrives as 181, 136, 180, 96, 507, and looks like a 330 LSB pulse
that starts on its own decay, which the forest happily calls a neutron. Within
one block a scintillator pulse never falls by half the block between two
samples, and it rises that far only from the baseline. So the gate also keeps
the largest fall between consecutive valid span samples and the largest rise
that starts more than half the pile-up threshold below the baseline, and a bit
that kept one value while either step exceeds half its weight is stuck. The
jump from 96 to 507 above is such a rise. A lane whose level sits right at a
bit's edge gives the other case: the noise turns into steps of nearly ``2^i``
both ways, the restorer settles on one side, and the falls give it away.
The steps cost one subtractor, two running extremes and no extra latency,
since they join the three-cycle verdict in its second stage. Both are off when
``PU_THR`` is 0, and both assume pulses that fall by less than half their
height from one sample to the next, which holds for the use-case shapes.

Long over-range runs set a sticky fault too. Drift is judged
at the trigger from the baseline's distance to a reference and from its recent
slope scaled to the event's length, so a slow ramp under a frozen restorer
cannot turn a gamma into a neutron.

Intermittent stuck bits
~~~~~~~~~~~~~~~~~~~~~~~

Every rule above needs the bit to keep one value over the whole span. A bit
that sticks or comes free inside a span changes value there, so none of them
fires. ``make test-top_fault_stuck_loose`` sticks each bit of the sweep for
500 to 3,000 samples and frees it for as long, wherever the pulses are.
Before the hold window, 12 of its 361 harmed events had no close-time reason
at all. Ten were on bit 2, 4 of them NEUTRON, and SHIFT rejected the other
two (bit 7 stuck at 0 and bit 12 stuck at 1). With ``NOISE_BITS`` at 3 in the
use-case settings every bit-2 event is STUCK, and all 361 are REJECT.

Bit 2 sits inside the 3 LSB noise, so while it is stuck the samples only take
codes with bit 2 at the stuck value. That is what the hold window looks for.
A working lane keeps a bit that its noise moves at random over 32 samples
about once in ``2^31``, and the change of a higher bit in the same window
rules out a quiet lane that simply sits inside one block of codes. Because the
window may end up to 31 samples after the span, it also catches a bit that
sticks in the last few samples of a span, and because it may begin before the
span, one that comes free in the first few. The rule is only sound while the
judged bits lie inside the noise, so ``NOISE_BITS`` has to be set from the
lane's measured noise. At 1.5 LSB, bit 2 is already out: a lane that sits in
the middle of a block of four codes stays in it for 32 samples now and then,
and a pulse whose first sample keeps bit 2 completes the window.

The hold tracker runs on the undelayed lane in the gate. For each judged bit
it keeps a count of consecutive pairs of clean samples that kept the bit, the
pairs since the last change of a higher bit, and the samples since the last
full window. A sample is marked when a full window ends within 31 samples
after it, which is known 35 cycles after the sample arrives. The marks then
wait in a 39-stage shift line (three bits wide) until the delay line hands out
their sample, and the span ORs the marks of its samples into the verdict. So
the look ahead costs no latency, and most of the new flops are that shift
line. ``make test-trig_stuck_loose`` runs the same kind of fault through one
channel:

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 32

   * - Lane
     - Harmed
     - STUCK
     - STUCK without the window
   * - bit 2 stuck at 0, level 100 LSB
     - 57
     - 57
     - 42
   * - bit 2 stuck at 1, level 107 LSB
     - 55
     - 55
     - 49
   * - bit 2 stuck at 0, level 121 LSB
     - 59
     - 59
     - 40
   * - bit 5 stuck at 0, level 114 LSB
     - 52
     - 52
     - 52
   * - bit 7 stuck at 0, level 128 LSB
     - 106
     - 102
     - 102
   * - bit 12 stuck at 1, level 177 LSB
     - 27
     - 27
     - 27

Bits 5 to 12 are caught by the rules for a bit that sticks or comes free
inside the span (below). On clean lanes the same test sees no event flagged
by the window at 3 LSB and 2 LSB with ``NOISE_BITS`` at 3, nor at 1.5 LSB
with ``NOISE_BITS`` at 2, where 3 would have flagged 2. Its pulses are not
the use-case shapes, though. They have a single decay of 20 to 120 samples
and come at 1 Mcps with a ``HOLDOFF`` of 64, so the restorer takes in the
tails of earlier pulses, and the offset start of the span rules flags 1,382
of the 9,107 clean events of seeds 1 to 5 (15.2%). The shelf flags 45 of them,
small pulses that hold still after their rise, and the other rules 71 (51
of them the rule of a bit stuck to the end). The specification names both
conditions as limits of the span rules.
``make test-trig_stuck_hold_edges`` moves the point where bit 2 sticks or
comes free across the first and last samples of the span and the last index
a window may end on, on lanes just below and above an edge of the bit.

Bits 5 to 12 lie far above the noise, and a stuck part of them often shows
only as a step. A bit 12 stuck at 1 on a lane whose level has it clear lifts
the lane by 4,096 LSB in one sample, and that step triggers an event of its
own. A bit 5 or 7 stuck at 1 on a lane whose noise now and then reaches codes
with the bit clear turns each such sample into a spike of ``2^i``. A bit stuck
over a falling tail folds it into a sawtooth: wherever the true signal crosses
into a block of the other value, the lane jumps back by about ``2^i``.
Sixteen rules of the span look for what such a bit leaves behind, all off with
``PU_THR`` at 0 and all reading only valid samples without over-range:

* Stuck to the end. A clean pulse's slow tail falls through every block of
  ``2^i`` codes on its way back to the baseline. So a bit that keeps one value
  from its last change to the end of the span, while those samples spread
  over more than two of its blocks, is stuck. This catches a bit that sticks
  inside the span and stays stuck.
* Sawtooth. A fall and a rise, each between 1/2 and 3/2 of ``2^i``, with the
  bit at one value between them. Each step is the bit's weight plus or minus
  the tail's own fall in one sample, and where the true signal leaves a block
  the noise has usually helped it across, so the rise comes out short. A bit
  stuck at 0 gives the fall first and a bit stuck at 1 the rise first, and a
  bit that sticks while the sample already has its value shows only the later
  step of its pair, so both orders count. A clean tail only rises by noise, 16
  LSB (the smallest such rise, for bit 5) is over five times the noise, and
  the rise must meet a fall of the same size with the bit held, which a clean
  tail gives only on its steep part. A rise that comes first must turn the
  signal back up from above half the threshold, which keeps the pulse's own
  leading edge out.
* Sudden fall. A fall of more than ``PU_THR`` that is also more than half the
  height above the baseline. A scintillator pulse falls by about 30% of its
  height per sample at most, and the release of a high bit stuck at 1 drops
  the lane by the whole lift.
* Spike. One sample more than 5/8 of ``PU_THR`` above or below both
  neighbours, which lie within half of ``PU_THR`` of the baseline. A pulse
  never comes back to its old level one sample after a step.
* Flat top. Eight samples in a row more than sixteen times ``PU_THR`` above
  the baseline, the first seven within a quarter of ``PU_THR`` of the last. A
  high bit stuck at 1 on a quiet lane lifts it onto a flat shelf, which arms
  an event of its own, while even the slow decay of a pulse loses 16% of its
  height in seven samples.
* Offset start. The samples of the span before the pulse (up to ``t - 5``)
  are flat and their mean stands more than a quarter of ``PU_THR`` off the
  frozen baseline. A bit that comes free on the pulse's leading edge leaves
  them one weight away from the baseline that the restorer took before it
  stuck, and its release hides in the pulse.
* Shelf. A step from below half of ``PU_THR`` onto eight flat samples more
  than ``PU_THR`` above the baseline. A pulse falls fast right after its
  rise, and the shelf of a bit stuck at 1 on a quiet lane does not, even where
  its release hides under a later pulse and its level is below the flat top.
* Fall between flats. A fall of more than 5/8 of ``PU_THR`` from a flat
  group of eight samples onto a flat group of four. A bit that sticks or
  comes free on the quiet tail moves the level by its weight and nothing
  else, and a clean tail never falls that fast where it is flat. The group
  before the fall is eight samples long because the rounded top of a pulse
  of about 120 LSB can hold within 20 LSB for four samples and then fall
  by 27.
* Spike between flats. One to eight samples that stand more than 3/8 of
  ``PU_THR`` above or below every sample of the flat groups of four on both
  sides. A bit stuck at the edge of its block lifts or sinks single noise
  samples by nearly its weight, and one that sticks for a few samples on a
  tail lifts or sinks a short stretch. A pulse that peaks 15 LSB above a flat
  stretch falls by more than 20 LSB over its next four samples, and a small
  pulse of three or more samples leaves the four after it higher than the
  four before, which a lift of three or more must not.
* Concave fall. From the third to the eighteenth sample after the span's
  largest one, a second difference below ``-PU_THR``. After its first few
  samples a pulse's fall only slows down, and a sample that a stuck bit
  lifts or sinks by its weight in the first fall breaks that.
* Kink in the fall. Over the same samples, a fourth difference beyond four
  times ``PU_THR`` and an eighth of the height two samples before. A clean
  fall keeps it within a few tens of LSB and under 7% of its height, and one
  sample that a stuck bit lifts or sinks among unchanged neighbours moves it
  by six times the bit's weight.
* Below the baseline. A sample more than 5/8 of ``PU_THR`` below the
  baseline, which a scintillator pulse never gives.
* Fall to the baseline. A fall of more than 5/8 of ``PU_THR`` onto less than
  half of ``PU_THR`` above the baseline. A pulse loses at most about 30% of
  its height in a sample, so it never falls that far that low, while a
  lifted stretch that ends on the quiet lane does.
* Rise between flats. A rise of more than 5/8 of ``PU_THR`` from a flat
  eight onto a flat sixteen. A pulse large enough to rise that far falls by
  more than half the threshold within sixteen samples.
* Odd fall. A step that falls more than 5/8 of ``PU_THR`` below the mean of
  the eight steps around it, where those lie within half the threshold of
  each other. On a sloping tail, the step into a sunk stretch or out of a
  lifted one stands one weight off the tail's own slope.
* Offset before the pulse. The samples at ``t - 7`` to ``t - 5`` are flat and
  their mean stands more than 3/8 of ``PU_THR`` off the baseline, which
  catches a lifted or sunk level there even when the span's first sample is
  clean. A baseline that has taken in a little of a tail can stand 8 LSB
  above the lane, so a quarter of ``PU_THR`` would be too close.

No rule sees a bit that differs from the true one only on samples of the
pulse's rise and top, or of a fall that bends more than the bit's weight,
because a clean pulse of slightly other height, start or decay gives the
same samples within the noise.

A group of samples is flat when all of them are judged and their range is
under half of ``PU_THR``, which four or eight samples of 3 LSB rms noise
almost never exceed at the use-case ``PU_THR`` of 40 LSB. Pile-up meets the
new rules now and then: a small pulse just before the trigger moves the
offset start, the tail of an earlier pulse too, and a pulse on the first fall
makes it concave. Such an event almost always has PU_PRE or PU_IN as well, or
a second pulse in its span, and is rejected anyway.

The first two judge bits whose weight is above half the pile-up threshold,
bits 5 to 12 at the use-case ``PU_THR`` of 40 LSB. Lower bits are left to the
hold window, because noise alone jumps over their blocks.

In ``kp_gate_stuck`` they run beside the other span figures as the delay line
hands out the span. For each bit we keep the least and largest judged sample
since the bit last changed between two judged samples, and a flag for a
sawtooth fall that waits for its rise. The sudden fall and the spike need only
the step registers that the fold rules already have, the previous sample's
``y`` and the quiet band of the two samples around a spike. In the stage
before the verdict the extremes become a range per bit, and every flag joins
the verdict in its third stage, so the class waits for the same verdicts as
before. That costs about 750 flops per channel, most of them the 26 extremes
and their 13 ranges. The flat top keeps the seven judged samples before the
newest and their differences to it, which takes two stages, a count of
high samples in a row, and the pile-up threshold and its negative. Its flag
joins the verdict in the third stage like the sudden fall, for about 240
flops more.

The five rules that look at flats reuse those seven differences. Comparing
twice each of them with ``PU_THR`` tells whether the newest sample lies
within half the threshold of each of the seven before it, and a chain of
flags carries flatness from two samples up to eight, one sample a step, so
a flat group of four or eight is a single flag with no range to compute. A
short line of these flags and of the falls of more than 5/8 of ``PU_THR``
then finds a fall between flats when the fourth sample after it arrives.
The spike between flats compares the newest sample with each of the five
before it against 3/8 of ``PU_THR`` and carries the result along a short
diagonal chain, so that a middle sample is known to clear the four samples
on each side four or five steps after it. The offset start keeps the
extremes of the samples up to ``t - 5`` and two running sums of their
``y``, one less and one more a quarter of ``PU_THR`` per sample, so the
mean needs no divider: it lies that far off the baseline when the first
sum ends above zero or the second below. The shelf counts judged samples
above ``PU_THR`` after a sample below half of it, up to eight, with their
extremes. The concave fall keeps the first largest sample, the distance
from it, and the sign of each second difference plus ``PU_THR``, and a new
largest sample clears what the old one found. The gate passes one more
flag with each sample, whether it lies at or before ``t - 5``. These
trackers restart at the step of the last sample rather than at the first
one, because the first-sample flag already drives the older trackers and
more load on it would cost the stage its slack, and they take in the next
event's first sample if it comes in that same cycle. All five join the
verdict in its third stage as one flag, so the class still waits for the
same verdicts, for about 290 flops more per channel.

The six rules added after the concave fall, and spikes of three to eight
samples, live in ``kp_gate_stuck_shape`` beside the other trackers. It
carries the sample line back to fifteen samples before the newest and the
judged flags to sixteen, and it keeps its own copies of the stage-1 sample
and of ``PU_THR`` and three times it, so that it adds no load to the
registers of ``kp_gate_stuck``. Each compare that involves the newest sample
is at most a four-term sum tested for its sign, made at stage 1 or at the
step stage, and what older samples found travels in chains of flags. The
kink and the odd fall build their sums over the cycles before. The rise
between flats keeps one running range over the sixteen samples after a rise
and restarts it at each new rise, which is exact because a second rise
inside the sixteen breaks the older run anyway. The spikes keep a run flag
for each start in each direction and a short chain over the four samples
after. The gate passes one more flag, the index ``t - 5`` itself, because an
event whose span ends there can be followed at once by the next event's
walk. The result joins the stage-3 flag, so the verdict still comes three
stages after the last sample, for 441 flops more per channel.

``make test-trig_stuck_inside`` sticks each bit from 5 to 12 at 0 and at 1,
sticking and coming free across the span under pulses of both use-case
shapes from 60 to 3,000 LSB, and checks every event against the reference.
Two more runs lift the tails for good with bit 9 at a ``PU_THR`` of 96 LSB,
where its 512 LSB shelf stays under the flat top's level, and two more put
bit 5 on lanes in the middle of its block. It starts with directed spans,
each on one side of a threshold of one rule, that must give exactly that rule
or nothing. At its seed 1,236 of 1,307 harmed events are STUCK, and every
rule but the spike decides some event on its own (stuck to the end 13,
sawtooth 4, sudden fall 1, flat top 8, offset start 10, shelf 27, fall between
flats 6, spike between flats 17, concave fall 4, kink in the fall 10, below
the baseline 8, fall to the baseline 6, rise between flats 17, odd fall 3,
offset before the pulse 4). A spike near the baseline always falls onto it
as well, so the fall to the baseline meets every such event. The clean lane
gives no STUCK among its 336 events.

At the top level, ``make test-top_fault_stuck_inside_span_1`` to ``_10`` stick
one bit of 5 to 12 at every pulse, for 20 to 400 samples from 60 samples
before the pulse to 150 after it. Of 2,582 harmed events on the ten seeds,
2 carry no reason, the same on both builds, and every record equals the
model's. Both are GAMMA. In each the bit differs from the true one only on
samples of the pulse's rise and top, which a clean pulse of slightly other
height or start also gives. ``make test-top_fault_stuck_span_a`` to ``_h``
hold one case each: a bit 9 shelf whose release hides under a later gamma
(the shelf), a bit 5 that comes free on the leading edge and leaves the
samples before the pulse 32 LSB off the baseline (the offset start), a bit
5 stuck at 0 whose sawtooth rises before it falls, a single noise sample
lifted by bit 5 to 23 LSB above its neighbours (the spike between flats), a
level sunk by bit 7 or bit 5 just before a gamma or a neutron (below the
baseline), four samples of a neutron's tail lifted by bit 5 (the spike
between flats of four), a bit 5 that lifts the first fall of a gamma but
for one sample (the kink in the fall), and two neutrons whose rise and top
alone a bit lifts. The last one fails its harm check, because no rule can
tell those two from clean pulses.

Pile-up meets the rules now and then. A second pulse that starts in the last
samples of a span can meet the rule of a bit stuck to the end, one that rises
on a steep tail the sawtooth or the sudden fall, one on the first fall the
concave fall or the kink, and the tail of an earlier pulse or a small pulse
just before the trigger the offset start or the offset before the pulse. Such an event nearly always has PU_IN or
PU_PRE as well, or a second pulse in its span, and the stuck sweeps accept
STUCK there. The undershoot fault of the use-case runs starts with a step of
40 to 200 LSB, which the fall between flats can also take as STUCK.

Class rules
-----------

Close-time faults (stuck bit, gap, over-range, drift, non-positive total,
negative tail, pre-gate or in-gate pile-up, paddle channel) make an event
REJECT, with a reason bit each, and cancel its forest work. The early post-gate
shift check, which compares the first 16 samples after the gate with the frozen
baseline, is also a REJECT reason, because a baseline ramp that starts after the
trigger adds charge to the tail and would otherwise turn a gamma into a
neutron. Everything learned later (post-gate pile-up, the measured shift,
multiplicity, veto) goes into the record and never changes the class.

Pile-up inspector
-----------------

``kp_pu`` finds pulses with one edge detector per channel. It alternates
between following a minimum and following a maximum, and it only changes side
when the signal has moved the pile-up threshold away from the level it
follows. That minimum rise is what keeps noise, the flat top of a saturated
pulse and its clipped fall from reading as a second pulse. The minimum is held
at or above zero, so the recovery from an undershoot is not a pulse either.

We run the detector on the live stream, because its threshold has to change
at the index where a commit takes effect, and delay its one-bit rise and peak
marks by 74 cycles to meet the integrators' delay-line output. Each of the two
slots then walks that stream with the sample's offset from its trigger and
checks its windows against bounds latched at the trigger. The pre-gate window
can reach 255 samples before the earliest gate, further back than the delay
line, so it reads a count of samples since the last rise instead of a
history. The shift sum runs in three accumulators (the sum, and the sum offset
by each limit), so the SHIFT verdict is the sign of a register, 17 cycles
after the last gate sample is integrated. That is the forest's own latency for
an event alone with two tests after close, so only forests with fewer tests
after close get slower (``top_close_two_min`` went from 13 to 17 cycles), and
bursts stay dominated by the forest.

Only a steep edge makes the shift test abstain. A baseline ramp that starts
after the trigger climbs the threshold above the low point of the tail
somewhere after the last gate, and an abstain on that edge would pass exactly
the event that the test is there to reject. So the detector also compares the
sample four indices back with its level plus half the threshold, in a second
carry chain beside the edge compare, and marks the edge steep when the sample
stands below. A use-case pulse rises within about a sample, so four samples
before its edge the signal still sits near the level. A ramp of up to 1 LSB a
sample already stands within a few LSB of the full threshold there. The steep
mark runs in a line of its own to a tap two samples ahead of the delay-line
output, which gives the two guard samples, so the verdict keeps its timing.
PU_PRE, PU_IN, PU_POST and the recovery cut still take every edge. Note that a
later pulse on a tail that still falls by half the threshold over four samples
is not steep, which only happens when the last gate closes within a few decay
times of the pulse.

Pile-up recovery
----------------

A recovered event reads an extrapolation of its own tail from the cut on, so
the channel has to know the cut, the level before it and the first products
before the integrators get there. They reach index ``k`` in cycle ``k + 75``,
while the live stream shows it in cycle ``k + 1``, so there are 74 cycles to
play with. We find the cut on the live side and let the engine run ahead of
the delay line.

``kp_pu_cut`` looks for the event's first PU_IN edge. The rule depends on the
trigger sample ``t`` and on the span, but the trigger reaches the channel only
in cycle ``t + 10``, after edges of the span that lie before it. We therefore
run the search on the detector's marks delayed by 9 more cycles (tapped from
the 74-cycle line that the slots use), so that index ``t`` arrives just after
its trigger. Everything before ``t`` is summed up by two ages: samples since
the last peak, and samples since the peak that led to the last edge. At ``t``
the first tells whether a peak already qualifies the next edge, and the second
whether the span held a PU_IN edge before ``t``, in which case that edge was the
first and the event cannot be recovered. From ``t`` on the search walks the
span and hands the first PU_IN edge ``n`` to the engine in cycle ``n + 12``,
with ``n - t``, the age of its peak (saturated at 127) and the detector's
reference just before the edge.

``kp_recover`` keeps the last 43 live samples and their valid bits in a shift
register. When the edge arrives, the level window of any cut still lies within
them, so we sum the ``L`` samples as they pass entry 43, one add a cycle, and
form ``A`` with an arithmetic shift. The check window of the decay test is the
same window 32 indices earlier. Its samples are still in the integrators'
delay line, which hands index ``k`` to stage 0 in cycle ``k + 75`` before any
substitute. One flop more (``EDGE_LAG + 64 - OUT_LAG`` in general) puts index
``k`` at the check tap in cycle ``k + 76``, when index ``k + 32`` stands at
entry 43, so the check window is summed in the same cycles under the same
control, and ``K`` comes from the same shift. The line marks words not written
since reset as not valid, so indices from before a reset count as not valid in
both windows. Only the first index after a reset differs. The conditioner
marks it neither valid nor a gap, so the line takes it as valid. It never
reaches a verdict, because the decay test counts only with the qualifying peak
before the check window, and the inspector finds no peak that early.
The conditions are judged one a stage: the cut against ``RECOVER_MIN`` and the
peak's age against ``CUT_BACK + L`` (``CUT_BACK + L + 32`` with the decay test
on) in the cycle after the edge, the margin bound ``m + 64*RECOVER_MARGIN``
likewise, the valid bits of both windows with the sums, and the margin compare
once ``A`` is known. The multiplier is idle while the engine tracks an edge, so
it takes ``K*R32`` in the cycle after ``K`` is formed. Three cycles later we
subtract ``floor(K*R32/2^16)`` from ``A``, and in the next cycle compare the
difference with ``64*CHECK_MARGIN`` on both sides. All of it is settled by
cycle ``c + 51``, which is why the engine needs ``OUT_LAG`` of at least
``EDGE_LAG + 43``. The check tap needs one flop at least, so ``OUT_LAG`` is at
most ``EDGE_LAG + 63``. In cycle ``c + 72`` the engine
starts the multiplier with ``A*F0``, ``A*F1`` and ``A*F2``, and from then on
feeds each product back with ``R3``. The product register holds ``z[c]`` in
cycle ``c + 75``, just as the delay line hands index ``c`` to stage 0, and the
three-cycle latency of the multiplier means the product that comes out in a
cycle is the one the recursion needs three samples later. The taps of the
product are plain wires, so the loop holds no add outside the multiplier's own
stages. The engine stops when stage 0 holds the event's last sample, and the
products still in flight are dropped.

In ``kp_gate`` the substitute replaces the delay-line sample in stage 0, so
the integrators, the peak search and the time over threshold all read it, and
from the same cycle on the span no longer feeds GAP, OVERRANGE, or the range
and step rules of ``kp_gate_stuck``. The hold windows keep reading the raw
samples. A slot whose event took a substitute is marked recovered, which sets
its metadata bit, keeps PU_IN clear in ``kp_pu_slot`` and makes its shift test
abstain. The mark stands from cycle ``c + 76``, and the slot would set PU_IN
for the edge at ``n`` at the end of cycle ``n + 76``, so the mask is always in
time.

One engine serves both slots. The next trigger reaches the channel at least
one cycle after the previous event's last sample stood in stage 0, which is
when the engine stops, and a bound checker holds that.

Template fit
------------

The fit needs every sample of its window and a weight word for each, so it
reads the same stream as the integrators, after the substitute of a recovered
event, and follows the integrators by a few cycles. ``kp_gate`` hands it the
sample it integrates in each cycle and a start pulse in the cycle that sample
is ``y[t-64]``, two cycles after the slot trigger. With it come the slot, the
phase ``FINE[5:4]`` and the bank and fit setting that the trigger latched.

``kp_fit`` runs ``LAG`` = 3 cycles behind the integrators. At the start it
loads the window's offset, so that the read address walks through the window
one entry a cycle, and the weight word of a sample is read two cycles before
the sample reaches the products. That is why the lag cannot be shorter: with
``FIT_START = -64`` the first read comes in the cycle after the start, and the
word has to be out of the one-port memory and registered when ``y[t-64]``
arrives. Three multiply-accumulate lanes (``kp_fit_mac``) form ``C1``, ``C2``
and ``E``. Each reduces its product to a sum word and a carry word through a
tree of carry-save adders in one stage, and adds both into the running sum in
the next. ``FIT_A``, ``FIT_B`` and
``FIT_ENERGY`` are written to the slot 6 cycles after the window's last
sample is integrated.

The residual then walks a chain of 12 steps on one ``kp_mul32x16`` of its own.
It finds the shift ``s`` from the first bit below the sign that differs from
it in either sum, shifts both sums and takes their magnitudes, and issues four
passes, ``|c1|`` and ``|c2|`` times their low and high 16-bit slices. The
passes accumulate ``Q`` as they come out, ``Q * 2^4`` is shifted right by
``34 - 2s``, and ``E`` minus that gives ``R``. A scaled ``Q`` of 2^48 or more
can only mean ``R`` below -2^47, so the feature clamps at once and the subtract
stays 49 bits wide. ``FIT_RESIDUAL`` is written 18 cycles after the last
sample, well inside the 24 samples that ``Eclose`` adds after the window, so
the slot's final mask is complete at close as before.

Each channel keeps its weights in four 256 x 32 memories (fakeram7_256x32),
one per bank and pair of phases, addressed ``{phase[0], entry}``. The engine
reads only the memory of its event's bank and phase pair, and only during the
window. The host writes only to a bank no slot holds, so a write never meets an
engine read, and a host read of a held bank simply waits for a cycle in which
the engine does not read that memory, at most a window and the read
pipeline (130 cycles). Two windows of a channel never touch, because the next
event starts after ``Eclose``, which lies 24 samples past the window.

The fit settings of both banks sit in flops in ``kp_tree_fit``, inside the
table unit, which decides every fit access under the table rules and sends
the channels an accepted weight write as a one-cycle pulse in the cycle after
the register write completes. A CLEAR zeroes the bank's settings at once and
then drives the walk, all channels at once, writing 0 at one address a cycle
through both memories of the bank. Every channel gets the settings of both
banks, with ``FIT`` already cleared for a bank that is not valid, and the
active-bank history of the forest, in which bit ``k`` is the bank ``k + 1``
edges ago. A trigger latches the bank that was active at its edge, so each
unit of the channel reads the history at the depth that matches its own lag
from that edge: the slot trigger reads bit 9, as the forest does, the trigger
unit bit 1 when it loads the event's length, and the pile-up inspector bit 6
when its span bounds join the window three cycles before the slot trigger. A
setting cannot change from the trigger's edge until the slot is released,
because the bank is active or held all that time, so these taps read the same
value.

The window joins the event in three places. The trigger unit adds
``FIT_END + 24`` to the ends it takes the maximum of for the event's length,
``kp_gate`` closes five cycles after it integrates sample ``t + Eclose`` with
the same term, and the span of ``kp_gate``, ``kp_gate_stuck`` and ``kp_pu``
takes in ``FIT_START`` and ``FIT_END``. The latency count starts at
``t + Elast``, the last sample any feature reads. An event with the fit off
shows its four features as 0 and final from the trigger, because the engine
would set them only after its start and a short event can close before that.
In the reorder buffer's admission the event's FIT_RECORD bit selects features
8 and 9 for the SHORT and TAIL fields and sets record bit 237.

LED pulser and gains
--------------------

``kp_led`` runs everything that follows a fire from one count of edges since
the fire. The pulse end, the dead level and the window level are each an
equality on that count against a value taken at the fire, so no settings
change under an open window. The dead level marks the window's indices in the
cycle in which the rate unit takes the live bit of the same index, and
``kp_top`` clears the live bit of a masked channel there. The window level is
the dead level seven cycles later, which is where the slot trigger of the same
index is sampled, so each channel latches the level of its own trigger sample
with its timestamp. The LED triggers and the channels' ``in_event`` bits are
gathered per channel while the window is open, and the MISS and BUSY verdicts
are taken one edge after the window level falls.

``kp_gain`` sits in each channel after ``kp_gate`` and ``kp_fit``. A slot
latches its gain with its timestamp (``0x4000`` for an LED event), and each
amplitude feature joins one queue when its raw final bit rises, the older
slot first and TOTAL first within a slot. One ``kp_mul32x16`` takes a feature
a cycle. The product is shifted by 14, saturated in a stage of its own and
written back beside the raw value with a final bit of its own, five edges
after the raw final bit. The worst case is two events of one channel back to
back: six features of the first final together and eight of the second one
sample later, so the last scaled value of the second is written 18 edges after
the first's last sample. The close is delayed by ``KP_SCALE_LAG`` = 14 cycles,
which leaves one cycle to spare after the raw close, and the FIT_A and FIT_B of
an event are final at least 19 cycles before its raw close. The scaler runs
whether ``SCALE`` is set or not, and SCALE only picks which values and which
close leave the channel, so the bound checker sees every event of every test
meet the deadline.

The reorder buffer hands every event it admits or drops to ``kp_led`` on a
registered tap. Per-channel sums, counts and runs sit in a register file
behind one read port and one 42-bit adder, because admission brings at most
one event a cycle. An event read at ``a + 1`` is summed at ``a + 2`` and
written back at ``a + 3``. Only the first LED event of a channel in a fire
writes, and fires are at least 8,192 edges apart, so the read needs no
forwarding. The window verdicts and the host's alarm clears touch every
channel at once, so the runs and the MISS and BUSY counts keep an incrementer
per channel.

The update engine (``kp_led_engine``) finds the target by bisection from the
top bit, one product of its own ``kp_mul32x16`` a step and five cycles a step
(issue, three product stages, compare). The compare of ``M * g`` with
``R * 2^14`` is split at bit 24 over two cycles. The smoothing, rounding and
clamp follow in a short pipeline, and ``done`` is raised by a counter at
exactly 96 cycles, so every update takes the same time whatever its operands.
The queue is a pending bit per channel and a lowest-first pick, and nothing
starts before the last fire is 4,096 edges old, which is after every event of
that fire has been admitted.

Tables and bank swaps
---------------------

Each evaluator holds two trees of both banks in one 128 x 64 register file.
Software loads the inactive bank, validates it, and swaps. A bank that any
slot still holds refuses writes, and so does the active bank, so every event
is classified by exactly one complete table. Validation checks that, for
every tree below the tree count, the root and every node that a written node
of that tree points to have been written, and that no node write was refused
since the bank was cleared. Trees at or above the count are not checked,
because no event walks them.

Waveform capture
----------------

A trace may start 64 samples before its trigger, but ``kp_wave`` hears of the
trigger only 11 cycles after the trigger sample, and the gate delay line holds
conditioned samples, not the raw words we must capture. So we keep our own
history of the raw lanes. Every cycle the sixteen 16-bit words
``{valid, over-range, data}`` go as one 256-bit row into a 128-deep 1R1W
memory, and the same address is read in the same cycle, which returns the row
written 128 cycles earlier. The rows come out of the history 131 cycles after
their samples were taken, a fixed delay, so an engine never searches anything.
It only waits ``117 - PRE`` cycles after its start and then copies its channel's
lane from the delayed row for ``LENGTH`` cycles. The cost is 32 kbit in four
fakeregfile_128x64 macros and two 256-bit registers. Per-channel delay lines of
the same depth would cost the same bits in sixteen arrays with sixteen read
ports, and a history only 80 rows deep would not save a macro. The rows written
before reset are masked for the first 128 cycles after it, so samples that
predate reset read as zero.

The decision is one cycle after the slot trigger. Each channel's prescale
count passes one trigger in ``N``, and the surviving candidates take the free
engines, lowest channel first, which is two priority picks over 16 bits and
fits in one stage. Every other candidate is counted as skipped. The captured
bit is a level per slot that is set at the decision and cleared when the slot
is released, so the reorder buffer sees it long before the event can close and
no record ever waits for it. The CAPTURE selection is mirrored from the
channel's configuration commits (``cfg_take`` with the shadow bit), so it is
exactly the set the slot latched at its trigger.

An engine packs four samples into each 64-bit word of its 256 x 64 buffer
while it captures, and after the last sample it sends the header and then two
words per beat through a four-beat output queue. Reads are issued only while
the queue has room for the beat being read, so back-pressure on the trace
stream simply stops the reads. Words past the last sample are sent as zeros
without reading them. An engine stays busy until its last beat has been taken.
The first engine to offer a beat owns the trace stream until its last beat, so
traces never interleave, and two engines that finish in the same cycle go
oldest first.

A trace is up to 65 slots and spans several bursts of the trace ring, so the
DMA master keeps, with each burst in flight, the number of slots up to the last
item that ends in it. An OKAY response moves the head only to that point, and
the host never sees part of a trace. The ring also keeps, from each take, the
offset after the last item that ends in the bursts taken so far, and a
disable moves the write and issue offsets back to it. A trace that a burst
split is then written over by the next one, whether its last slot was staged
or not. For example, with a trace at 0x000 to 0x0BF and a second whose slots
at 0x0C0 and 0x0E0 went out while three more wait for the flush, a disable
sends the next trace to 0x0C0. The rest of a trace cut by a disable or an
error is dropped up to its last beat, even when ``ENABLE`` is set again
before that beat arrives. A trace that sends more slots than its header
reserved is cut back to its own first slot. After an error the ring restarts
at the head, which is the end of the last whole trace.

A ring works one cycle ahead wherever a take would otherwise wait for a sum.
The master's address register holds each burst for at least a cycle, so a
ring takes a burst at most every other cycle. In the cycle between, the ring
adds the address of the next 256-byte segment, counts the items that end
before the boundary, and compares the flush timer with ``FLUSH_TIMEOUT``.
A take then only selects among registers, and the staged items dropped by an
error response that meets a take are counted without waiting for the items of
that burst. The ring's bound checker asserts that takes are apart and that
each value kept ahead equals the one it stands for.

Histograms
----------

``kp_hist`` watches the retire stream between the reorder buffer and the DMA
master and counts every record that is handed over, so it needs no ready of
its own and can never stall retire. A record is binned in the cycle after the
handover (shift and clamp of the total), then waits for an even cycle. All
memory reads happen on even cycles and all writes on odd ones, which is how we
fit a read-modify-write into one-port macros at one record every two cycles.
The count is read in the issue cycle, incremented with saturation two cycles
later and written in the third. A record two cycles behind another in the same
bin would read before the first write lands, so the increment stage takes the
value from the write stage when the bin, memory and bank match. Records further
apart read the memory after the write.

The map's ratio bin comes from seven search steps, one per
``kp_mul32x16`` instance. A step forms ``boundary * total`` in three cycles
while we pick both boundaries the next step may probe, and in the fourth cycle
the comparison with ``tail * 2^16`` chooses one of them. The search takes 28
cycles and accepts a record every cycle, so the map write is issued on an even
cycle too. Boundaries sit in flops (two banks of 127 x 16 bits). Every record
carries the boundary bank and the histogram bank it latched at the handover,
so a swap or a snapshot between two records is atomic without stopping the
stream.

Because the map write of a record trails its handover by up to 35 cycles, the
bank that a snapshot freezes still takes writes for a while. Window reads and
a clear therefore wait 40 cycles after a snapshot, and a boundary write waits
while searches still use its bank (32 cycles after the last record that
latched it). The clear writes zero into one row of all 64 memories of the
frozen bank each cycle, so it takes 2,048 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Cycles after the handover edge
   * - Spectrum bin known
     - 1
   * - Spectrum read, increment, write
     - 2 or 3, then 4 or 5, then 5 or 6
   * - Ratio search
     - 2 or 3 to 30 or 31
   * - Map read, write
     - 30 or 31, then 33 or 34

Coincidence
-----------

``kp_coinc`` looks only at the slot triggers. Because every channel has the
same pipeline, two triggers that are ``d`` samples apart reach it ``d`` cycles
apart, so the window can be counted in cycles. We split each window into its
past and its future half. For the past half every channel keeps the age of its
last non-paddle trigger, saturating at 255, and one more age covers the paddle
triggers of all channels. A new trigger compares the sixteen ages with ``W`` in
one cycle and starts a channel mask and a veto bit from them. For the future
half the slot ORs the triggers of the next ``W`` cycles into its mask. When
the window closes we count the mask into ``MULT`` and hold ``MULT`` and
``VETO`` with a valid bit until the slot is released.

Per slot this costs a 16-bit mask, an 8-bit down-counter and the result, about
a thousand flops for the 32 slots. Sixteen triggers can land in one cycle, so
every slot has its own population count. The result of a trigger at sample
``t`` is ready at edge ``t + W + 12``, which for ``W = 255`` holds a short
event's record in the reorder buffer about 250 cycles past its class.

Rates and live time
-------------------

``kp_rate`` keeps two copies of every count, running and latched. All its
inputs are registered into one stage, and the latch comes one cycle after the
PPS pulse, so at the latch edge every counter copies its running value and
restarts with the events of the PPS edge itself. Nothing is counted twice or
lost, and live plus dead equals elapsed in every set, because each edge adds
exactly one to live or dead. A host that wants to know where a record went
compares its sequence number with ``RATE_SEQUENCE``. Two inputs are already a
cycle late when they arrive, the channels' live flags and the ring's drop
count, so they are counted as they come.

A one-step count runs in segments of at most 12 bits, each with a registered
flag that says it is all ones, so a step carries through at most one segment
in a cycle and no 24-bit or wider carry sits in front of a count. The ring
drops are the exception. An error response can drop a whole burst and the
staged records at once, so that count takes one saturating add. The neutron
alarm counts down a budget loaded with the threshold at the start of each
window, so it compares with 1 and needs no wide comparator. The window phase
is a segmented count restarted at 0, and the flag that says it has reached the
window's last edge is compared one edge ahead, against the window length
minus 2.

Per channel we keep live and dead (48 bits each) and five 32-bit counts
(GAMMA, NEUTRON, AMBIGUOUS, REJECT and VETOED). Reason counts, drops and
elapsed are global, because per-channel reason counts would have cost another
11,000 flops for little gain. Running and latched together come to about 10,000
flops. Register reads take one wait state through a read mux of about 150 words.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Memory
     - Shape
     - Macro
   * - Tree tables
     - 4 x 128 x 64, 1R1W
     - fakeregfile_128x64
   * - Reorder buffer payload
     - 64 x 256, 1R1W
     - 4 x fakeregfile_64x64
   * - Histograms
     - 2 banks x (48 spectra + 16 map pieces) x 2048 x 32, one port
     - 128 x fakeram7_2048x39 (96 without the PSD map)
   * - Trace buffers
     - 2 x 256 x 64, one port (1,024 samples each)
     - 2 x 2 x fakeram7_256x32
   * - Capture history
     - 128 x 256, 1R1W
     - 4 x fakeregfile_128x64
   * - Fit weights
     - per channel 2 banks x 2 x 256 x 32, one port
     - 64 x fakeram7_256x32 (none without the fit)

Arrays of at most 4,096 bits are flops. All memories sit behind the wrappers
``kp_ram_sp`` and ``kp_ram_1r1w``.

Build options
-------------

``ENABLE_WAVE``, ``ENABLE_PSD_MAP``, ``ENABLE_COINC`` and ``ENABLE_FIT``
remove waveform capture, the PSD map, coincidence and the template fit. The
minimal build sets all four to 0. A removed unit's register space answers with
PSLVERR and its record fields read as ready with no flag. Without the fit the
channels build no engine or weight memory and hand the forest features 8 to 11
as 0 and final, and the table unit keeps no fit settings.
