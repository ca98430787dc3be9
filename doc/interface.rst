kieserite-PSD interface specification
=====================================

kieserite-PSD takes sixteen converter lanes of 14-bit samples at one sample per
clock, finds pulses, integrates them, classifies each event as neutron, gamma,
ambiguous or reject with a decision forest, and writes one 32-byte list-mode
record per event into a host ring over AXI4. Software controls it through an
APB4 slave. This document gives everything that is visible at the ports and in
the registers, with enough precision to build a reference model from it alone.

All numbers are decimal unless written with ``0x``. Bit ranges are written
``[msb:lsb]``. A sample index ``n`` is the clock edge at which the sample is
taken at the port, counted from the first edge after reset.

Ports
-----

The top module is ``kp_top``. Every port is synchronous to ``clk`` except
``pps``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 6 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Converter sample clock, 500 MHz. APB and AXI run on it too.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, already synchronized to ``clk``.
   * - ``s_adc_data``
     - in
     - 224
     - Channel ``c`` in bits ``[14c+13:14c]``, two's complement.
   * - ``s_adc_valid``
     - in
     - 16
     - Sample valid, one bit per channel.
   * - ``s_adc_overrange``
     - in
     - 16
     - Converter over-range, one bit per channel. Ignored when not valid.
   * - ``s_apb_paddr``
     - in
     - 20
     - APB4 address (byte address, word aligned).
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB4 write strobes. A write with any strobe low is refused.
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``s_apb_pready``
     - out
     - 1
     - APB4 ready. Low while ``rst_n`` is low.
   * - ``s_apb_prdata``
     - out
     - 32
     - APB4 read data, valid with ``pready``.
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB4 error, valid with ``pready``.
   * - ``m_axi_aw*``
     - out
     - AXI4
     - Write address: ``awid[3:0]``, ``awaddr[39:0]``, ``awlen[7:0]``,
       ``awsize[2:0]`` (always 4), ``awburst[1:0]`` (always INCR),
       ``awlock`` (0), ``awcache[3:0]`` (``0b0011``), ``awprot[2:0]`` (0),
       ``awqos[3:0]`` (0), ``awvalid``; ``awready`` is an input.
   * - ``m_axi_w*``
     - out
     - AXI4
     - Write data: ``wdata[127:0]``, ``wstrb[15:0]`` (all ones), ``wlast``,
       ``wvalid``; ``wready`` is an input.
   * - ``m_axi_b*``
     - in
     - AXI4
     - Write response: ``bid[3:0]``, ``bresp[1:0]``, ``bvalid``; ``bready``
       is an output.
   * - ``pps``
     - in
     - 1
     - Pulse per second, asynchronous, high for at least two clock periods.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high.
   * - ``led_fire``
     - out
     - 1
     - LED pulser trigger, high for ``LED_WIDTH`` cycles per fire, low while
       ``rst_n`` is low (section LED pulser and gain tracking).

The build parameters of ``kp_top`` are ``ENABLE_WAVE``, ``ENABLE_PSD_MAP``,
``ENABLE_COINC`` and ``ENABLE_FIT``, each 1 in the full build and 0 in the
minimal build. The register ``BUILD`` reports them.

Reset
-----

There is one reset. While ``rst_n`` is low every control register, counter,
queue and pointer is cleared, and at the ports:

* ``s_apb_pready`` is low, so no APB transfer completes;
* ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` are low;
* samples are not taken and no channel is live.

Memory contents (tree tables, fit weights, histogram banks, trace buffers) are
not cleared, and a CLEAR walk that runs at the reset is abandoned.
After reset both tree banks are empty and invalid, both rings are disabled, the
run bit is clear and the time counter starts at zero. An APB access may start in
the first cycle after ``rst_n`` rises and completes normally.

AXI requires master and slave to leave reset together, so ``rst_n`` must also
reset the interconnect port the block is attached to. To reset the block alone
while the interconnect keeps running, software first clears ``ENABLE`` of both
rings and waits until ``RING_STATUS.IDLE`` is set on both. A write response that
arrives for no outstanding burst (for example one left over from before a reset)
is accepted, ignored and counted in ``DMA_PROTOCOL_ERRORS``.

Time base
---------

The time counter ``C`` is 48 bits. The first clock edge at which ``rst_n`` is
high has ``C = 0`` and every later edge adds one. The timestamp of a sample is
the value of ``C`` at the edge at which the sample was taken at the port.

Software loads the counter at a second boundary: it writes ``TIME_LOAD_LO`` and
``TIME_LOAD_HI``, then writes 1 to ``TIME_CTRL.ARM``. If ``pps`` is low at edge
``k-1`` and high at edges ``k`` and ``k+1``, that is a PPS edge at ``k``. When
the arm bit is set before edge ``k+2``, edge ``k+2`` has ``C = TIME_LOAD`` and
the arm bit clears. An arm write that completes at edge ``k+2`` itself waits for
the next PPS edge. Every PPS edge, armed or not, sets ``IRQ_STATUS.PPS``, and a
load also sets ``IRQ_STATUS.TIME_LOADED``.

A register read returns the value the register holds before the edge that
completes the transfer, so a change at that edge shows in the next read, and a
write takes effect at that edge. The DMA, rate and histogram units read their
registers one edge earlier (sections Ring registers, Rate registers and
Histogram registers). Reading ``TIME_LO`` also holds ``C[47:32]`` for the next
read of ``TIME_HI``. ``pps`` counts as low at every edge at which ``rst_n`` is
low. A ``TIME_LOAD`` write that completes at the load edge takes effect after
the load.

Channel processing
------------------

Each channel is processed on its own with its own active configuration
(section Configuration and commit). In this section ``x[n]`` is the sample of
the channel at index ``n``, ``v[n]`` its valid bit and ``o[n]`` its over-range
bit. Fixed point ``14.6`` means a two's-complement value in units of 1/64 LSB.

Baseline restorer
~~~~~~~~~~~~~~~~~

The baseline ``B`` is a signed 20-bit value in 14.6. It is the average of
``2^k`` quiet samples, where ``k`` is ``BL_LOG2`` clamped to 4..10. The
restorer keeps a sum ``S`` and a count ``N``. At index ``n`` the candidate is
sample ``m = n - 16`` (the guard of 16 samples keeps a pulse's leading edge out
of the average). It is added to ``S`` and ``N`` is incremented when no index in
``[m, n]`` is busy. When ``N`` reaches ``2^k`` the baseline becomes
``B = floor(S * 64 / 2^k)``, and ``S`` and ``N`` restart from zero. The new
baseline applies from sample ``n + 4``, which leaves the pipeline time to learn
whether index ``n`` was busy.

An index ``j`` is busy when any of these holds:

* the sample is not valid (``v[j] = 0``);
* the channel is inside an event (from its arm through the end of the event,
  section Events and live time);
* the level freeze is on (below);
* the tail hold is on (below).

The level freeze keeps pulses that cannot arm out of the average. Sample ``j``
is over threshold when ``v[j] = 1`` and ``64*x[j] - B >= 64*ARM_THR``
(``ARM_THR`` of 0 taken as 1, as for the arm). With ``FREEZE_HALF`` set
(``CH_ARM[30]``) the level freeze counts sample ``j`` as over threshold
already when ``64*x[j] - B >= 32*ARM_THR``, the re-arm level of section Arm,
so that a pulse peaking between half the threshold and the threshold stays out
of the average too. The bit changes nothing else. The
freeze condition holds at ``j`` when some index in ``[j - HOLDOFF, j]`` is over
threshold. The freeze is on at ``j`` when the condition holds and it has held
for at most ``FREEZE_TIMEOUT`` consecutive indices ending at ``j``. With
``FREEZE_TIMEOUT = 0`` there is no level freeze. The timeout lets a real step of
the baseline through.

The tail hold keeps the slow tails of the last pulses of an event out of the
average after the event has ended. Let ``e`` be the end of the latest event or
aborted event that ended before index ``j`` and whose arm found the channel
re-armed, and ``q`` the first index after ``e`` at which the channel is
re-armed (section Arm). The hold is on at ``j``
when ``TAIL_GUARD`` is not 0, ``j <= e + FREEZE_TIMEOUT``, and either the
channel is not yet re-armed at ``j`` or ``j < q + TAIL_GUARD``. A take at
index ``j`` ends the hold, which is then off from ``j`` until the next event
whose arm found the channel re-armed ends. ``TAIL_GUARD`` and
``FREEZE_TIMEOUT`` are those of the set in effect at ``j``. With ``FREEZE_TIMEOUT = 0`` there is no tail hold either. The bound
lets a baseline step that keeps the channel from re-arming through, from index
``e + FREEZE_TIMEOUT + 1`` on. The hold only stops the restorer, and the
channel is live or dead during it as usual.

An event armed by the step rule before the re-arm (``STEP_ARM``, section Arm)
does not move ``e``. Pulses that keep arming this way while a baseline step
holds off the re-arm therefore cannot keep the hold on past
``e + FREEZE_TIMEOUT``, and from then on the restorer takes the quiet samples
between their events. With ``STEP_ARM`` clear every arm finds the channel
re-armed, so ``e`` is simply the end of the latest event.

For example, with ``TAIL_GUARD = 128`` and ``FREEZE_TIMEOUT = 1024``, an event
that ends at ``e = 1000`` on the tail of a late pile-up, which falls below half
the threshold at index 1060, holds the restorer at indices 1001 to 1187. The
first candidate that can enter the sum is then sample 1188, at index 1204.

After reset ``B = 0``, ``S = 0`` and ``N = 0``, and no tail hold is on. When a
channel takes a new configuration (a commit) ``S`` and ``N`` restart and ``B``
keeps its value.
``CH_BASELINE`` read at edge ``e`` returns the baseline in effect for sample
``e - 1``. A ``GAP_SEEN`` clear at edge ``e`` covers every sample taken before
``e``.

Conditioned signal
~~~~~~~~~~~~~~~~~~

The conditioned sample is ``y[n] = 64*x[n] - B`` when ``v[n] = 1`` and
``y[n] = 0`` when ``v[n] = 0`` (the sample is replaced by the baseline and
marked as a gap). ``B`` is the baseline in effect for sample ``n``. ``y`` is a
signed 21-bit value in 14.6. Pulses are positive going.

Arm
~~~

The channel is available at ``n`` when ``ENABLE``, ``CTRL.RUN`` and ``v[n]``
are set, it is not inside an event, no arm is pending, it is re-armed (below)
and one of its two slots is free. A ``CTRL.RUN`` write that completes at edge ``w`` governs arming from
index ``w``. The slots are seen as they stand two cycles after index ``n`` is
taken. A trigger for sample ``t`` holds a slot from index ``t + 2``, so the
channel does not arm at ``t + 2`` to ``t + 8`` while the trigger travels to the
integrators (this matters only when ``max(HOLDOFF, Emax + 65)`` is at most 7).
It does not take a committed set at those indices either (section Configuration
and commit).
Indices 0 to 2 after reset cannot arm. It arms at ``n`` when it is available and
``y[n-1] < 64*ARM_THR <= y[n]``. A value of ``ARM_THR`` of 0 is taken as 1.

An arm clears the re-armed state. The channel is re-armed again at the first
valid index ``n`` after the end ``e`` of the event (or of the aborted event)
with ``y[n] < 32*ARM_THR``, half the arm threshold, and stays re-armed until it
next arms. ``ARM_THR`` is that of the set in effect at ``n``. The channel is
also re-armed after reset and from any index at which it takes a committed
set. This keeps the noisy tail of a pulse that piled up late in an event from
arming the channel when the event ends. A normal pulse has decayed below half
the threshold long before its event ends, so the channel is usually re-armed
at ``e + 1``.

With ``STEP_ARM`` set (``CH_ARM[31]``) the channel also arms on a steep leading
edge, whether or not it is re-armed. The channel is step-ready at ``n`` when
every condition of available holds except the re-armed state. It step-arms at
``n`` when it is step-ready, ``v[n-1] = v[n] = 1`` and
``x[n] - x[n-1] >= ARM_THR`` (``ARM_THR`` of 0 taken as 1). The difference is
taken on the raw samples and does not depend on the baseline. The channel arms
at ``n`` when the level rule or the step rule holds there, and when both hold
it is one arm. A step arm starts an event and clears the re-armed state just as
a level arm does. Noise does not step-arm as long as ``ARM_THR`` stands well
clear of the rms difference of two samples (about 4.2 LSB at 3 LSB noise). With
``STEP_ARM`` clear the channel arms by the level rule alone.

For example, with ``ARM_THR = 40`` a pulse arrives on the tail of a late
pile-up while the tail still stands 30 LSB above the baseline. The channel is
not re-armed, so the level rule cannot arm it. Its first sample rises 400 LSB
over the one before, so with ``STEP_ARM`` set it arms there. A step arm on a
tail is ordinary pile-up, and the inspector of section Pile-up inspector
judges the event as it would any other.

Constant-fraction trigger
~~~~~~~~~~~~~~~~~~~~~~~~~

With fraction ``F = CFD_FRACTION`` (0..63) and delay ``D = CFD_DELAY + 1``
(1..32), the CFD signal is ``s[n] = 64*y[n-D] - F*y[n]``. After an arm at
``a``, the trigger is the first ``n >= a`` with ``s[n-1] < 0 <= s[n]``. The
trigger sample is ``t = n - 1``, and its timestamp is the time counter of sample
``t``.

The fine time is the largest ``f`` in 0..63 with
``64*s[t] + f*(s[t+1] - s[t]) < 0``. It places the crossing between
``t + f/64`` and ``t + (f+1)/64`` on the straight line through the two samples.
The hardware finds it by six bisection steps without a divide, and this
definition is what the bisection returns.

When ``STEP_ARM`` is set and the step rule holds at the arm index ``a``
(section Arm), the trigger search and the fine time use
``s'[n] = s[n] - (64 - F)*y[a-1]`` in place of ``s[n]``. This is the CFD of
``y[n] - y[a-1]``, the signal measured from the sample before the arm. ``B``
cancels out of ``s'`` wherever the samples involved share one baseline, so the
trigger of a pulse that arms on a tail does not depend on the restorer. A pulse
on a high tail also still finds a crossing, where ``s``, which carries
``(64 - F)`` times the tail, can stay positive. An arm by the level rule alone
uses ``s``. For example, with ``F = 16`` and ``D = 3`` a pulse arrives on a
flat tail at 100 LSB and reads 250, 330, 300 and 270 LSB at indices ``a`` to
``a + 3``. In LSB, ``s`` stays positive there (2,400, 1,120,
1,600 and 11,680), so it would find no crossing, while ``s'`` reads -2,400,
-3,680, -3,200 and 6,880 and triggers with ``t = a + 2``.

If no trigger is found with ``n <= a + ARM_TIMEOUT`` (0 taken as 1), the arm
times out. The channel is then inside the aborted event through index
``a + ARM_TIMEOUT`` and uses no slot.

Events and live time
~~~~~~~~~~~~~~~~~~~~

An event starts at its arm ``a``. Its end ``e`` is
``max(t + HOLDOFF, t + Emax + 65)``, where ``Emax`` is the largest end offset of
the enabled gates, the enabled peak window and the fit window's close offset
``FIT_END + 24`` when the event's fit is on (section Template fit), or -64 when
none is enabled. After ``e`` a new gate, which may
open 64 samples before its trigger, cannot overlap this event's gates. The
channel is inside the event for every index in ``[a, e]``.

The channel is live at ``n`` when it is available and does not arm at ``n``.
Every other index is dead: disabled, stopped, invalid lane, inside an event
(including the arm itself and arm timeouts), not yet re-armed after an event, or
both slots held. Live and dead
cycles are counted per channel (section Rates and live time).

With ``STEP_ARM`` set the channel is live at ``n`` when it is step-ready and
does not arm at ``n``. The wait for the re-arm then counts as live, because a
steep pulse in it would arm the channel. Live time then depends only on the arm
and trigger indices, which lie on steep edges, and not on where the noise of the
baseline puts the re-arm.

Gates and features
~~~~~~~~~~~~~~~~~~

A gate is a pair of offsets ``[start, end]`` from the trigger sample and an
enable bit, all held in its gate register. An enabled gate covers samples
``t + start`` through ``t + end``. Both offsets lie in -64..1023, and an enabled
gate has ``end >= start``, so it covers 1 to 1,088 samples. The register refuses
a word that breaks either rule (section Channel registers). A disabled gate
covers no sample and its feature is 0, whatever its offsets. Sample indices
before 0 count as not valid (``y = 0``). The features, in feature-index order,
are:

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Index
     - Feature
     - Value (signed 32 bits)
   * - 0
     - total
     - Sum of ``y`` over ``GATE_TOTAL``, in 14.6.
   * - 1
     - short
     - Sum of ``y`` over ``GATE_SHORT``.
   * - 2
     - tail1
     - Sum of ``y`` over ``GATE_TAIL1``.
   * - 3
     - tail2
     - Sum of ``y`` over ``GATE_TAIL2``.
   * - 4
     - tail3
     - Sum of ``y`` over ``GATE_TAIL3``.
   * - 5
     - peak
     - ``P``, the largest ``y`` in the peak window, in 14.6.
   * - 6
     - rise
     - 10-90% rise time in samples (below).
   * - 7
     - tot
     - Time over threshold: number of samples in ``GATE_TOTAL`` with
       ``y >= 64*TOT_THR``.

The sums are exact. They cannot overflow, because ``|y| < 2^20`` and a gate
holds at most 1,088 samples. A recovered event reads an extrapolated stream in
place of ``y`` from its cut on (section Pile-up recovery), with the same bound.

The peak window is ``PEAK_WINDOW`` ``[ps, pe]``. Only its last 32 samples are
searched, from ``max(ps, pe - 31)`` to ``pe``. ``p`` is the first index of the
window at which ``y = P``. With ``lo = floor(P*26/256)`` and
``hi = floor(P*230/256)``, ``t10`` and ``t90`` are the first indices in the
window, at or before ``p``, with ``y >= lo`` and ``y >= hi``. The rise time is
``t90 - t10``. When ``P <= 0`` or the window is disabled, peak and rise are 0.

Each feature is final a fixed number of cycles after its last sample. The event
closes a fixed number of cycles after its last sample ``t + Eclose``, where
``Eclose`` is the largest end offset of the enabled gates and the enabled peak
window, and ``FIT_END + 24`` when the event's fit is on (section Template fit),
so ``Eclose = Emax``. That number is the same for every event and every configuration, so
events close in the order of ``t + Eclose``, and all features are final at
close. A slot's final mask may complete before its close.

Close-time flags
~~~~~~~~~~~~~~~~

These reasons are known when the event closes. The span of an event is
``t + min(start)`` through ``t + max(end)`` over its five gates that are
enabled and its fit window when the fit is on (``FIT_START`` to ``FIT_END``,
section Template fit). The peak window is not part of the span.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Reason
     - Set when
   * - 0
     - STUCK
     - A converter bit is judged stuck in a lane window or over the event's
       span (section Input faults).
   * - 1
     - GAP
     - Some sample in the span is not valid.
   * - 2
     - OVERRANGE
     - Some valid sample in the span has its over-range bit set.
   * - 3
     - DRIFT
     - The baseline at the trigger is too far from its reference or moving too
       fast (section Input faults).
   * - 4
     - NONPOS
     - The total is zero or negative.
   * - 5
     - NEG_TAIL
     - An enabled tail integral is negative.
   * - 6
     - PU_PRE
     - A pulse edge in the pre-gate window (section Pile-up inspector).
   * - 7
     - PU_IN
     - A pulse edge in the span after a peak (section Pile-up inspector).
   * - 8
     - SHIFT
     - The level after the last gate is too far from the frozen baseline
       (section Pile-up inspector). Known after close.
   * - 9
     - FOREST
     - A tree ended in a reject leaf.
   * - 10
     - TABLE
     - A tree reached a sixth test (also counts a table fault).
   * - 11
     - PADDLE
     - The channel is a muon paddle (``CH_CTRL.PADDLE``).

A recovered event judges GAP, OVERRANGE and part of the stuck verdict over the
indices of its span before its cut only (section Pile-up recovery).

An event with any reason set is REJECT. Bits 0 to 7 and 11 are known at close
and cancel the event's forest work, so an event rejected by them has bits 9 and
10 clear. SHIFT comes later and cancels nothing, so a SHIFT event still reports
bits 9 and 10 of its forest. A node read from the host waits at most 7 cycles plus one pass of its
evaluator.

Input faults
~~~~~~~~~~~~

The lane detectors run on the raw samples of the channel, whether or not it is
enabled. Each setting of 0 turns its detector off, so after reset they are all
off.

* Stuck bit. The lane is cut into windows of consecutive valid samples
  (invalid samples are skipped and do not end a window). A window ends with
  the first valid sample that gives it at least ``STUCK_WINDOW`` samples and
  is not over threshold (section Baseline restorer, with the set in effect for
  that sample). A window therefore never ends inside a pulse and holds the
  pulse's decay, which the rule below relies on. At the
  end of a window, bit ``i`` of ``x`` (0 to 12) is stuck when it had one value
  over the whole window while either the window's range ``max(x) - min(x)``
  exceeded ``2^(i+1)``, or some higher-order bit (``i+1`` to 13) changed. A
  stuck bit sets its bit in ``CH_LANE_STATUS.STUCK``, which stays set until it
  is cleared. The trigger index is ``t + 1``, and an event gets reason STUCK
  when a ``STUCK`` bit is set in ``CH_LANE_STATUS`` as it stands after edge
  ``t + 1``. A window that ends with sample ``w`` sets its bits at edge
  ``w + 6``. A commit taken at index ``j`` restarts the window with sample
  ``j`` and the new ``STUCK_WINDOW``. Bit 13 is never judged.

  A window can end long after a bit sticks, so every event is also judged on
  its own span (section Close-time flags). Over the raw samples ``x[j]`` of
  the span with ``v[j] = 1``, bit ``i`` (0 to 12) is stuck for the event when
  it had one value on all of them while one of these holds:

  * their range ``max(x) - min(x)`` exceeded ``2^(i+1)``;
  * some higher-order bit (``i+1`` to 13) changed;
  * ``PU_THR`` of the set latched at the trigger is not 0, and two
    consecutive indices ``j-1`` and ``j`` of the span, both with ``v = 1``,
    have ``2*(x[j-1] - x[j]) > 2^i`` (a fall of more than half the bit's
    weight);
  * that ``PU_THR`` is not 0, and two such indices have
    ``y[j-1] < -32*PU_THR`` and ``2*(x[j] - x[j-1]) > 2^i`` (a rise of more
    than half the bit's weight from a sample more than half the pile-up
    threshold below the baseline).

  ``x`` is taken as a signed 14-bit value here and in the windows, and ``y``
  is the conditioned sample (section Conditioned signal). A bit found this
  way gives the event reason STUCK, known at close, and sets no bit of
  ``CH_LANE_STATUS``. It does not depend on ``STUCK_WINDOW``, so it runs even
  when the windows are off. An event with no enabled gate and no fit window
  has no span and gets no verdict of its own. For example, with bit 3 stuck at 0 from before
  the span, a 100 LSB pulse gives a range above 16 while bit 3 stays 0, so
  its event is STUCK even though no window has ended since the fault.

  The two step rules are for a bit that folds part of the signal instead of
  clipping it. A pulse that stays inside one aligned block of ``2^i`` never
  moves bit ``i`` or a higher bit, and within such a block a scintillator
  pulse falls by less than half of ``2^i`` between two samples and rises that
  far only from the baseline. A stuck bit breaks both. With bit ``i`` stuck
  at 0, every sample that truly has bit ``i`` set loses ``2^i``. On a lane
  whose level sits at the bit's edge, the noise then turns into steps of
  nearly ``2^i`` both ways. A pulse that crosses the edge but not the next
  one has its top folded down, usually below the baseline, and on its fall it
  jumps back up by nearly ``2^i`` where it crosses the edge again. A bit
  stuck at 1 does the same from the other side, and on a lane whose level has
  the bit clear it also raises the baseline by ``2^i``. Half the pile-up
  threshold keeps noise out of the rise rule, because ``PU_THR`` is already
  set well clear of it. For example, with bit 9 stuck at 0 on a lane at 177
  LSB and ``PU_THR`` of 40 LSB, a pulse whose true samples are 181, 648, 692,
  608, 507, 435 arrives as 181, 136, 180, 96, 507, 435. The range is 411 and
  bit 10 never moves, but the pair 96, 507 starts 81 LSB below the baseline
  and rises by 411, more than 256, so bit 9 is stuck for the event. No lower
  bit is, because each of them changed.

  A bit that sticks or comes free inside the span changes value there, so
  the rules above do not apply to it. Sixteen more rules judge the part of the
  span that such a bit leaves behind. They read the judged samples of the
  span, those with ``v = 1`` and the over-range bit clear, use ``PU_THR`` of
  the set latched at the trigger, and are off when it is 0. A group of
  samples is flat when all of them are judged and their range
  ``max(x) - min(x)`` is less than half the pile-up threshold
  (``2*(max(x) - min(x)) < PU_THR``). Every index that a rule names must lie
  in the span.

  * Stuck to the end. For each bit ``i`` (0 to 12) with
    ``2^(i+1) > PU_THR``, let ``u`` be the last judged sample whose bit ``i``
    differs from that of the judged sample before it, or the first judged
    sample when there is none. Bit ``i`` is stuck when the judged samples
    from ``u`` to the end of the span have a range ``max(x) - min(x)`` of
    more than ``2^(i+1)``.
  * Sawtooth. For each such bit ``i``, take the steps ``x[j] - x[j-1]``
    between two consecutive judged indices that are more than ``2^(i-1)``
    and less than ``3*2^(i-1)`` in size. A fall of this size followed by a
    rise of this size at a later index ``k`` marks the bit, and so does a
    rise followed by a fall, while bit ``i`` has one value on every judged
    sample from ``j-1`` to ``k``. A rise counts as the first step only when
    it turns the signal back up from above the baseline, that is when
    ``j-2`` is judged, ``x[j-2] > x[j-1]`` and ``y[j-1] > 32*PU_THR``.
  * Sudden fall. Two consecutive indices ``j-1`` and ``j`` of the span, both
    judged, have ``x[j-1] - x[j] > PU_THR`` and
    ``128*(x[j-1] - x[j]) > y[j-1]``, a fall of more than the pile-up
    threshold and more than half the height above the baseline.
  * Spike. Three consecutive indices ``j-1``, ``j`` and ``j+1`` of the span,
    all judged, have ``y[j-1]`` and ``y[j+1]`` both at least ``-32*PU_THR``
    and below ``32*PU_THR``, while ``8*(x[j] - x[j-1]) > 5*PU_THR`` and
    ``8*(x[j] - x[j+1]) > 5*PU_THR``, or ``8*(x[j-1] - x[j]) > 5*PU_THR``
    and ``8*(x[j+1] - x[j]) > 5*PU_THR``. The middle sample stands more than
    5/8 of the pile-up threshold above or below both neighbours, which lie
    within half the threshold of the baseline.
  * Flat top. Eight consecutive indices ``j-7`` to ``j`` of the span, all
    judged, have ``y > 1024*PU_THR`` (more than sixteen times the pile-up
    threshold above the baseline), and ``4*|x[j] - x[j-k]| < PU_THR`` for
    every ``k`` from 1 to 7 (each of the seven earlier samples lies within a
    quarter of the threshold of the last one).
  * Offset start. The judged samples of the span at indices up to ``t - 5``,
    before the event's own pulse, are flat, and the sum of their ``y`` is
    more than ``16*n*PU_THR`` or less than ``-16*n*PU_THR``, where ``n`` is
    their number. Their mean lies more than a quarter of the threshold above
    or below the baseline (each ``y`` with the baseline in effect for its
    sample, as everywhere). The rule is off when there is no such sample.
  * Shelf. A judged index ``a-1`` with ``y[a-1] < 32*PU_THR`` is followed by
    the eight indices ``a`` to ``a + 7``, which are flat and each have
    ``y > 64*PU_THR``. The lane steps from below half the threshold onto a
    flat stretch above it.
  * Fall between flats. Two consecutive indices ``j-1`` and ``j`` have
    ``8*(x[j-1] - x[j]) > 5*PU_THR``, and both the eight indices ``j-8`` to
    ``j-1`` and the four indices ``j`` to ``j+3`` are flat.
  * Spike between flats. One to eight consecutive indices ``j`` to
    ``j+w-1``, all judged, lie between the four indices before them and the
    four after them, and both groups of four are flat. Each of the middle
    samples exceeds every sample of both groups by more than 3/8 of the
    threshold (``8*(x[m] - x[k]) > 3*PU_THR``), or each falls short of
    every sample of both groups by more than that. Where three or more
    middle samples stand above, the largest sample of the four after must
    also be no larger than the largest of the four before.
  * Concave fall. Let ``p`` be the first index of the largest judged sample
    of the span. For some ``j`` from ``p + 3`` to ``p + 18``, the indices
    ``j-1``, ``j`` and ``j+1`` are judged and
    ``x[j-1] + x[j+1] - 2*x[j] < -PU_THR``.
  * Kink in the fall. With ``p`` as in the concave fall, for some ``j``
    from ``p + 3`` to ``p + 18`` the indices ``j-2`` to ``j+2`` are judged
    and the magnitude ``k`` of the fourth difference
    ``x[j-2] - 4*x[j-1] + 6*x[j] - 4*x[j+1] + x[j+2]`` is more than
    ``4*PU_THR`` and ``512*k > y[j-2]`` (more than an eighth of the height
    at ``j-2``).
  * Below the baseline. A judged index ``j`` has ``y[j] < -40*PU_THR``,
    more than 5/8 of the threshold below the baseline.
  * Fall to the baseline. Two consecutive judged indices ``j-1`` and ``j``
    have ``8*(x[j-1] - x[j]) > 5*PU_THR`` and ``y[j] < 32*PU_THR``, a fall
    of more than 5/8 of the threshold onto less than half of it above the
    baseline.
  * Rise between flats. Two consecutive indices ``j-1`` and ``j`` have
    ``8*(x[j] - x[j-1]) > 5*PU_THR``, and both the eight indices ``j-8``
    to ``j-1`` and the sixteen indices ``j`` to ``j+15`` are flat.
  * Odd fall. The indices ``j-5`` to ``j+4`` are judged. Of the steps
    ``d[k] = x[k] - x[k-1]``, the eight around ``d[j]`` (``d[j-4]`` to
    ``d[j-1]`` and ``d[j+1]`` to ``d[j+4]``) have a range
    ``max(d) - min(d)`` of less than half the threshold, and
    ``8*d[j]`` is less than their sum minus ``5*PU_THR``. The step at ``j``
    falls more than 5/8 of the threshold below the mean slope around it.
  * Offset before the pulse. The indices ``t - 7``, ``t - 6`` and ``t - 5``
    are flat, and the sum of their ``y`` is more than ``72*PU_THR`` or less
    than ``-72*PU_THR`` (their mean lies more than 3/8 of the threshold off
    the baseline).

  Each of them gives reason STUCK at close like the rules above and sets no
  bit of ``CH_LANE_STATUS``. A recovered event judges them over the indices
  of its span before the cut, like the range and step rules, so that its
  span ends at the index before the cut.

  The rules rest on the shape of a scintillator pulse. Its slow decay falls
  through every block of ``2^i`` codes on the way back to the baseline, so a
  bit that stays at one value to the end of the span while the signal spans
  more than two blocks is stuck. While a bit is stuck over a falling tail,
  the lane jumps against the trend where the true signal crosses into a
  block of the other value, which gives the sawtooth. Its steps are the
  bit's weight plus or minus the tail's own fall in one sample, so the band
  is wide. A bit stuck at 0 gives the fall first, a bit stuck at 1 the rise
  first, and a bit that sticks while the true sample already has its value
  shows only the later step of the pair, so either order counts. A clean
  tail rises only by noise, and a rise of more than ``2^(i-1)`` is at least
  16 LSB at a ``PU_THR`` of 40, over five times the rms noise of the use
  cases. It must also meet a step of the other sign while the bit holds,
  and a clean tail falls that fast only on its steep part, where the bit
  changes again within a sample or two. A rise that comes first must turn
  the signal back up, which keeps the pulse's own leading edge out. A pulse
  falls by about 30% of its height per sample at most, and it never comes
  back to its old level one sample after a step, while a bit that comes
  free drops the lane by its whole weight and a bit stuck at 1 over noise
  at its edge gives a one-sample spike of nearly its weight. The pile-up
  threshold keeps noise out of the sudden fall, and the spike threshold of
  25 LSB at a ``PU_THR`` of 40 is again about eight times the noise.

  The flat top looks at the level rather than the steps. Even the slow
  decay of a scintillator pulse (40 samples in the use cases) loses 16% of
  its height over seven samples. At sixteen times a ``PU_THR`` of 40 that is
  102 LSB or more, against the 10 LSB the rule allows, so a clean pulse never
  holds a flat top. Pile-up on a tail can bring the level back to where it
  was seven samples before, but not keep the samples between within 10 LSB
  of it. A high bit that sticks at 1 on a quiet lane lifts it by the bit's
  weight, which arms an event on a flat shelf.

  The five rules from the offset start to the concave fall catch a bit
  whose steps the pulse hides by what it leaves on the quiet parts of the span. With a ``PU_THR`` of 40
  a flat group stays within 20 LSB, which four or eight samples of 3 LSB
  rms noise almost never exceed. A bit that comes free on the pulse's
  leading edge leaves the samples before the pulse one weight away from
  the baseline that the restorer took before the bit stuck. A shelf holds
  still after its step, where a pulse falls fast after its rise. A
  bit that sticks or comes free on the quiet tail moves the level by its
  weight between two flats, and one that sticks at the edge of its block
  lifts or sinks single noise samples. The rounded top of a small pulse
  can stay within 20 LSB for four samples and then fall by 25 LSB, but not
  for eight, and a clean tail never falls that fast where it is flat. A
  pulse whose peak stands 15 LSB above the flat before
  it falls by more than 20 LSB over the four samples after it, and after
  the third sample past its peak a pulse's fall only slows down, so its
  second difference stays above minus the threshold by about five times its
  noise. A sample that a stuck bit lifts or sinks in the first fall breaks
  that, and so does the top of a pulse that a shelf lifts. Pile-up also
  meets these rules now and then (a small pulse before the trigger shifts
  the start, and a pulse on the first fall makes it concave), but such an
  event almost always has PU_PRE or PU_IN as well, or a second pulse in
  its span.

  The six rules that follow the concave fall look at the same places with
  the noise averaged out or with the pulse's own bend taken away. A
  scintillator pulse never goes below the baseline, and it never falls by
  more than 25 LSB onto less than 20 LSB above it, because it loses at most
  about 30% of its height per sample. A stretch that a bit sinks on the
  quiet lane, or the end of one that it lifts, does both. A rise of 25 LSB
  from a flat eight onto a flat sixteen is a lifted level, because a pulse
  large enough to rise that far falls by more than 20 LSB within sixteen
  samples. On a sloping tail the steps on either side of a stretch that a
  bit lifts or sinks keep the tail's slope, and the step into or out of it
  stands one weight off that slope. Three to eight lifted samples between
  flat fours are told from a small pulse by the four after, which a pulse
  leaves above the four before. From the third sample after its peak the
  fourth difference of a clean pulse stays small against its height (under
  40 LSB at 3,000 LSB, and under 7% of the height even for pulses of 12,000
  LSB with a 3-sample decay), and noise of 3 LSB rms gives it 25 LSB rms,
  while one sample that a stuck bit lifts or sinks among unchanged
  neighbours on the fall moves it by six times the bit's weight. The three
  samples just before the pulse read the lane as it stood when the pulse
  began, so a level that a bit lifted or sank there stands one weight off
  the baseline even when the first samples of the span are clean. Their
  mean must stand 3/8 of the threshold off, because a baseline that has
  taken in a little of a tail can already stand 8 LSB above the lane.

  What the rules cannot see is a bit whose stuck value differs from the
  true one only on samples of the pulse's rise and top (from its first
  rising sample to two samples past its largest), or on samples of its
  steep fall where the pulse's own bend exceeds the bit's weight, or on the
  last sample of the span alone. A clean pulse of slightly other start,
  height or decay, or one that starts at the span's end, gives the same
  samples within the noise, so no rule over the samples of one span tells
  them apart without calling clean pulses stuck. Such an event keeps the
  class of its pulse and no reason. The rules also rest on pulses whose
  fast part carries most of their height and on a restorer that keeps
  tails out. A small pulse with a single slow decay (tens of samples) holds
  still after its rise and meets the shelf. A baseline that has taken in
  the tail of an earlier pulse stands above the lane once the tail has gone,
  so the samples before the next pulse meet the offset start or the offset
  before the pulse, and a quiet stretch can lie more than 5/8 of the
  threshold below it. A trigger on the tail of an earlier pulse also leaves
  the samples before it off the baseline. Such events are STUCK although no
  bit is. The restorer's hold after each tail keeps this out of the use
  cases (a holdoff of 300 samples).

  For example, with ``PU_THR`` of 40 LSB and a lane at 161 LSB, bit 5 sticks
  at 1 inside a span. A noise sample that truly reads 158 arrives as 190,
  between samples of 162 and 163. Both neighbours lie within 20 LSB of the
  baseline and 190 stands 28 and 27 LSB above them, more than 25, so the
  event is STUCK. With bit 11 stuck at 1 the same lane reads 2,209 LSB, which
  arms an event of its own. When the bit comes free inside that event's span
  the lane falls by 2,048 in one sample, more than 40 and more than half of
  the 2,048 LSB it stood above the frozen baseline, so that event is STUCK
  too. When bit 6 sticks at 1 at ``t + 30`` under the tail of a neutron
  and stays stuck, the samples from ``t + 30`` on keep bit 6 set while the
  tail falls from about 600 to 225 LSB, a range of more than 128, so bit 6 is
  stuck although it changed earlier in the span. And when bit 5 sticks at 0
  for a while under a tail that falls from 230 to 150 LSB, the true samples
  191 and 160 lose 32. A true step from 192 to 191 arrives as a fall from
  192 to 159, and one from 160 to 159 as a rise from 128 to 159. Both steps
  lie between 16 and 48 and bit 5 is 0 on every sample between them, so bit
  5 is stuck.

  As an example of the flat top, take ``PU_THR`` of 40 LSB and bit 10
  stuck at 1 from ``t - 2`` on a quiet lane at 149 LSB. The lane steps up to
  about 1,173 LSB and arms an event, and its samples from ``t - 2`` to
  ``t + 5`` read 1,173, 1,178, 1,174, 1,181, 1,171, 1,174, 1,172 and 1,172.
  All eight stand more than 640 LSB above the baseline, and each of the
  first seven lies within 9 LSB of the last, 1,172, which is less than 10,
  so the event is STUCK.

  Four more examples, each with ``PU_THR`` of 40 LSB. Bit 9 sticks at 1
  from ``t - 2`` on a quiet lane at 172 LSB, so the lane reads about 684 LSB
  and arms an event, and a gamma pulse starts at ``t + 27`` on the shelf.
  The lane steps from the baseline onto the shelf at ``t - 2``, and the
  eight samples from there stay within 20 LSB of each other more than 40 LSB
  above the baseline, so the shelf rule makes the event STUCK, although the
  bit comes free under the pulse where nothing shows. Bit 5
  sticks at 1 on a lane at 264 LSB and comes free at ``t + 6`` inside a
  pulse's fall, so the samples from ``t - 8`` to ``t - 5`` read about 296
  against a baseline of 264. They are flat and their mean stands 32 LSB
  above the baseline, more than 10, so the offset start makes the event
  STUCK. Bit 5 sticks at 0 from ``t + 20`` to ``t + 41`` under a neutron's
  tail on a lane at 286 LSB. The lane reads 394, 388, 414 at ``t + 20`` to
  ``t + 22`` and 384, 350 at ``t + 32`` and ``t + 33``, with bit 5 at 0
  throughout. The rise of 26 from 388, which lies below 394 and 102 LSB
  above the baseline, comes first, and the fall of 34 follows, so bit 5 is
  stuck. And bit 5 sticks at 1 late in the tail of a pulse on a lane at 164
  LSB, so that a single noise sample that truly reads 159 arrives as 191
  between samples of 169 and 166. The four samples on each side lie within
  20 LSB of each other and at most 172, so 191 exceeds all of them by more
  than 15 LSB, and the spike between flats makes the event STUCK.

  Three examples of the rules that follow the concave fall, again with
  ``PU_THR`` of 40 LSB. Bit 7 sticks at 0 from ``t - 38`` to ``t - 6`` on a
  quiet lane at 142 LSB whose baseline stands at 143.3 LSB, so the span's
  first three samples read 14, 13 and 15 before a gamma pulse. They lie
  more than 25 LSB below the baseline, so the event is STUCK. Bit 5 sticks
  at 1 from ``t + 87`` to ``t + 128`` under a neutron's tail on a lane at
  151 LSB. The samples from ``t + 83`` to ``t + 94`` read 198, 204, 192,
  196, then 230, 228, 224, 227, then 190, 185, 187, 181. Both fours around
  the middle four are flat, every middle sample exceeds 204 by more than 15
  LSB, and the four after reach no higher than 204, so the spike between
  flats makes the event STUCK. And bit 5 sticks at 1 from ``t - 13`` to
  ``t + 6`` on a lane at 120 LSB, whose level has the bit set, under a
  gamma pulse whose largest sample is at ``t - 1``. The samples from
  ``t + 2`` to ``t + 6`` read 701, 616, 510, 486 and 436, where only 510 is
  true. The fourth difference at ``t + 4`` is
  ``701 - 4*616 + 6*510 - 4*486 + 436 = -211``. Its magnitude exceeds 160
  and an eighth of the 581 LSB that ``t + 2`` stands above the baseline, so
  the kink makes the event STUCK.

  For the bits that the lane noise moves at random there is one more test
  over the event, the hold window. ``NOISE_BITS``
  (``CH_FAULT[25:24]``) of the set latched at the trigger gives how many low
  bits it judges, and 0 turns it off. The window ending at index ``m`` is the
  32 indices ``m - 31`` to ``m``, and it counts only when each of them has
  ``v = 1`` and its over-range bit clear. Bit ``i`` (0 to ``NOISE_BITS - 1``)
  is stuck for the event when some counting window that ends at an index from
  ``t + S`` to ``t + E + 31`` keeps bit ``i`` of ``x`` at one value while the
  bits above it (``i + 1`` to 13) differ between two consecutive indices of
  the window. ``S`` and ``E`` are the smallest start and the largest end
  offset of the enabled gates and, when the event's fit is on, its fit window
  (those of the span), so a window may begin before the span and
  before the trigger, and may end up to 31 indices after the span. Indices
  before 0 do not exist, so no window ends before index 31. The windows
  themselves depend on no setting. A bit found this way gives reason STUCK at
  close like the rules above, sets no bit of ``CH_LANE_STATUS``, and does not
  depend on ``STUCK_WINDOW`` or ``PU_THR``. An event with no enabled gate gets
  no verdict from it. Every event closes more than 31 cycles after sample
  ``t + E`` is taken at the port, so the window costs no wait: the class of an
  event waits for the same verdicts whatever ``NOISE_BITS`` is.

  A working lane keeps a bit that its noise moves at random over 32 samples
  about once in ``2^31`` windows, and the change of a higher bit rules out a
  quiet lane that sits inside one block of codes. The test is only sound for
  bits whose weight is at most about twice the rms noise of the lane, so
  ``NOISE_BITS`` is 3 for the 3 LSB noise of the use cases and smaller on a
  quieter lane. For example, with bit 2 stuck at 0 on a lane at 100 LSB,
  samples that truly read 100 to 103 arrive as 96 to 99, so the lane reads
  mostly 96 to 99 and 104 to 107 and bit 3 changes every few samples. When
  the bit sticks at ``t + E - 2``, bit 2 changes inside the span, but the
  window from ``t + E - 2`` to ``t + E + 29`` keeps it at 0 while bit 3
  changes, so the event is STUCK.
* Over-range run. More than ``OVR_RUN_LIMIT`` consecutive valid over-range
  samples set ``CH_LANE_STATUS.OVR_FAULT`` (sticky). Invalid samples end a run, and runs carry on across commits. A run that passes
  the limit at sample ``n`` sets ``OVR_FAULT`` at edge ``n + 4``. A status clear
  at edge ``e`` clears what was set before ``e``, and a bit set at ``e`` stays
  set.
* Drift. At the trigger the event gets reason DRIFT when
  ``|B - BL_REF| > DRIFT_DIST`` (with ``DRIFT_DIST`` not 0), or when the
  baseline moved too fast: with ``dB`` the change of ``B`` over its last eight
  updates and ``L`` the length in samples of the span of the event's enabled
  gates (a fit window does not count here),
  ``floor(|dB| * L / 2^(k+3)) > DRIFT_SLOPE`` (with ``DRIFT_SLOPE`` not 0). Both
  terms use the ``B`` in effect for the trigger index ``t + 1``, and ``dB`` is
  that ``B`` minus the baseline that the eighth-latest update replaced. The
  slope term needs eight updates made at or after the index of the last commit
  (or reset) and is off before that. ``L`` is 0 when no gate is enabled.
  ``B``, ``BL_REF``, ``DRIFT_DIST`` and ``DRIFT_SLOPE`` are all in 1/64 LSB.
  ``B`` is captured at every index at which ``CTRL.RUN`` rises, and when
  ``CH_BL_REF[31]`` is set the last captured value (0 if ``RUN`` has not risen
  since reset) is the reference instead of the programmed ``BL_REF``.

Any ``STUCK`` or ``OVR_FAULT`` status bit sets ``IRQ_STATUS.LANE_FAULT`` while
it is set.

Pile-up inspector
~~~~~~~~~~~~~~~~~

The pile-up inspector looks for other pulses around each event and checks that
the signal has come back to the frozen baseline after the event's last gate. It
works on ``y[n]`` with the pile-up threshold ``T = 64*PU_THR``, where
``PU_THR`` is ``CH_PILEUP[29:16]`` in LSB. Its windows are placed around the
span ``[t + S, t + E]`` of section Close-time flags, where ``S`` is the
smallest start and ``E`` the largest end offset of the enabled gates and the
fit window.

**Edges and peaks.** Each channel has one edge detector, which runs on every
index, inside and outside events. It is either rising, following a maximum, or
falling, following a minimum, and it holds a reference level ``r``. After reset
it is falling with ``r = 0``. At each index ``n`` with ``v[n] = 1``:

* falling: when ``y[n] >= r + T`` there is an edge at ``n``, the detector
  becomes rising and ``r = y[n]``. Otherwise ``r = max(0, min(r, y[n]))``.
* rising: when ``y[n] <= r - T`` there is a peak at ``n``, the detector
  becomes falling and ``r = max(0, y[n])``. Otherwise ``r = max(r, y[n])``.

An index with ``v[n] = 0`` changes nothing and has neither edge nor peak. With
``PU_THR = 0`` the detector stays falling with ``r = 0`` and finds nothing. It
uses the ``PU_THR`` of the channel's active set, and a set taken at index ``j``
reaches the detector at index ``j + 2``.

A pulse rising from the baseline therefore gives its edge at the first sample
at or above ``T``, and a pulse on the tail of another gives its edge once it
stands ``T`` above the lowest point of that tail since the first one's peak.
Because ``r`` stays at or above 0 while falling, the recovery from an undershoot
is not an edge. A pulse clipped at full scale holds the detector rising through
its flat top and gives one peak on its fall. Noise needs a swing of ``T`` to
give an edge, so ``T`` should stand well clear of it. With 3 LSB rms noise and
``PU_THR`` of 40 LSB, the value the top-level tests use for the arm
threshold, no single pulse gives a second edge, saturated pulses included
(``make test-pu_noise``).

**Windows.** Each event uses the ``PRE_WINDOW`` (``CH_PILEUP[7:0]``),
``POST_WINDOW`` (``CH_PILEUP[15:8]``), gates and ``SHIFT_LIMIT`` it latched at
its trigger, and whether its ``PU_THR`` was 0. A window of length 0 is empty.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Result
     - Indices
     - Set when
   * - PU_PRE
     - ``t + S - PRE_WINDOW`` to ``t + S - 1``
     - The detector finds an edge in the window.
   * - PU_IN
     - ``t + S`` to ``t + E``
     - The detector finds an edge at ``n`` in the window and a peak at some
       index from ``t + min(S, 0)`` to ``n - 1``.
   * - PU_POST
     - ``t + E + 1`` to ``t + E + POST_WINDOW``
     - The detector finds an edge in the window.
   * - SHIFT
     - ``t + E + 1`` to ``t + E + 16``, and two guard samples to ``t + E + 18``
     - Below.

The pre-gate window can reach 319 samples before the trigger. A peak before the
trigger only counts for PU_IN when it lies inside the span, so the event's own
pulse, whose edge comes before its peak, never sets PU_IN by itself. The
earliest gate has to open before the event's own edge, or that edge falls in
the pre-gate window.

**Baseline shift.** With ``M = floor(Q / 16)``, where ``Q`` is the sum of ``y``
over ``t + E + 1`` to ``t + E + 16``, ``M`` is the mean level after the last
gate minus the frozen baseline, in 1/64 LSB. The test abstains when any of
these holds:

* the ``PU_THR`` latched at the trigger is 0;
* one of the 16 samples is not valid;
* the detector finds a steep edge from ``t + E + 1`` to ``t + E + 18``.

An edge at ``n`` is steep when ``y[n-4] < r + T/2``, with ``r`` the
detector's reference level before its update at ``n`` and ``T`` the
threshold it uses at ``n``. ``y[n-4]`` is the conditioned sample four indices
earlier, which is 0 at an index with ``v = 0`` and at an index before the
reset. A pulse of the use cases rises within about a sample, so four samples
before its edge the signal still stands near ``r``. A baseline ramp of up to
about 1 LSB a sample needs 40 samples or more to climb a ``PU_THR`` of 40 LSB,
so four samples before its edge it already stands close to ``r + T``. Only the
shift test tells steep edges apart. PU_PRE, PU_IN, PU_POST and pile-up
recovery take every edge.

When the test abstains, the record field SHIFT reads ``0x8000`` and reason SHIFT
is clear. Otherwise SHIFT reads ``M`` clamped to -32767..32767, and reason SHIFT
is set when ``SHIFT_LIMIT`` is not 0 and ``M > SHIFT_LIMIT`` or
``M < -SHIFT_LIMIT``. A later pulse that gives a steep edge in the 18 samples
makes the test abstain, so it cannot turn a good event into a SHIFT reject.
Its edge is steep unless the signal under it still falls by ``T/2`` or more
over four samples. That happens on the fast fall of the event's own pulse, when
the last gate closes within a few decay times of it, and on the fall of a
pile-up pulse whose edge lies in the span. An event of the second kind
already has PU_IN set, and often gets SHIFT as well. The guard samples catch a
pulse that starts just before ``t + E + 16`` and reaches ``T`` a sample or two
later.

A ramp that gives its edge in the 18 samples does not make the test abstain,
and ``M`` then holds the ramp's level, which is at least about ``T/2`` at
slopes up to 1 LSB a sample. A pulse too small to give an edge can also move
``M``, by up to about ``T/2`` for the pulse shapes of the use cases. A
``SHIFT_LIMIT`` below ``32*PU_THR`` rejects such a ramp and may reject such a
pulse, and one above it keeps the pulse but may pass the ramp. ``M`` also holds
the event's own tail, so ``SHIFT_LIMIT`` has to stand above the tail of the
largest clean pulse at the end of the gate. For example, a 3000 LSB pulse with
a slow component of 25% and 40 samples stands about 5 LSB high 200 samples
after its trigger, so a 200-sample gate needs a limit of about 10 LSB for it.

An event with no enabled gate and no fit window has no span. Its PU_PRE, PU_IN, SHIFT and PU_POST
are clear and its SHIFT field reads ``0x8000``.

For example, with the total gate at [-8, 199], the other gates inside it and
``CH_PILEUP = 0x0028_4020`` (``PU_THR`` 40 LSB, post-gate window 64, pre-gate
window 32), an event with ``t = 1000`` has its pre-gate window at 960 to 991,
its span at 992 to 1199, its shift samples at 1200 to 1215 with guards at 1216
and 1217, and its post-gate window at 1200 to 1263.

**Timing.** PU_PRE and PU_IN are known at close. The SHIFT verdict is known 17
cycles after sample ``t + E`` is integrated, and PU_POST and the SHIFT field
``max(18, POST_WINDOW + 1)`` cycles after it. Every result is held until the
slot is released. The class waits for the SHIFT
verdict (section Evaluation).

**Reset and commit.** A reset puts the detector back to falling with ``r = 0``
and clears every window. An event open at the reset is lost with its slot
(section Reset), and no index before the reset holds an edge for a later event.
A commit taken while a slot is open does not change that slot's windows,
``SHIFT_LIMIT`` or ``PU_THR`` test. The detector itself follows the new
``PU_THR`` from index ``j + 2``, also inside the post-gate window of an open
slot. A channel takes a set only outside its events, so only pre-gate and
post-gate windows can see such a change.

Pile-up recovery
~~~~~~~~~~~~~~~~

At high gamma rates the commonest pile-up is a second pulse on the tail of the
first. With recovery enabled such an event is kept. From a cut just before the
second pulse, its samples are replaced by an exponential extrapolation of its
own tail, every feature is formed on that stream, and the event is classified
like any other and marked RECOVERED in its record. The second pulse stays dead
time, because the channel cannot arm inside an event. Recovery is off after
reset, and with ``RECOVER`` clear every event is judged as in the sections
above.

**Settings.** Each event uses the settings it latched at its trigger
(section Channel registers):

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Setting
     - Field
     - Meaning
   * - ``RECOVER``
     - ``CH_RECOVER[0]``
     - Recovery enabled.
   * - ``CUT_BACK``
     - ``CH_RECOVER[7:4]``
     - Samples from the edge back to the cut, 0 to 15.
   * - ``FIT_LOG2``
     - ``CH_RECOVER[10:8]``
     - Length of the level window ``L = 2^FIT_LOG2``, 0 to 4.
   * - ``RECOVER_MIN``
     - ``CH_RECOVER[25:16]``
     - Earliest cut as an offset from ``t``, 0 to 1023.
   * - ``RECOVER_MARGIN``
     - ``CH_RECOVER_MARGIN[13:0]``
     - Margin of the falling-tail test, in LSB.
   * - ``F0``, ``F1``
     - ``CH_RECOVER_FIT01[15:0]``, ``[31:16]``
     - First two fractions, unsigned, in units of 2^-16.
   * - ``F2``, ``R3``
     - ``CH_RECOVER_FIT23[15:0]``, ``[31:16]``
     - Third fraction and the decay over three samples, the same units.
   * - ``CHECK_MARGIN``
     - ``CH_RECOVER_CHECK[13:0]``
     - Margin of the decay test, in LSB. 0 turns the test off.
   * - ``R32``
     - ``CH_RECOVER_CHECK[31:16]``
     - Decay over 32 samples, unsigned, in units of 2^-16.

**Cut and level.** Let ``n`` be the first index of the event's span at which
the pile-up inspector finds a PU_IN edge, that is an edge in ``t + S`` to
``t + E`` with a peak in ``t + min(S, 0)`` to ``n - 1`` (section Pile-up
inspector). Let ``p`` be the last peak before ``n``, which is the peak that
qualifies it, and ``m`` the detector's reference ``r`` as it stands just
before the edge at ``n``, which is the lowest level since ``p`` and never
below 0. The cut is ``c = n - CUT_BACK`` and the level is

``A = floor((y[c-L] + ... + y[c-1]) / L)``

rounded towards minus infinity, so a negative level rounds down. The event is
recovered when all of these hold:

* ``RECOVER`` is set;
* ``c >= t + RECOVER_MIN``;
* ``p < c - L``, so the qualifying peak lies before the level window;
* every index from ``c - L`` to ``c - 1`` has ``v = 1``;
* ``A <= m + 64*RECOVER_MARGIN``, so the tail is still falling at the cut;
* when ``CHECK_MARGIN`` is not 0, the decay test below passes.

Otherwise the event has PU_IN as without recovery, and only the first edge
counts: a later edge in the span never starts a recovery. The falling-tail test
keeps a baseline ramp that starts after the trigger from being extrapolated.
Such a ramp gives an edge with no second pulse, and its level stands well above
the lowest point of the tail before it, while a real second pulse starts from a
level at or near that lowest point.

**Decay test.** A ramp that falls, or rises more slowly than the tail falls,
passes the falling-tail test, and so does a slow ramp that the drift test at
the trigger cannot see. Its level still carries the ramp, and the extrapolation
spreads that error over the rest of the span. The decay test compares the
level with the tail 32 samples earlier, where the ramp had added less or
nothing. The check level over the ``L`` samples that end 32 samples before the
level window is

``K = floor((y[c-L-32] + ... + y[c-33]) / L)``

rounded towards minus infinity like ``A``. With ``CHECK_MARGIN`` not 0, the
test passes when all of these hold:

* ``p < c - L - 32``, so the qualifying peak lies before the check window;
* every index from ``c - L - 32`` to ``c - 33`` has ``v = 1``;
* ``|A - floor(K * R32 / 2^16)| <= 64*CHECK_MARGIN``.

With ``CHECK_MARGIN`` 0 the test is off, and these three conditions do not
apply. On a clean tail that decays by ``r`` a sample towards the frozen
baseline, ``K * r^32`` is the level the window at the cut should read, so the
difference is noise. A baseline that moves by ``b`` between the two windows
adds about ``b`` to it, and an offset that was already there when the check
window was taken adds ``(1 - r^32)`` of itself. For the use-case pulses with
3 LSB noise and ``L`` 16 the difference has an rms of about 1 LSB, so a margin
of 4 LSB stands about four standard deviations clear of it. The fast component of the first
pulse must have died out before the check window, so ``RECOVER_MIN`` should be
at least ``L + 32`` plus a few fast decay times.

**Substitute.** From the cut on, the event's samples are

* ``z[c+j] = floor(A * Fj / 2^16)`` for ``j`` = 0, 1, 2;
* ``z[c+j] = floor(z[c+j-3] * R3 / 2^16)`` for ``j >= 3``;

again rounded towards minus infinity. Every feature of a recovered event (the
five integrals, peak, rise and tot) reads ``z[k]`` in place of ``y[k]`` at
every index ``k >= c``, whether or not ``v[k] = 1``. Indices before ``c`` are
read as usual. For a tail that decays by ``r`` a sample, software writes

``Fj = round(2^16 * r^(h+j))``, ``R3 = round(2^16 * r^3)`` and
``R32 = round(2^16 * r^32)``, clamped to 65535, with ``h = (L + 1)/2``

the distance from the centre of the level window to the cut. For example, a
40-sample decay (``r = exp(-1/40)``) with ``FIT_LOG2`` 3 gives ``h = 4.5``,
``F0 = 58563``, ``F1 = 57117``, ``F2 = 55707``, ``R3 = 60801`` and
``R32 = 29447``.

**Flags of a recovered event.** A recovered event has PU_IN clear and
RECOVERED set (record bit 236). Some of its close-time flags judge only the
indices of its span before ``c``, because the later samples are not used:

* GAP and OVERRANGE look at the span indices before ``c``;
* of the span's stuck verdict (section Input faults), the range rule, the
  higher-order rule and both step rules take only the span indices before
  ``c``, and a step pair ``j - 1``, ``j`` counts only when ``j < c``;
* the hold windows are unchanged. They still end anywhere from ``t + S`` to
  ``t + E + 31`` and read the raw samples wherever they lie, so a bit that
  sticks just before the cut is still seen.

Its SHIFT test abstains (field ``0x8000``, reason SHIFT clear), because the
samples after its last gate hold the second pulse. The lane windows, DRIFT,
PU_PRE, PU_POST, NONPOS and NEG_TAIL (on the features of ``z``), the forest,
the reorder buffer, the histograms, the rings and the rate counts treat it like
any other event. A recovered event closes at the same index and is classed
within the same latency as it would be without recovery.

For example, with ``PU_THR`` 40 LSB, the total gate at [-8, 199], ``CUT_BACK``
2, ``FIT_LOG2`` 3 and ``RECOVER_MIN`` 30, a gamma triggered at ``t = 1000``
whose tail reads 120 LSB at index 1089, falling to a lowest level of 103 LSB
at 1096, and a second pulse that stands 40 LSB above that level at
``n = 1100`` give ``c = 1098``. ``A`` is the mean of ``y[1090..1097]``, and
with a margin of 10 LSB the event is recovered when ``A`` is at most 113 LSB.
Its integrals then read ``z`` from index 1098 to 1199. With the decay test on,
the check window is 1058 to 1065, the qualifying peak must come before 1058,
and with ``R32 = 29447`` and a ``K`` of 250 LSB the level must lie within
``CHECK_MARGIN`` of 112.3 LSB (``floor(16000 * 29447 / 2^16) = 7189`` in 1/64
LSB).

Template fit
~~~~~~~~~~~~

The template fit is a second discriminant beside the integrals. Where charge
comparison sees a pulse through two or three sums, the fit uses every sample of
a window. It fits the pulse by least squares to the plane spanned by a gamma
template and a neutron template, and gives the forest four features: where the
pulse lies in that plane (``FIT_A`` and ``FIT_B``), its energy
(``FIT_ENERGY``) and how far it lies from the plane (``FIT_RESIDUAL``). A pulse
that fits neither shape, such as close pile-up, a distorted front or a bit
error, has a large residual and can be sent to a reject leaf. The fit is built
when ``ENABLE_FIT`` is 1 (section Build without the fit below). With ``FIT``
clear in every channel of both banks, as after reset, every event is judged as
in the sections above.

**Settings and weights.** The fit's settings belong to the forest's table
banks, because weights only make sense with the window they were made for and
with the trees that read them. Bank ``b`` holds for every channel ``c`` a fit
setting ``FIT_SETTING[b][c]`` (section Fit registers) with these fields:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Setting
     - Field
     - Meaning
   * - ``FIT_START``
     - ``[11:0]``
     - First sample of the window as an offset from ``t``, 12-bit two's
       complement, -64 to 1023.
   * - ``FIT_LEN``
     - ``[23:16]``
     - Samples in the window, 1 to 128.
   * - ``FIT``
     - ``[31]``
     - Fit enabled.

The window's last offset is ``FIT_END = FIT_START + FIT_LEN - 1``, at most
1023. Bank ``b`` also holds for every channel four phases of 128 weight words,
``W[b][c][p][i]`` with ``p`` 0 to 3 and ``i`` 0 to 127. A word holds two signed
16-bit weights, ``w1 = W[15:0]`` and ``w2 = W[31:16]``. An event uses the
setting and weights of its own channel in the bank it latched at its trigger
(section Bank use), so a swap changes the trees, the windows and the weights of
every channel at once, and every event is fitted and classified by one complete
table. The fit setting and weights are written under the rules of the tables
(section Load rules).

**Deriving the weights.** For each channel and each phase, software takes the
two templates sampled over the window, makes them orthonormal and writes them
scaled by 2^15. The templates are the detector's mean gamma pulse ``g(x)`` and
mean neutron pulse ``n(x)``, as functions of time ``x`` in samples after their
own CFD crossing, taken with the channel's fraction and delay. Phase ``p``
covers the events with ``FINE[5:4] = p``, whose crossing lies between
``t + 16p/64`` and ``t + (16p + 16)/64``, so its templates are sampled at the
centre of that range:

* ``G[i] = g(FIT_START + i - (2p + 1)/8)`` and ``N[i] = n(FIT_START + i - (2p + 1)/8)``
  for ``i`` = 0 to ``FIT_LEN - 1``;
* ``u1 = G / |G|``, the gamma template at unit norm;
* ``u2 = V / |V|`` with ``V = N - (N . u1) u1``, the neutron template with its
  ``u1`` part removed, at unit norm;
* ``w1[i] = round(2^15 u1[i])`` and ``w2[i] = round(2^15 u2[i])``, rounded to
  nearest with halves away from zero and clamped to -32768..32767.

Entries from ``FIT_LEN`` to 127 are not used. With this basis a gamma lies near
``FIT_B = 0`` and a neutron, whose tail holds more charge, on its positive side,
so a RATIO node of ``FIT_B`` against ``FIT_A`` with unsigned ``a`` and ``b``
can place the line between them. Nothing checks the weights: any signed values
are fitted as written.

For example, with ``FIT_LEN`` 4, ``G = (1, 2, 1, 0.5)`` and
``N = (1, 2, 1.5, 1)``, ``|G| = 2.5`` and ``u1 = (0.4, 0.8, 0.4, 0.2)``, so
``w1 = (13107, 26214, 13107, 6554)``. ``N . u1 = 2.8`` and
``V = (-0.12, -0.24, 0.38, 0.44)`` with ``|V| = 0.6403``, so
``w2 = (-6141, -12282, 19447, 22517)``.

**Window.** With ``FIT`` set in the setting an event latched, and that bank
valid, the window ``t + FIT_START`` to ``t + FIT_END`` is part of the event:

* it is part of the span (section Close-time flags), so GAP, OVERRANGE, the
  span's stuck verdict and PU_IN judge it like a gate, and the pile-up
  inspector's ``S`` and ``E`` include it;
* ``FIT_END + 24`` counts as an end offset in ``Emax`` (section Events and
  live time) and ``Eclose`` (section Gates and features). The 24 samples give
  the fit the time to finish its features before the event closes, so that
  events still close in the order of ``t + Eclose`` and every feature is final
  at close. They are not part of the span.

**Features.** The phase is ``p = FINE[5:4]``. Over the window, on the stream
the integrators read (``y``, or for a recovered event ``z`` from its cut on,
section Pile-up recovery), with ``k = t + FIT_START + i``:

* ``C1 = sum(y[k] * w1[p][i])`` and ``C2 = sum(y[k] * w2[p][i])`` over
  ``i`` = 0 to ``FIT_LEN - 1``, exact signed values (``|C| < 2^42``);
* ``E = sum(y[k]^2)``, exact (``E < 2^47``).

``C1^2 + C2^2`` over 2^30 is the energy of the pulse's projection on the
plane, so the residual is ``E - (C1^2 + C2^2) / 2^30``. It is formed from
``C1`` and ``C2`` shortened by one shift per event. ``s`` is the smallest value
0 or above for which both ``floor(C1 / 2^s)`` and ``floor(C2 / 2^s)`` lie in
-2^25..2^25 - 1, and with ``c1 = floor(C1 / 2^s)``, ``c2 = floor(C2 / 2^s)``
and ``Q = c1^2 + c2^2``:

``R = E - floor(Q * 2^(2s) / 2^30)``

All rounding is towards minus infinity. The shortening costs at most about
2^-23 of ``E`` for a pulse in the plane, and for a pulse of 6,000 LSB it stays
below a quarter of the noise energy of a 64-sample window at 3 LSB rms noise.
The four features, each a signed 32-bit value, are:

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Index
     - Feature
     - Value
   * - 8
     - ``FIT_A``
     - ``floor(C1 / 2^8)``, clamped to -2^31..2^31 - 1.
   * - 9
     - ``FIT_B``
     - ``floor(C2 / 2^8)``, clamped the same way.
   * - 10
     - ``FIT_ENERGY``
     - ``floor(E / 2^16)``, clamped to 2^31 - 1.
   * - 11
     - ``FIT_RESIDUAL``
     - ``floor(R / 2^16)``, clamped to -2^31..2^31 - 1.

A pulse in the plane with weights made as above never reaches a clamp, because
``|C| <= 2^15 |y|`` and ``|y| < 2^23.5`` over 128 samples. ``R`` is
negative only where the weights are not orthonormal or through rounding.
``FIT_ENERGY`` and ``FIT_RESIDUAL`` have the same scale, so a RATIO node of
``FIT_RESIDUAL`` against ``FIT_ENERGY`` tests the share of the energy that lies
off the plane. With ``FIT`` clear, or when the latched bank is not valid (only
before the first SWAP after reset), all four features are 0.

Continuing the example, a pulse of 100 LSB shaped as ``N`` gives
``y = (6400, 12800, 9600, 6400)`` and ``C1 = 587,196,800``,
``C2 = 134,288,000`` and ``E = 337,920,000``. Then ``FIT_A = 2,293,737``,
``FIT_B = 524,562`` and ``FIT_ENERGY = 5,156``. ``C1`` needs ``s = 5``, so
``c1 = 18,349,900``, ``c2 = 4,196,500``, ``R = 5,112`` (the rounding of the
weights) and ``FIT_RESIDUAL = 0``.

**Timing.** ``FIT_A``, ``FIT_B`` and ``FIT_ENERGY`` are final at most 8 cycles,
and ``FIT_RESIDUAL`` at most 24 cycles, after the window's last sample is
integrated, and all four at close at the latest. With ``FIT`` clear they are
final at close at the latest. A node on a fit feature fires as soon as the
feature is final (section Evaluation). A fit window that ends at least 24
samples before the last gate therefore costs no class latency.

**Record select.** With ``CH_CTRL.FIT_RECORD`` set in the set an event latched
at its trigger, its record carries ``FIT_A`` in the SHORT field and ``FIT_B``
in the TAIL field, and sets record bit 237 (FIT_RECORD), so the host can tell
which values a record holds around a commit. The PSD map bins the record's TAIL
field against TOTAL whichever it holds.

**Build without the fit.** With ``ENABLE_FIT = 0`` no fit logic or weight
memory is built. Features 8 to 11 read 0 for every event, so a THRESHOLD node
on one of them tests ``0 >= T`` and a RATIO node with one of them as ``Y`` ends
in a reject leaf. ``CH_CTRL.FIT_RECORD`` reads 0 and ignores writes, the fit
region answers PSLVERR, CLEAR runs no walk and VALIDATE has no fit condition
(section Load rules).

Late fields
~~~~~~~~~~~

After close, a slot still waits for its late fields: PU_POST and the SHIFT
field of the pile-up inspector, the coincidence multiplicity and veto, and the
waveform-capture bit. They are written into the record and never change the
class. A unit that is left out of the build reports its late fields as ready
with no flag, so multiplicity reads 0 without coincidence.

A slot is freed once its event has been admitted or dropped at the reorder
buffer and its class and every late field are known. Let ``A`` be the edge at
which the event is admitted or dropped (``ROB_STATUS`` counts an admitted event
from that edge) and ``K`` the edge at which the last of its class and its late
fields becomes known. The slot is then freed at edge ``F = max(A + 4, K + 5)``,
and the arm sees it free from index ``F - 2`` (section Arm). For example, an
event admitted at edge 5,000 whose PU_POST is known last, at edge 5,200, frees
its slot at edge 5,205, and its channel can arm on that slot again from index
5,203.

At most one slot is freed an edge. Slot ``s`` (0 or 1) of channel ``c`` is
slot number ``2c + s``, and a trigger takes slot 0 of its channel when it is
free. When several slots are due at an edge, the one freed is the first due
slot above the slot freed last, wrapping from 31 to 0 (from slot 0 after
reset). The others wait, and the same rule picks one of them at each following
edge, so a slot waits behind at most 31 others.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

Every channel register of section Channel registers is a shadow. Writing it
changes nothing until software writes ``COMMIT``. Each channel then takes the
whole shadow set at its next index that is outside any event, has no arm
pending, and is not one of the indices ``t + 2`` to ``t + 8`` of a trigger
``t``. For a ``COMMIT`` write that completes at edge ``w`` that is the first
such index ``j >= w + 1``. The last rule matters only when
``max(HOLDOFF, Emax + 65)`` is at most 7. It keeps the new set away from the
integrators until the trigger has reached them, so every event uses the one
set in effect from its arm through index ``t + 8``. The new set applies to index ``j`` and later, and the
restorer's ``S`` and ``N`` restart before the candidate of index ``j``
(sample ``j - 16``) is considered. The channel does not arm at ``j``, ``j + 1``
or ``j + 2``, and these indices are dead, because the CFD signal up to index
``j + 1`` is still formed with the old fraction and delay. A shadow write that
completes at edge ``j + 2`` or earlier is part of the set taken at index
``j``. That is the index after the current event at the latest (after
``t + 8`` when the event ends sooner), before the channel can arm again, even
while its slots are still held. Open slots keep what they
latched at their trigger. ``COMMIT`` reads back the channels that have not yet
taken the set. A shadow written after ``COMMIT`` and before the channel takes the
set is taken with it. A ``COMMIT`` that completes at edge ``j + 2`` or earlier
while the channel is pending is served by the take at ``j``, as its shadow
writes are. One that completes at edge ``j + 3``, in the cycle of the take,
leaves the channel pending, so it takes the set again at its next idle index
from ``j + 4`` on.

Classification
--------------

Tables
~~~~~~

The forest has two table banks. A bank holds a tree count (1 to 8), a NEUTRON
threshold and a GAMMA threshold, and for each tree 31 node words (index 0 is the
root). A node word is 64 bits:

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - ``[63:62]``
     - TYPE
     - 0 THRESHOLD (``X >= T``), 1 RATIO (``a*X >= b*Y``), 2 LEAF (the tree is
       a single leaf, given by TRUE), 3 refused.
   * - ``[61:59]``
     - X
     - Feature index of X, bits 2 to 0.
   * - ``[58:56]``
     - Y
     - Feature index of Y (RATIO only), bits 2 to 0.
   * - ``[55]``
     - X3
     - Feature index of X, bit 3.
   * - ``[54]``
     - Y3
     - Feature index of Y, bit 3.
   * - ``[53:52]``
     - reserved
     - Written as 0, ignored.
   * - ``[51:42]``
     - TRUE
     - Child taken when the test holds.
   * - ``[41:32]``
     - FALSE
     - Child taken when the test fails.
   * - ``[31:0]``
     - T, or a and b
     - THRESHOLD: ``T``, signed 32 bits. RATIO: ``a`` in ``[31:16]`` and ``b``
       in ``[15:0]``, both unsigned.

A feature index is 0 to 11, so X is ``{[55], [61:59]}`` and Y is
``{[54], [58:56]}``. Indices 8 to 11 are the fit features (section Template
fit). A word written as 0 in bits 55 and 54 names the same features as before
the fit was added.

A child field is ``{kind[9:8], payload[7:0]}``. Kind 0 is a node whose index is
``payload[4:0]``; kind 1 is a leaf whose score is ``payload`` as a signed 8-bit
value; kind 2 is a reject leaf; kind 3 is refused.

Load rules
~~~~~~~~~~

A bank is either valid or loading. A valid bank can be made active by a swap;
a loading bank cannot. Each bank keeps a written mask and a referenced mask of
its nodes, and a failed flag. Both masks and the flag clear at reset and on a
CLEAR command. CLEAR also makes a valid bank loading. After reset both banks are loading with empty masks, so neither
can be made active until it is loaded and validated.

A node is written by a write to its low word and then to its high word; the
high-word write stores the 64-bit node and returns the outcome. Writes to a
tree count or threshold store at once. A table write (node, count or
threshold) is refused with PSLVERR and changes nothing when:

* the bank is the active bank;
* any slot holds the bank (section Bank use);
* the node index is 31;
* TYPE is 3, or a child kind is 3;
* a node child of a THRESHOLD or RATIO word has an index not greater than
  the node's own, or above 30;
* the TRUE child of a LEAF word is a node (kind 0);
* X of a THRESHOLD or RATIO word, or Y of a RATIO word, is a feature index
  above 11;
* a tree count is 0 or above 8.

A refused write to a bank that is not active and not held sets the bank's failed
flag. An accepted write to a valid bank makes it loading. An accepted node write
sets the node in the written mask and its node children, which lie in the same
tree, in the referenced mask (the referenced mask only grows until CLEAR).

One low-word register serves the whole table, and an accepted low-word write
counts as a table write, so it makes a valid bank loading. VALIDATE is refused
while the tree count is 0, its reset value. VALIDATE makes a loading bank valid
when its failed flag is clear and, for every
tree below the tree count, its root and every node that a written node of that
tree references are written. Trees at or above the count are not checked. A
VALIDATE of a bank that is already valid is judged by the same
conditions, and the bank stays valid when it is accepted. Otherwise VALIDATE is refused with PSLVERR and the bank keeps its state (a
valid bank whose failed flag was set by a refused write stays valid, because
that write changed nothing).
A CLEAR or VALIDATE of the active bank or a held bank is refused.

**Fit tables.** In a build with the fit, a write of a fit setting or a weight
word (section Fit registers) is a table write of its bank too. It is refused
with PSLVERR and changes nothing when the bank is active or held, and a fit
setting write is also refused when:

* ``FIT_START`` lies outside -64..1023 (the 12-bit values ``0x400`` to
  ``0xFBF``) or ``FIT_LEN`` is above 128;
* ``FIT`` is set and ``FIT_LEN`` is 0 or ``FIT_END`` is above 1023.

Like a refused node write, a refused fit write to a bank that is neither
active nor held sets the bank's failed flag, and an accepted one makes a
valid bank loading. A broadcast write is one write for all sixteen channels,
accepted or refused as a whole. Reads of fit settings are never refused and
wait only for a CLEAR walk (below). A read of a weight word of the active or a held bank waits for a
cycle in which that channel's fit does not read the same memory, which is at
most 160 cycles, because a channel reads its weights only during a window and
two windows of a channel never touch.

RAM is not reset, so the weights of a bank are unknown until they are written
or cleared. CLEAR of a bank also sets every channel's fit setting of the bank
to 0, at once, and zeroes the bank's weights in every channel, by a walk of
256 cycles. For a CLEAR whose write completes at edge ``w`` the walk writes at
edges ``w + 1`` to ``w + 256``. A read of ``TREE_STATUS`` that completes at one
of those edges shows ``WALK`` set, and one that completes at edge ``w + 257`` or
later shows the bank's ``CLEARED`` bit set, which stays set until reset. A fit
setting or weight access of either bank, a VALIDATE or a CLEAR that would
complete during the walk waits and completes at edge ``w + 257`` or later,
decided as usual then. Tree node, count and threshold accesses, SWAP and the
other registers do not wait.

VALIDATE of a bank in which any channel has ``FIT`` set is refused until a CLEAR
of that bank has completed since reset (``CLEARED`` set), so that no event is
fitted with weights from before the reset. A bank whose fit settings all have
``FIT`` clear validates as before, whatever its weights, because its events do
not read them.

Bank use
~~~~~~~~

SWAP makes the other bank active. It is refused with PSLVERR when that bank is
not valid. A slot latches the active bank at its trigger and holds it until the
slot is freed. The edge of a trigger is the edge at which sample ``t + 1``,
the first sample after the crossing, was taken. A swap whose write completes at
edge ``w`` applies to triggers from edge ``w + 1``; a trigger at edge ``w``
latches the old bank. Because the trigger pipeline decides a few cycles after
that edge, the old bank also counts as held for 32 cycles after the swap. The old bank
stays held while any slot holds it and can be written once none does.

The fit setting and weights of the slot's channel in the latched bank (section
Template fit) are latched with it, so the event's window, span, ``Eclose`` and
end come from that bank, and the setting cannot change under an open event.

Evaluation
~~~~~~~~~~

Each tree of the slot's bank, from 0 to count - 1, is traversed from node 0.
A THRESHOLD node tests ``X >= T`` on signed 32-bit values. A RATIO node ends its
tree in a reject leaf when ``Y <= 0``, and otherwise tests ``a*X >= b*Y``
exactly (signed 49-bit products). The chosen child is followed. A tree ends at a
leaf or a reject leaf. A tree that would take a sixth test ends in a reject leaf
and counts a table fault (reason TABLE and ``TREE_FAULTS``, one per tree,
saturating). A tree of an event that a close-time reason cancels (section Close-time flags)
counts its fault only when it took the sixth test before the cancel. That
depends on the evaluators' schedule, so ``TREE_FAULTS`` may or may not include
such a tree, and a count read back lies between the faults of the trees of
uncancelled events and that number plus the sixth tests the cancelled events'
trees would take on their final features. A LEAF word ends the
tree with its TRUE child (a leaf or a reject leaf) without a test; its FALSE
field is ignored and not checked. A RATIO node that ends in a reject leaf
because ``Y <= 0`` counts as a test. A tree visits at most five node words, a
LEAF word included, so following a node child from the fifth word visited is
the sixth test.

Any reject leaf makes the event REJECT with reason FOREST. An event whose
latched bank is not valid (only possible before the first SWAP after reset)
is not evaluated and is REJECT with reasons FOREST and TABLE. Otherwise the sum
``S`` of the leaf scores of all trees decides: ``S >= NEUTRON_THR`` is NEUTRON,
else ``S <= GAMMA_THR`` is GAMMA, else AMBIGUOUS. The thresholds are signed
16-bit values.

Nodes fire as soon as their features are final, so the class is usually known a
few passes after close. With ``k`` tests after close on the longest path, an
event alone is classed ``7 + 5k`` cycles after its last gate ends: 12, 17, 22,
27 and 32 cycles for ``k`` = 1 to 5. Events that close together share the four
evaluators, and each eight-tree event puts two contexts on every evaluator.
With ``c`` eight-tree events closing in the same cycle and every feature final
at close, the class is known ``8 + 2c + 5(k-1)*ceil(2c/5)`` cycles after close:

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Closes
     - k = 1
     - k = 2
     - k = 3
     - k = 4
     - k = 5
   * - 1
     - 10
     - 15
     - 20
     - 25
     - 30
   * - 2
     - 12
     - 17
     - 22
     - 27
     - 32
   * - 4
     - 16
     - 26
     - 36
     - 46
     - 56
   * - 7
     - 22
     - 37
     - 52
     - 67
     - 82
   * - 8
     - 24
     - 44
     - 64
     - 84
     - 104

The close comes five cycles after the last gate's final sample is integrated,
and the integrals are final one cycle after it, so nodes on them fire up to four
cycles before close. The use-case forest keeps ``k <= 2``.

The class also waits for the SHIFT verdict (section Pile-up inspector). It is
known 17 cycles after the span's last sample is integrated, which is 12 cycles
after close when the peak window ends inside the span. That raises the figure
for an event alone with ``k = 1`` to 17 cycles and the table entry for one close
with ``k = 1`` to 12, and leaves the other entries as they are.

With the fit on, ``Elast`` below is the largest of the gate and peak window
ends and ``FIT_END``. When the window ends at least 24 samples before the last
gate, the fit features are final before close and the figures above stand.
When it ends later, the event closes 29 cycles after its window's last sample
is integrated, and ``FIT_RESIDUAL`` is final by 24 cycles after it. An event
alone with ``r`` tests after ``FIT_RESIDUAL`` final on its longest path is then
classed at most ``29 + 5r`` cycles after the window's last sample, 39 cycles for
``r = 2``, so a forest that keeps its residual tests in a tree of their own,
with at most two tests after the residual, stays within 40 cycles.

``CLASS_LATENCY_MAX`` reports the largest latency seen, counted from the cycle
the event's last sample ``t + Elast`` is integrated to the cycle the class is
known. ``Elast`` is the largest end offset of the enabled gates, the enabled
peak window and, when the fit is on, the fit window (``FIT_END``, without the
24 samples of ``Eclose``); without the fit ``Elast = Eclose``.
Every event counts, including events dropped at the reorder buffer. A class
already known when the last gate ends counts 0. A write discards the latencies
of classes known up to and including the cycle of the write.

Class
~~~~~

The class is 0 GAMMA, 1 NEUTRON, 2 AMBIGUOUS or 3 REJECT. An event with any
reason bit set is REJECT. Otherwise the forest's class stands. The class is
fixed within 40 cycles of the last gate end for the use-case forest and never
changes afterwards.

Coincidence
-----------

The coincidence unit tells each event how many detector cells fired together
with it and whether a muon paddle fired nearby. It works on the triggers of
all sixteen channels. Every channel has the same pipeline, so triggers reach
the unit in the order and with the spacing of their trigger samples ``t``.

A trigger is a paddle trigger when ``CH_CTRL.PADDLE`` is set in the active
configuration its slot latches, which is the case exactly when its event has
reason PADDLE. For a trigger ``i`` at sample ``t_i`` with window ``W``:

* ``MULT`` is the number of distinct channels that have a trigger ``j`` which
  is not a paddle trigger and has ``|t_j - t_i| <= W``. Trigger ``i`` itself
  is included, so a lone event of a cell has ``MULT = 1``;
* ``VETO`` is set when some paddle trigger ``j`` has ``|t_j - t_i| <= W``.
  Trigger ``i`` is included here too, so every paddle event has ``VETO = 1``
  and counts only other channels in its ``MULT``.

Every trigger counts, whether its event later becomes a record, is dropped at
the reorder buffer or is REJECT. A channel with two triggers in the window
counts once. With sixteen non-paddle channels firing in one cycle every one of
their events has ``MULT = 16``. ``W`` is ``COINC_WINDOW``, 0 to 255, and with
``W = 0`` only triggers of the same sample count.

Each trigger uses the ``W`` in effect at its own trigger edge ``t_i + 11``, on
both sides of its window. A ``COINC_WINDOW`` write that completes at edge
``w`` applies to the triggers with ``t_i + 11 >= w``. Because of this a pair of
triggers near the edge of the window may count for one of them and not for the
other while ``W`` changes.

The result of a trigger is ready at edge ``t_i + W + 12``, one edge after the
last trigger that can fall in its window. ``MULT`` and ``VETO`` are late
fields, so they never change the class. The event's record waits for them, and
an event with short gates stays in the reorder buffer up to ``W`` cycles
longer than it would without coincidence. The histograms and the rate counts
keep vetoed records out of the class spectra and class counts.

With ``ENABLE_COINC = 0`` the unit is not built. ``MULT`` is 0, ``VETO`` is 0,
the result is ready at once and the coincidence region answers PSLVERR.

Reset clears the window register and the memory of past triggers, so a trigger
shortly after reset sees no trigger from before it. A coincidence register
access may start in the first cycle after reset.

Event order and drops
---------------------

Records leave in close order. Events that close at the same edge leave in
channel order, lowest first. Two slots of one channel never close together.

The reorder buffer holds 64 events. Events are admitted one a cycle, in
close order, a few cycles after they close. An event admitted while the buffer
holds 64 events is dropped, counted in ``ROB_DROP`` of its channel, and
``IRQ_STATUS.ROB_DROP`` is set. The record stream carries at most one record
every two cycles. The converters are never stalled. Every trigger yields exactly one record
on the record stream or one counted drop (ROB, or a ring drop below).

List-mode record
----------------

A record is 32 bytes, written as two 16-byte beats, bits ``[127:0]`` at the
lower address. Bytes are little endian.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Meaning
   * - ``[47:0]``
     - TIMESTAMP
     - Time counter of the trigger sample ``t``.
   * - ``[53:48]``
     - FINE
     - Fine time, 1/64 sample.
   * - ``[57:54]``
     - CHANNEL
     - Channel number.
   * - ``[59:58]``
     - CLASS
     - Class.
   * - ``[60]``
     - BANK
     - Tree bank latched at the trigger.
   * - ``[61]``
     - CAPTURED
     - A trace of this event was captured.
   * - ``[62]``
     - VETO
     - A paddle triggered within the coincidence window.
   * - ``[63]``
     - PU_POST
     - A pulse edge in the post-gate window (section Pile-up inspector).
   * - ``[95:64]``
     - TOTAL
     - Feature total.
   * - ``[127:96]``
     - SHORT
     - Feature short, or ``FIT_A`` when FIT_RECORD is set.
   * - ``[159:128]``
     - TAIL
     - Tail feature chosen by ``CH_CTRL.TAIL_SEL`` (0 tail1, 1 tail2, 2 and
       3 tail3), or ``FIT_B`` when FIT_RECORD is set.
   * - ``[180:160]``
     - PEAK
     - Feature peak, signed 14.6.
   * - ``[191:181]``
     - RISE
     - Feature rise.
   * - ``[202:192]``
     - TOT
     - Feature tot.
   * - ``[207:203]``
     - MULT
     - Coincidence multiplicity, 0 without coincidence.
   * - ``[219:208]``
     - REASONS
     - Reject reasons, section Close-time flags.
   * - ``[235:220]``
     - SHIFT
     - Level after the last gate minus the frozen baseline, signed 10.6 LSB,
       clamped to -32767..32767; ``0x8000`` when the test abstained (section
       Pile-up inspector).
   * - ``[236]``
     - RECOVERED
     - The event was recovered from pile-up (section Pile-up recovery).
   * - ``[237]``
     - FIT_RECORD
     - SHORT and TAIL hold ``FIT_A`` and ``FIT_B``, from ``CH_CTRL.FIT_RECORD``
       latched at the trigger (section Template fit).
   * - ``[238]``
     - LED
     - An LED event (section LED pulser and gain tracking).
   * - ``[239]``
     - reserved
     - 0.
   * - ``[255:240]``
     - SEQUENCE
     - Number of records retired before this one, modulo 2^16. A record
       dropped at the ring still takes a number, so a gap in the host's
       sequence is a ring drop.

Waveform capture
----------------

Waveform capture keeps raw traces of selected events for training and
inspection. Two capture engines each hold one trace of up to 1,024 samples. A
trace starts ``PRE`` samples before the trigger sample ``t`` and holds
``LENGTH`` samples in all, so it covers indices ``t - PRE`` through
``t - PRE + LENGTH - 1``. Every sample is taken exactly as it arrived at the
port, as the 16-bit word ``{valid, over-range, data[13:0]}``, whether or not it
was valid, and whatever the channel's configuration. A sample with an index
below 0 (before the end of reset) is captured as 0. ``PRE`` and ``LENGTH`` are
fields of ``WAVE_SHAPE`` and apply to every channel.

A channel is selected when ``CH_CTRL.CAPTURE`` is set in its active
configuration (the set the slot latches at the trigger). Each channel has a
prescale ``N`` (``WAVE_PRESCALE``) and a count that starts at 0. Every trigger
of a selected channel is a candidate when the count is 0, and then advances the
count by one, back to 0 when it reaches ``N``. ``N`` of 0 or 1 makes every
trigger a candidate, and ``N = 3`` makes the first, fourth, seventh and so on.
Triggers of a channel that is not selected leave its count alone. Writing
``WAVE_PRESCALE`` of a channel sets its count to 0, so its next selected
trigger is a candidate.

The count of a channel is read and advanced at edge ``t + 11`` for a trigger
of sample ``t``, and the decision is made at edge ``t + 12``. The
candidates of that edge take the free engines in channel order, lowest first
(two channels can trigger at the same edge). A candidate that finds no free
engine is skipped and counted in ``WAVE_SKIPPED``. An engine that takes a
candidate is busy from that edge. It captures the trace, then sends it to the
trace ring, and it is free again for a decision at the edge after the trace's
last beat has been taken by the DMA master. Because the DMA master takes beats
as its staging has room, that edge depends on the trace ring's traffic and is
not fixed. A trace sent to a full, disabled or stopped ring is dropped there
and still frees its engine.

Each trace that an engine takes gets a sequence number, the number of traces
taken before it since reset modulo 2^16, so a gap in the host's sequence is a
trace dropped at the ring. Traces taken at the same edge are numbered in
channel order. Traces enter the ring whole and one at a time, in the order in
which their captures end. Two captures that end at the same edge go in
sequence order. A capture ends at edge ``e = t - PRE + LENGTH + 131``, when
the last sample is in the engine's buffer. An engine reads its buffer for at
most one beat every two cycles, so a trace of ``B`` beats has its header taken
by the DMA master at edge ``e + 4`` at the earliest and its last beat at edge
``e + 2*B + 2`` at the earliest. Beats held back by the DMA master can then
follow each other in consecutive cycles, one beat a cycle at most.

A decision at edge ``d`` shows in ``WAVE_STATUS`` and ``WAVE_SEQUENCE`` for
reads that complete at edge ``d + 1`` or later, and in ``WAVE_TAKEN`` and
``WAVE_SKIPPED`` from edge ``d + 2``.

The event's record carries the outcome in ``CAPTURED``: 1 when an engine took
the trace, 0 when the channel was not selected, the prescale passed over the
trigger or the trace was skipped. The bit is known at edge ``t + 12``, long
before the event can close, so it never delays a record. A captured trace
whose record is later dropped at the reorder buffer or at the record ring is
still sent, and a trace dropped at the trace ring still has ``CAPTURED`` set in
its record.

A ``WAVE_SHAPE`` write that completes at edge ``w`` applies to decisions from
edge ``w + 1``. An engine keeps the shape it took at its decision. A
``WAVE_PRESCALE`` write that completes at edge ``t + 11`` of a trigger leaves
the trigger to be judged with the old count and sets the count to 0.

When ``ENABLE_WAVE = 0`` there are no engines, ``CAPTURED`` is always 0, the
trace ring receives nothing and the whole waveform capture region answers
PSLVERR.

Reset stops capture at once. A trace being captured or sent is lost and is not
counted anywhere, and its partial beats are discarded by the DMA master, which
is reset with it. After reset both engines are free, the counters, the
sequence number and every prescale count are 0, and ``WAVE_SHAPE`` and
``WAVE_PRESCALE`` hold their reset values. A register access in the first cycle
after reset completes normally.

Trace format
------------

A trace is a 32-byte header followed by its samples, padded with zero to a
multiple of 32 bytes. A trace of ``L`` samples is ``1 + ceil(L/16)`` slots of
32 bytes and ``2 + 2*ceil(L/16)`` beats of 16 bytes. A trace of 1 sample takes
two slots, and one of 1,024 samples takes 65. The header holds:

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Meaning
   * - ``[47:0]``
     - TIMESTAMP
     - Time counter of the trigger sample ``t``, as in the event's record.
   * - ``[51:48]``
     - CHANNEL
     - Channel number.
   * - ``[75:64]``
     - LENGTH
     - Samples in the trace, 1 to 1,024.
   * - ``[86:80]``
     - PRE
     - Samples before the trigger sample, 0 to 64.
   * - ``[111:96]``
     - SEQUENCE
     - Trace sequence number.
   * - other
     - reserved
     - 0.

Sample ``k`` of the trace (index ``t - PRE + k``) is bits
``[16*(k mod 8) + 15 : 16*(k mod 8)]`` of beat ``2 + floor(k/8)``, in the
order ``{valid, over-range, data[13:0]}`` from bit 15 down. Bits after the
last sample are 0. For example a trace with ``PRE = 2`` and ``LENGTH = 20``
has sample ``t`` in bits ``[47:32]`` of beat 2 and six beats in all, of which
the last holds nothing but zeros.

A trace's fit is checked at its header against the free space of the ring
(section Host rings), and a trace that does not fit is dropped whole. It is
counted in ``WRITTEN`` when the burst holding its last slot is OKAY. A trace
dropped as full, while disabled, or while stopped is counted once in
``DROP_FULL``, ``DROP_DISABLED`` or ``DROP_ERROR``, when its last beat arrives.
A trace cut by clearing ``ENABLE`` or by an error response after some of its
slots were taken into bursts is counted once, in ``DROP_DISABLED`` or
``DROP_ERROR``, when its last beat arrives. The head never moves into a trace
(section Host rings), so the slots of a cut trace that were already written lie
beyond the head, and the next trace is written over them from the cut trace's
first slot. The host therefore only ever sees whole traces. A trace that sends
more slots than its header counts (a faulty source) is cut in the same way
when it has used the slots it was given at its header, and is counted once in
``DROP_FULL``.

Host rings
----------

There are two rings, the record ring (AXI ID 0) and the trace ring (AXI ID 1).
A ring has a base address (256-byte aligned, 40 bits), a size (a multiple of 256
bytes, 256 bytes to 16 MiB), a head offset owned by the block and a tail offset
owned by the host, both byte offsets from the base. The bytes from tail up to
head hold data for the host. The host consumes them and then writes the new
tail.

The block writes each record at its write offset and advances the write offset
by 32 bytes, wrapping at the size. A ring is full for a record when it holds
``size - 32`` bytes of written or pending data counted from the tail, so one
record slot always stays empty and head equal to tail means empty. A record
offered to a full ring is dropped and counted in ``DROP_FULL``. A trace is
dropped whole when it does not fit.

Records are collected into bursts. A burst covers consecutive records from the
write offset up to the next 256-byte boundary, so it never crosses one, and it
is issued when it reaches that boundary or when ``FLUSH_TIMEOUT`` cycles have
passed since its first record was staged. Bursts are INCR with 16-byte beats and
at most 16 beats. At most eight bursts are in flight over both rings, and the two
rings share the address channel with a round-robin arbiter. The staging buffer
holds at least two full bursts (16 records); when it is full, the record stream
waits, which stalls retire.

When a burst's write response is OKAY the head moves to the end of the last
whole record or trace in that burst, in issue order per ring. A record is one
slot, so on the record ring the head moves by the whole burst. On the trace
ring a burst that holds no trace's last slot leaves the head where it is, so
the head always lies at the end of a trace. ``RING_STATUS.IDLE`` is set when
the ring has no staged record and no burst in flight.

When ``ENABLE`` is clear the ring takes no new burst. Records offered to a
disabled ring are accepted, discarded and counted in ``DROP_DISABLED``, so
histograms and rates keep running without a record ring. Clearing ``ENABLE``
counts the staged records that are not yet in a burst as ``DROP_DISABLED`` and
lets the bursts in flight finish. Setting ``ENABLE`` starts writing at the
head. If bursts from before the ring was disabled are still in flight, writing
continues after them, except that a trace cut by the disable is written over
from its first slot (section Trace format).
``BASE`` and ``SIZE`` can be written only while the ring is disabled and idle,
and writing either sets head, write offset and tail to 0. A ``BASE`` or
``SIZE`` write at any other time is refused with PSLVERR.

An SLVERR or DECERR response stops the ring: ``ENABLE`` clears,
``RING_STATUS.STOPPED`` sets, ``ERR_ADDR`` latches the burst's address, the
error interrupt sets and the head stays at the end of the last whole record or
trace before that burst. Every record of the failed
burst, of the ring's later bursts in flight, of its staged records and every
record offered while stopped is counted in ``DROP_ERROR``. Setting ``ENABLE``
again is refused with PSLVERR while the ring has a burst in flight. Once
accepted it clears ``STOPPED`` and writing restarts at the head.

The threshold interrupt of a ring is set while ``head - tail`` (modulo size) is
at least ``IRQ_THRESHOLD``, when that register is not 0. The level follows head
and tail within 4 cycles. ``SIZE`` is refused when bits ``[31:8]`` of the
written word are 0 or above ``0x10000``. ``TAIL`` is refused unless the whole
word is a multiple of 32 below ``SIZE``. A ring enabled with ``SIZE`` 0 drops
every record as full. ``FULL`` shows whether the last record offered was
dropped as full.

Histograms
----------

The histogram unit watches the record stream and counts every record in an
energy spectrum of its channel and class, and in the PSD map. A record is
handed over at an edge at which the stream's valid and ready are both high,
which is the edge at which it retires. The unit never holds the stream and
keeps up with one record every two cycles. A record dropped later at a ring has
been handed over and is counted. An event dropped at the reorder buffer never
retires and is in no histogram.

A record is counted when its ``CLASS`` is GAMMA, NEUTRON or AMBIGUOUS and its
``VETO`` bit is clear. REJECT and vetoed records are left out of every
histogram. The rate unit counts them by reason.

Every bin is a 32-bit count that saturates at ``0xFFFFFFFF``. Two records that
fall in one bin are both counted, however close together they are handed over.

Banks
~~~~~

The histograms are held twice, in bank 0 and bank 1. One bank is live and
counts records, and the other is frozen and is what the host reads. After reset
bank 0 is live. Each bank holds 48 spectra (16 channels and 3 classes) of 2,048
bins, and the PSD map of 256 x 128 bins when ``ENABLE_PSD_MAP = 1``. Reset
does not clear the banks, so their contents are unknown after power-up.
Software clears both before it counts: ``CLEAR``, ``SNAPSHOT``, then ``CLEAR``
again.

A record is counted in the bank that is live at the edge it is handed over.
A ``SNAPSHOT`` command that completes at edge ``w`` swaps the banks, so records
handed over at ``w`` or earlier are counted in the bank that becomes frozen
and later records in the other one. Counting does not pause.
``HIST_SNAP_SEQUENCE`` then holds the ``SEQUENCE`` field plus one (modulo
2^16) of the last record handed over at or before ``w``, which is the sequence
number of the first record that goes into the new live bank. It holds 0 when no
record has been handed over since reset. The bank that becomes live keeps its
contents, and counting adds to them.

Records handed over before a snapshot reach their bins of the frozen bank up
to 40 cycles after it. A window read and a ``CLEAR`` wait for them (with APB
wait states), so a read always sees every record handed over before the latest
snapshot.

Spectra
~~~~~~~

The spectrum bin of a record is taken from its ``TOTAL`` field and the
``SHIFT`` of its channel in ``HIST_SHIFT``:

``b = min(floor(TOTAL / 2^SHIFT), 2047)``

with ``TOTAL`` signed and a negative quotient taken as bin 0. A counted record
always has a positive total, because a total of zero or below is REJECT
(reason NONPOS). Bin 2047 therefore also collects every total above the range.
For example, with ``SHIFT = 6`` the bin is the total in whole LSB-samples, and a
total of 2048 LSB-samples or more lands in bin 2047. A ``HIST_SHIFT`` write
that completes at edge ``w`` applies to records handed over after ``w``.

PSD map
~~~~~~~

The map has 256 energy bins and 128 ratio bins. Its energy bin is
``e = floor(b / 8)``, from the spectrum bin ``b`` of the record.

The ratio bin ``r`` compares ``TAIL / TOTAL`` with 127 boundaries ``P[0]`` to
``P[126]``, unsigned 16-bit fractions in units of 2^-16, by a seven-step
search. It starts with ``r = 0``, and for each weight ``m`` of 64, 32, 16, 8,
4, 2 and 1 in that order it adds ``m`` to ``r`` when

``TAIL * 2^16 >= P[r + m - 1] * TOTAL``

with ``TAIL`` and ``TOTAL`` the signed fields of the record and exact products.
The result is 0 to 127. When the boundaries do not decrease, ``r`` is the
number of boundaries at or below the ratio ``TAIL / TOTAL``. For example, with
every boundary at ``0x8000`` a record whose tail is at least half its total
lands in ratio bin 127, and any other in bin 0. Boundaries that decrease
somewhere are allowed, and the search above still defines the bin.

The boundaries come in two banks, and each record is searched with the bank
that is active at the edge it is handed over, all seven steps with the same
bank. A ``SWAP`` command that completes at edge ``w`` makes the other bank
active for records handed over after ``w``. ``PSD_SWAP_SEQUENCE`` then holds
the sequence number of the first record searched with the new bank, formed as
for ``HIST_SNAP_SEQUENCE``. After reset bank 0 is active and every boundary of
both banks is 0.

Only the inactive bank can be written. A write to a boundary of the active bank
is refused with PSLVERR. After a swap, the records handed over before it keep
searching with the old bank for up to 40 cycles, and during that time the old
bank shows as held in ``PSD_STATUS`` and a write to it waits. Boundaries of
either bank can be read at any time.

Snapshot and clear
~~~~~~~~~~~~~~~~~~

``CLEAR`` zeroes every bin of the frozen bank, spectra and map. When the
command completes at edge ``w``, the clear runs at the 2,048 edges ``w + 1`` to
``w + 2048``, and ``IRQ_STATUS.HIST_CLEARED`` is set at edge ``w + 2048``, when
every bin of the bank reads 0. Counting goes on in the live bank throughout.

The unit decides a request one cycle before the edge that completes it, and a
window read two cycles before, when it reads the memory. A request decided at an
edge at which the clear runs sees it:

* ``SNAPSHOT`` and ``CLEAR`` are refused with PSLVERR and change nothing;
* a window read is refused with PSLVERR and returns 0;
* a read of ``HIST_STATUS`` shows ``CLEARING``.

Every other histogram and boundary register stays accessible during a clear.

Reset
~~~~~

Reset stops a clear. The frozen bank is then partly cleared, every bin either 0
or its old count, and ``HIST_CLEARED`` is not set. Reset returns bank 0 to live,
boundary bank 0 to active, every boundary and ``HIST_SHIFT`` to 0 and both
sequence registers to 0. Records handed over up to 40 cycles before the reset
edge may or may not reach their bins, and each bin of such a record is counted
once or not at all. Every other bin keeps its count. A histogram access may
start in the first cycle after reset. A window read then returns the count of
bank 1, the frozen bank.

Rates and live time
-------------------

The rate unit counts live and dead time, events and drops, and raises the
neutron rate alarm. Its counts run over intervals from one PPS edge to the
next. At each PPS edge every running count is copied to a latched set in one
cycle and the running counts restart from 0. The host reads the latched set
over APB at its leisure, until the next PPS edge replaces it. Each record and
each drop is counted in one interval only, so the latched sets add up to the
totals.

Intervals
~~~~~~~~~

Latch edge ``L`` is ``k + 2`` for a PPS edge at ``k`` (section Time base),
the edge at which a time load would take effect. Interval ``i`` runs from the
previous latch edge (or edge 0 after reset) up to edge ``L - 1``. Everything
that happens at edge ``L`` or later belongs to the next interval.

* Elapsed counts the edges of the interval, ``L`` minus the previous latch
  edge. The first interval after reset counts from edge 0, so its elapsed is
  ``L``.
* A channel's live and dead counts cover the indices ``n`` with ``n + 3`` in
  the interval. Each index adds one to live when the channel is live at ``n``
  (section Events and live time) and one to dead otherwise. Indices -3 to -1,
  counted in the first interval after reset, are dead. So live plus dead equals
  elapsed in every interval and on every channel. For a PPS edge at ``k`` the
  interval ends with index ``k - 2``, and the next starts with index ``k - 1``.
* A record counts when it is handed over (section Histograms), in the interval
  of its handover edge. ``RATE_SEQUENCE`` holds the ``SEQUENCE`` of the first
  record of the next interval, so the host can place every record near a PPS
  edge.
* A ring drop counts in the interval of the edge at which it is decided: the
  handover edge for a record dropped as full, disabled or stopped, the edge of
  the write response for the records of a burst that fails or that returns
  while the ring is stopped, the edge of the failing response for the staged
  records, and the completing edge of the ``RING_CTRL`` write that clears
  ``ENABLE`` for the staged records it discards.
* A reorder-buffer drop counts in the interval in which its channel's
  ``ROB_DROP`` counter takes it. The sum of ``ROB_DROP`` over the channels, as
  read at edge ``L``, equals the sum of ``ROB_DROPS`` over the intervals up to
  the one that ends at ``L - 1``.

The counts are 32 bits and saturate at ``0xFFFFFFFF``, except elapsed, live
and dead, which are 48 bits and wrap (after 6.5 days without a PPS edge).

Counts
~~~~~~

Records are counted on their channel by class and veto. A record with
``VETO = 1`` counts in ``VETOED`` whatever its class, and any other record in
``GAMMA``, ``NEUTRON``, ``AMBIGUOUS`` or ``REJECT`` by its ``CLASS``. The five
counts of a channel therefore add up to its records. Every reason bit set in
a record's ``REASONS`` adds one to that reason's global count, vetoed or not,
so an event with three reasons counts under each of them. A record with
``RECOVERED`` set also adds one to its channel's ``RECOVERED`` count, vetoed or
not, whatever its class. A record dropped later at the ring has been handed
over and is counted like the others.

Drops are counted globally. ``ROB_DROPS`` counts events dropped at the reorder
buffer, and ``RING_DROPS`` counts records dropped at the record ring, as full,
disabled or by an error. Per channel the running ``ROB_DROP`` counters serve.
With the records and the drops, every trigger is counted once: in the class
counts of its channel, or in ``ROB_DROPS``. A record that is also in
``RING_DROPS`` still has its class count.

Reading the latched set
~~~~~~~~~~~~~~~~~~~~~~~

The latched registers change only when a PPS edge latches. Physically the set
is copied at edge ``k + 3``, and the rate unit reads a register one edge
before the read completes (section Rate registers), so a read that completes
at edge ``k + 5`` or later returns the new set and one that completes earlier
returns the previous set. A read of ``IRQ_STATUS`` that completes at edge
``k + 3`` or later shows PPS, and any read that software starts after it sees
the new set.

``RATE_LATCHES`` counts the latches since reset. Software that must read a
consistent set reads ``RATE_LATCHES``, then the counts, then ``RATE_LATCHES``
again, and reads the set once more when the two differ. When PPS edges come
faster than the host reads, each one replaces the latched set, and the host
sees the skipped intervals as a jump in ``RATE_LATCHES``. Their counts are
lost from the latched sets, but the running ``TRIGGERS`` and ``ROB_DROP``
counters and the ring counters still hold them. Two PPS edges are at least
three edges apart, and the unit latches every one of them.

Neutron rate alarm
~~~~~~~~~~~~~~~~~~

The alarm counts neutron records in windows of ``ALARM_WINDOW`` edges.
A neutron record is a record with ``CLASS`` NEUTRON and ``VETO = 0`` on any
channel, and it belongs to the window of its handover edge. The alarm fires
when the count of a window reaches ``ALARM_THRESHOLD``, which sets
``ALARM_STATUS.ALARM`` and ``IRQ_STATUS.ALARM``. It fires at most once a
window. ``ALARM_STATUS`` stays set until software clears it. Both are seen
from reads that complete at edge ``d + 3``, where ``d`` is the handover edge
of the record that reached the threshold. For example, with
``ALARM_THRESHOLD = 3`` a window with three neutron records fires on the
third, and a window with two does not fire.

A write to ``ALARM_WINDOW`` or ``ALARM_THRESHOLD`` that completes at edge
``w`` starts a new window at ``w``, whatever the old window had counted. Window
``j`` then holds the handover edges ``w + j*ALARM_WINDOW`` to
``w + (j+1)*ALARM_WINDOW - 1``. The windows are not tied to PPS. The alarm is
off while either register is 0, which both are after reset.

Reset
~~~~~

Reset clears every running and latched count, ``RATE_LATCHES``,
``RATE_SEQUENCE``, the alarm registers and its window. The interval that
follows starts at edge 0. A reset in mid-interval loses that interval's counts,
and the latched set reads 0 until the first PPS edge after reset. A rate
register access may start in the first cycle after reset and reads 0.

LED pulser and gain tracking
----------------------------

Detector gains drift with temperature and age, and every energy cut and
spectrum drifts with them. The block fires an LED pulser through ``led_fire``,
tags the triggers of each fire's window as LED events, measures each channel's
mean LED response in blocks, and turns it into a per-channel gain that scales
the amplitude features of every other event. An LED event is never a physics
event: it is REJECT, marked in its record, counted, and left out of
coincidence and live time. The unit is in both builds. After reset ``led_fire``
is low, the pulser is disabled, tracking and scaling are off and every gain is
1.0, so the block behaves as it does without it.

In this section ``u`` is an edge, ``f`` the edge of a fire and ``t`` the
trigger sample of an event, all counted as sample indices (section Time base:
the sample taken at edge ``n`` has index ``n``).

Fires
~~~~~

A fire at edge ``f`` sets ``led_fire`` at edge ``f``. It stays high for
``LED_WIDTH`` cycles and falls at edge ``f + LED_WIDTH``, so it is sampled high
at edges ``f + 1`` to ``f + LED_WIDTH``. There are two kinds of fire.

* Periodic. While ``LED_CTRL.ENABLE`` is set, a fire happens at the first edge
  ``u`` with ``u - p >= LED_PERIOD``, where ``p`` is the later of the last fire
  and the edge of the ``LED_CTRL`` write that set ``ENABLE`` from 0, and
  ``LED_PERIOD`` is taken as it stands after edge ``u - 1``.
* Command. A write of 1 to ``LED_FIRE`` that completes at edge ``w`` fires at
  ``w``, whether ``ENABLE`` is set or not. It is refused with PSLVERR, and
  nothing fires, when a fire happened at an edge ``f`` before ``w`` with
  ``w - f < 8192``. A command that completes at the edge of a periodic fire
  is accepted, and the two are one fire.
  The window of a fire ends less than 8,192 edges after it, so a command is
  always refused during a window (review LED5).

Every fire restarts the period, so fires are always at least 8,192 edges
apart. Each fire
latches the time counter ``C`` of its edge in ``LED_TIME`` and adds one to
``LED_FIRES``.

The fire takes ``LED_WIDTH``, ``LED_DELAY``, ``LED_WINDOW`` and ``LED_MASK`` as
they stand after edge ``f - 1``. A write that completes at edge ``f`` or later
applies to the next fire.

Window and LED events
~~~~~~~~~~~~~~~~~~~~~

The window of a fire is the sample indices ``f + LED_DELAY`` to
``f + LED_DELAY + LED_WINDOW - 1``. A trigger of a channel in the fire's
``LED_MASK`` whose sample ``t`` lies in the window is an LED trigger, and its
event is an LED event. The index judged is ``t`` itself, the sample of the CFD
crossing that the record's ``TIMESTAMP`` gives. Windows of two fires never
overlap, and the events of a fire have all been admitted long before the next
window opens.

An LED event:

* latches gain 1.0 instead of the channel's gain, so its record carries raw
  values;
* is REJECT. Its forest work is cancelled at close like that of an event with a
  close-time reason, so its REASONS bits 9 and 10 are clear. Its REASONS show
  every other reason it has, SHIFT included;
* sets record bit 238 (LED);
* is counted by class (REJECT, or VETOED when a non-LED paddle trigger lies in
  its window), by each of its reasons, and in its channel's ``LED`` count of
  the rate unit;
* takes no part in any slot's ``MULT`` or ``VETO``, its own included.

For the coincidence unit an LED trigger does not exist, except that its own
slot still gets a result at the usual time: its ``MULT`` counts the other
channels' non-LED, non-paddle triggers within the window (and its own channel
only through another trigger that is not LED), and its ``VETO`` is set by a
non-LED paddle trigger. A paddle channel's LED event is REJECT with PADDLE and
vetoes nothing.

For a channel in the fire's mask, every index of the window counts as dead in
the live and dead counts (section Rates and live time), whatever the channel
did there, because a physics pulse there would be taken for LED. Indices of a
window on a channel outside the mask count as before.

Gain and scaling
~~~~~~~~~~~~~~~~

Each channel has ``GAIN``, 16 bits unsigned with 14 fraction bits, ``0x4000``
(1.0) after reset. A slot latches its channel's ``GAIN`` at the trigger, as it
stands after edge ``t + 10``, so a change of ``GAIN`` at edge ``u`` applies to
the triggers with ``t + 10 >= u``. An LED event latches ``0x4000`` instead.

While ``LED_CTRL.SCALE`` is set, every feature that is linear in the pulse's
amplitude is scaled by the slot's gain ``G`` as it becomes final:

``F' = floor(F * G / 2^14)``

with ``F`` signed and the result saturated to the feature's range. The scaled
features are TOTAL, SHORT, TAIL1 to TAIL3 and, with the fit, FIT_A and FIT_B,
each saturated to -2^31..2^31-1, and PEAK, saturated to -2^20..2^20-1 so that
the record's 21-bit field holds it. RISE and TOT (times), FIT_ENERGY and
FIT_RESIDUAL (which are compared with each other and with a raw noise floor)
stay raw, so a TOT cut is not corrected. The forest, the record, the spectra
and the PSD map see the scaled values. NONPOS, NEG_TAIL and the other
close-time rules judge the raw values, so an event with a positive raw TOTAL
and a gain that scales it to 0 is not NONPOS.

Scaling takes a fixed ``S = 14`` cycles, so while ``SCALE`` is set every event
closes ``S`` cycles later than it would with ``SCALE`` clear, and events still
close in the order of ``t + Eclose``. The latency figures of section
Evaluation that are counted from close stand, and those counted from the last
gate end grow by at most ``S``. An event alone with ``k = 2`` is classed within 31
cycles of its last gate end and two closes together within 36, so use case 1
stays within 40 unless three or more events close within a few cycles. With
the fit on and its window ending last, an event alone with ``r`` residual tests
is classed within ``29 + S + 5r`` cycles of the window's last sample.

While ``SCALE`` is clear every feature is raw, whatever the gains, and the
close lag is as in section Gates and features. A ``LED_CTRL`` write that
changes ``SCALE`` is refused with PSLVERR while ``CTRL.RUN`` is set or any slot
is held, so every event of a run is scaled or none is. Software clears RUN,
waits until every event has left the reorder buffer and writes ``SCALE``, and
repeats the write if it is refused.

Tracking
~~~~~~~~

The unit sees every event at its admission to the reorder buffer, in close
order, whether it is admitted or dropped. The first LED event of a channel
after a fire is the fire's LED event on that channel. It is good when its
REASONS bits 0 to 7 are clear, it is not RECOVERED, and its TOTAL lies in
``LED_LOW`` to ``LED_HIGH`` (signed, inclusive). One whose bits 0 to 7 are
clear and that is not RECOVERED but lies outside the band adds one to the
channel's ``LED_OUTLIER``. Later LED events of the same fire are counted by
the rate unit only.

The unit judges each event a fixed three edges after the reorder buffer hands
it over at its admission. For an event handed over at edge ``a`` the
channel's ``LED_OUTLIER``, ``LED_RUN``, ``LED_BLOCK``, ``LED_MEAN``, MISS
alarm and pending bit change at edge ``a + 3``, judged with ``LED_LOW``,
``LED_HIGH``, ``LED_AVG``, ``LED_MISS_LIMIT`` and ``TRACK`` as they stand after
edge ``a + 2``. The hand-over comes at most 40 edges after the event's close,
so the order of an event and a write of these registers that lie closer
than that is not fixed, and software changes them away from the fires'
events.

A good event adds its TOTAL to the channel's sum and one to its block count,
unless the channel's MISS alarm is set. A block starts with its first good
event, which latches ``LED_AVG`` for the block (review LED3). When the count
reaches ``2^LED_AVG`` (the latched value) the block ends: ``LED_MEAN`` takes
``M = floor(sum / 2^LED_AVG)``, the sum and count restart, and the channel
becomes pending when ``LED_CTRL.TRACK`` is set and its ``LED_REF`` is not 0.
Every good event has TOTAL of at least 1, so ``M >= 1``.

Updates are made by one engine for all channels. It starts an update at every
edge ``s`` at which it is idle, some channel is pending and ``s >= f + 4096``
for the last fire ``f``. It serves the lowest pending channel ``c``, clears its
pending bit at ``s`` and takes, as they stand after edge ``s - 1``:
``M = LED_MEAN[c]``, ``R = LED_REF[c]``, ``G = GAIN[c]``, ``LED_SMOOTH``,
``GAIN_MIN`` and ``GAIN_MAX``. A write at edge ``s`` or later applies to the
next update (review LED3). Then:

* The target ``G_t`` is the largest ``g`` in 0..65535 with
  ``M * g <= R * 2^14``, found by a 16-step bisection from the top bit, each
  step one product. It equals ``min(floor(R * 2^14 / M), 65535)``.
* With ``k = LED_SMOOTH`` and ``d = G_t - G``, the step is ``d`` for ``k = 0``
  and ``floor((d + 2^(k-1)) / 2^k)`` otherwise (rounding half up).
* The new gain is ``max(GAIN_MIN, min(G + step, GAIN_MAX))``, so ``GAIN_MIN``
  wins when it lies above ``GAIN_MAX``.
* ``RANGE`` of the channel is set when ``G_t < GAIN_MIN`` or
  ``G_t > GAIN_MAX``.

``GAIN[c]`` takes the new gain and ``RANGE`` is set at edge ``s + 96``. An
update that has started completes even when ``LED_REF`` is written to 0 or the
channel's MISS alarm sets during it, and one that starts with ``LED_REF`` at 0
(written after the block ended) has a target of 0. The
engine is idle again from edge ``s + 97``, where the next pending channel may
start, so 16 updates take 1,552 edges and all updates of a fire end before the
next fire. The last admission of a fire's events comes well before
``f + 4096``.

While ``TRACK`` is set a host write to ``GAIN`` is refused with PSLVERR. A
``LED_CTRL`` write that clears ``TRACK`` at edge ``w`` clears every pending bit
and cancels the update in flight, so no ``GAIN`` or ``RANGE`` is written at
``w`` or later by an update that started at or before ``w``, and no update
starts at ``w``. From ``w + 1`` on
``GAIN`` is the host's alone (review LED3).

Misses and alarms
~~~~~~~~~~~~~~~~~

At edge ``f + LED_DELAY + LED_WINDOW + 11``, after the window's last index
reaches the slots, each channel of the fire's mask that had no LED trigger in
the window is counted: in ``LED_BUSY`` when the channel was inside an event
(section Events and live time) at some index of the window, else in
``LED_MISS``.

Each channel keeps a run of fires without a good LED event in ``LED_RUN``. The
fire's LED event ends the run (sets it to 0) when it is good and extends it by
one when it is not. A MISS fire extends the run, a BUSY fire leaves it as it
is. When a step that extends the run leaves it at ``LED_MISS_LIMIT`` or
above (a limit of 0 excepted) the channel's ``MISS`` alarm is set, so a limit
lowered below a run under way takes effect at the run's next step. The sum
and block count are then discarded and the pending bit is cleared. While
``MISS`` is set its good events are not summed, so it completes no block and
is not updated again (review LED2). Writing 1 to a bit of
``LED_ALARM_MISS`` clears that channel's alarm and its run, whether the alarm
was set or not, and tracking restarts with a new block.

``MISS`` and ``RANGE`` bits are sticky until written with 1.
``IRQ_STATUS.LED`` (bit 12) is set in every cycle in which any of them is set.

The limit is the host's to choose from the rate. At 2 Mcps on a channel with
a 16-sample window the first LED event is good in roughly a third to a half
of the fires, so a limit of 16 raises no alarm on a healthy channel, while a
dark fibre, a dead lane or a dead photodetector reaches it within 16 fires
plus the fires whose window holds a physics trigger.

Reset
~~~~~

Reset sets every LED register to its reset value, clears the sums, counts,
runs, pending bits, alarms and the time of the last fire, abandons a window and
an update in flight, and holds ``led_fire`` low. A fire may happen, and a
``LED_FIRE`` command is accepted, from the first cycle after reset. An access
to the LED page may start in the first cycle after reset.

Interrupts
----------

``IRQ_STATUS`` bits set on their event and clear by writing 1. ``irq`` is high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. A status bit
whose condition is a level is set again in the next cycle while the condition
holds.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Name
     - Set by
   * - 0
     - REC_THRESHOLD
     - Record ring at or above its threshold (level).
   * - 1
     - REC_ERROR
     - Record ring stopped by an error response.
   * - 2
     - TRC_THRESHOLD
     - Trace ring at or above its threshold (level).
   * - 3
     - TRC_ERROR
     - Trace ring stopped by an error response.
   * - 4
     - ALARM
     - Neutron rate alarm (section Rates and live time).
   * - 5
     - PPS
     - A PPS edge.
   * - 6
     - LANE_FAULT
     - A stuck bit or over-range fault on any lane.
   * - 7
     - ROB_DROP
     - An event dropped at the reorder buffer.
   * - 8
     - RING_DROP
     - A record or trace dropped at a ring, for any reason.
   * - 9
     - TABLE_FAULT
     - A tree reached a sixth test.
   * - 10
     - HIST_CLEARED
     - A histogram clear finished.
   * - 11
     - TIME_LOADED
     - The time counter took ``TIME_LOAD``.
   * - 12
     - LED
     - An LED alarm is set (level, section LED pulser and gain tracking).

Register map
------------

Every register is 32 bits and word aligned. APB writes must have all four
strobes set. A write with any strobe low is refused with PSLVERR without wait
states, on every page, and reaches no unit. The wait states that a page gives
are those of its other accesses. Unless a row says otherwise, an address inside
a page that names no register reads 0 and ignores writes, and bits that no
field names read 0 and ignore writes. Channel pages end at ``0x017FF``, the DMA page at ``0x020FF``,
the counter pages at ``0x043FF``, the tree tables at ``0x12FFF`` and the fit
tables at ``0x32FFF``; the rest of
each region answers PSLVERR. Access types: RW read-write, RO read-only,
W1C write 1 to clear, WO write-only (reads 0), CMD a command field. A write to
an RO register completes without PSLVERR and changes nothing, unless its row
says otherwise.

.. list-table:: Address regions
   :header-rows: 1
   :widths: 22 22 56

   * - Base
     - Region
     - Notes
   * - ``0x00000``
     - Global
     - Control, commit, time, interrupts, statistics.
   * - ``0x01000``
     - Channels
     - ``0x80`` bytes per channel, channel ``c`` at ``0x01000 + 0x80*c``.
   * - ``0x02000``
     - DMA
     - Rings at ``0x02000`` (record) and ``0x02040`` (trace).
   * - ``0x03000``
     - Waveform capture
     - PSLVERR when ``ENABLE_WAVE = 0``.
   * - ``0x04000``
     - Counters and rates
     - ``0x40`` bytes per channel up to ``0x043FF``, then the rate unit.
   * - ``0x05000``
     - Coincidence
     - PSLVERR when ``ENABLE_COINC = 0``.
   * - ``0x06000``
     - LED pulser and gains
     - Global page and one ``0x20``-byte page per channel up to ``0x062FF``.
   * - ``0x08000``
     - Histogram control
     -
   * - ``0x0C000``
     - PSD boundaries
     - PSLVERR when ``ENABLE_PSD_MAP = 0``.
   * - ``0x10000``
     - Tree tables
     - Bank ``b`` at ``0x10000 + 0x1000*b``, control at ``0x12000``.
   * - ``0x20000``
     - Fit tables
     - Weights, broadcast weights and fit settings (section Fit registers).
       PSLVERR when ``ENABLE_FIT = 0``.
   * - ``0x80000``
     - Histogram window
     - Frozen histogram bank. Map part PSLVERR when ``ENABLE_PSD_MAP = 0``.

Any other address, and the whole space of a unit that is not built, answers
with PSLVERR. An access to the space of the DMA, waveform capture, the rate
unit, coincidence, the LED unit or the histograms is passed to that unit,
which may insert wait states and answers it like the other regions. The
words ``0x20`` to ``0x3C`` of the counter pages are the running counters below
and are answered without wait states. Until a unit is built its whole space
answers PSLVERR in every build.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ID
     - RO
     - ``0x4B505344``
     - ASCII ``KPSD``.
   * - ``0x004``
     - BUILD
     - RO
     - build
     - ``[0]`` ENABLE_WAVE, ``[1]`` ENABLE_PSD_MAP, ``[2]`` ENABLE_COINC,
       ``[3]`` ENABLE_FIT, ``[15:8]`` channels (16), ``[31:16]`` version (1).
   * - ``0x008``
     - CTRL
     - RW
     - 0
     - ``[0]`` RUN. Channels arm only while RUN is set. Events already armed
       complete.
   * - ``0x00C``
     - COMMIT
     - CMD/RO
     - 0
     - Write ``[0] = 1`` to commit the channel shadows. Read ``[15:0]``:
       channels that have not taken the set yet. A channel's bit clears at
       edge ``j + 3`` of its take at index ``j``.
   * - ``0x014``
     - CLASS_LATENCY_MAX
     - RO
     - 0
     - ``[7:0]`` largest class latency in cycles, saturating at 255. A write
       clears it.
   * - ``0x018``
     - ROB_STATUS
     - RO
     - 0
     - ``[6:0]`` events held in the reorder buffer.
   * - ``0x020``
     - IRQ_STATUS
     - W1C
     - 0
     - Section Interrupts.
   * - ``0x024``
     - IRQ_ENABLE
     - RW
     - 0
     - One bit per status bit.
   * - ``0x030``
     - TIME_LO
     - RO
     - 0
     - ``C[31:0]``; holds ``C[47:32]`` for TIME_HI.
   * - ``0x034``
     - TIME_HI
     - RO
     - 0
     - ``[15:0]`` held ``C[47:32]``.
   * - ``0x038``
     - TIME_LOAD_LO
     - RW
     - 0
     - Load value ``[31:0]``.
   * - ``0x03C``
     - TIME_LOAD_HI
     - RW
     - 0
     - ``[15:0]`` load value ``[47:32]``.
   * - ``0x040``
     - TIME_CTRL
     - CMD/RO
     - 0
     - Write ``[0] = 1`` to arm a load at the next PPS edge. Read ``[0]``:
       armed.

Channel registers
~~~~~~~~~~~~~~~~~

Offsets are from the channel's page. Registers up to ``0x50`` are shadows
(section Configuration and commit) and read back the shadow.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x00``
     - CH_CTRL
     - RW
     - ``0x40``
     - ``[0]`` ENABLE, ``[1]`` PADDLE, ``[2]`` CAPTURE, ``[7:4]`` BL_LOG2,
       ``[9:8]`` TAIL_SEL, ``[10]`` FIT_RECORD (reads 0 without the fit),
       ``[25:16]`` TAIL_GUARD (samples).
   * - ``0x04``
     - CH_ARM
     - RW
     - 0
     - ``[13:0]`` ARM_THR (LSB), ``[27:16]`` FREEZE_TIMEOUT (samples),
       ``[30]`` FREEZE_HALF, ``[31]`` STEP_ARM.
   * - ``0x08``
     - CH_CFD
     - RW
     - 0
     - ``[5:0]`` CFD_FRACTION (1/64), ``[12:8]`` CFD_DELAY (delay minus 1).
   * - ``0x0C``
     - CH_TIMING
     - RW
     - 0
     - ``[9:0]`` ARM_TIMEOUT, ``[26:16]`` HOLDOFF (samples).
   * - ``0x10``
     - GATE_TOTAL
     - RW
     - 0
     - ``[11:0]`` start, ``[27:16]`` end, 12-bit two's complement, ``[31]``
       ENABLE.
   * - ``0x14``
     - GATE_SHORT
     - RW
     - 0
     - As GATE_TOTAL.
   * - ``0x18``
     - GATE_TAIL1
     - RW
     - 0
     - As GATE_TOTAL.
   * - ``0x1C``
     - GATE_TAIL2
     - RW
     - 0
     - As GATE_TOTAL.
   * - ``0x20``
     - GATE_TAIL3
     - RW
     - 0
     - As GATE_TOTAL.
   * - ``0x24``
     - PEAK_WINDOW
     - RW
     - 0
     - As GATE_TOTAL.
   * - ``0x28``
     - CH_TOT
     - RW
     - 0
     - ``[13:0]`` TOT_THR (LSB, unsigned).
   * - ``0x2C``
     - CH_PILEUP
     - RW
     - 0
     - ``[7:0]`` PRE_WINDOW, ``[15:8]`` POST_WINDOW (samples), ``[29:16]``
       PU_THR (LSB, 0 turns the inspector off).
   * - ``0x30``
     - CH_DRIFT
     - RW
     - 0
     - ``[15:0]`` DRIFT_DIST, ``[31:16]`` DRIFT_SLOPE (10.6 LSB).
   * - ``0x34``
     - CH_BL_REF
     - RW
     - 0
     - ``[19:0]`` BL_REF (14.6), ``[31]`` capture the reference when RUN
       rises.
   * - ``0x38``
     - CH_SHIFT
     - RW
     - 0
     - ``[15:0]`` SHIFT_LIMIT (10.6 LSB, 0 turns reason SHIFT off).
   * - ``0x3C``
     - CH_FAULT
     - RW
     - 0
     - ``[7:0]`` OVR_RUN_LIMIT, ``[23:8]`` STUCK_WINDOW (samples),
       ``[25:24]`` NOISE_BITS.
   * - ``0x40``
     - CH_RECOVER
     - RW
     - 0
     - ``[0]`` RECOVER, ``[7:4]`` CUT_BACK, ``[10:8]`` FIT_LOG2, ``[25:16]``
       RECOVER_MIN (section Pile-up recovery).
   * - ``0x44``
     - CH_RECOVER_MARGIN
     - RW
     - 0
     - ``[13:0]`` RECOVER_MARGIN (LSB).
   * - ``0x48``
     - CH_RECOVER_FIT01
     - RW
     - 0
     - ``[15:0]`` F0, ``[31:16]`` F1 (unsigned, 2^-16).
   * - ``0x4C``
     - CH_RECOVER_FIT23
     - RW
     - 0
     - ``[15:0]`` F2, ``[31:16]`` R3 (unsigned, 2^-16).
   * - ``0x50``
     - CH_RECOVER_CHECK
     - RW
     - 0
     - ``[13:0]`` CHECK_MARGIN (LSB, 0 turns the decay test off),
       ``[31:16]`` R32 (unsigned, 2^-16).
   * - ``0x60``
     - CH_LANE_STATUS
     - W1C
     - 0
     - ``[13:0]`` STUCK bits, ``[16]`` OVR_FAULT, ``[17]`` GAP_SEEN (any
       invalid sample since cleared). GAP_SEEN is set at the edge that takes
       an invalid sample.
   * - ``0x64``
     - CH_BASELINE
     - RO
     - 0
     - ``[19:0]`` current baseline, 14.6.

A write to ``GATE_TOTAL`` through ``PEAK_WINDOW`` is refused with PSLVERR and
leaves the shadow unchanged when start or end lies outside -64..1023 (the
12-bit values ``0x400`` to ``0xFBF``), or when ENABLE is set and
``end < start``. A disabled window may hold any offsets in range, and after
reset every window is disabled. A write to ``CH_RECOVER`` with ``FIT_LOG2``
above 4 is refused in the same way. Every other channel register write is
accepted, and the refusal does not depend on whether the channel is pending.
For example, ``0x8014_0FF8`` (ENABLE, start -8, end 20) is accepted,
``0x0000_0001`` (disabled, start 1, end 0) is accepted, and ``0x8000_0001``
(ENABLE, start 1, end 0) and ``0x0400_0000`` (end 1024) are refused.

Ring registers
~~~~~~~~~~~~~~

Offsets from the ring's base (``0x02000`` record, ``0x02040`` trace).

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 8 54

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x00``
     - BASE_LO
     - RW
     - 0
     - ``[31:8]`` base ``[31:8]``; ``[7:0]`` read 0.
   * - ``0x04``
     - BASE_HI
     - RW
     - 0
     - ``[7:0]`` base ``[39:32]``.
   * - ``0x08``
     - SIZE
     - RW
     - 0
     - ``[24:8]`` size in bytes; ``[7:0]`` read 0. 0 or above 16 MiB is
       refused.
   * - ``0x0C``
     - HEAD
     - RO
     - 0
     - ``[23:0]`` head offset.
   * - ``0x10``
     - TAIL
     - RW
     - 0
     - ``[23:0]`` tail offset, a multiple of 32 below SIZE, else refused.
   * - ``0x14``
     - RING_CTRL
     - RW
     - 0
     - ``[0]`` ENABLE.
   * - ``0x18``
     - RING_STATUS
     - RO
     - 1
     - ``[0]`` IDLE, ``[1]`` STOPPED, ``[2]`` FULL (last record was dropped
       as full), ``[7:4]`` bursts in flight.
   * - ``0x1C``
     - FLUSH_TIMEOUT
     - RW
     - 256
     - ``[15:0]`` cycles, 0 taken as 1.
   * - ``0x20``
     - IRQ_THRESHOLD
     - RW
     - 0
     - ``[23:0]`` bytes; 0 disables.
   * - ``0x24``
     - ERR_ADDR_LO
     - RO
     - 0
     - Address ``[31:0]`` of the failed burst.
   * - ``0x28``
     - ERR_ADDR_HI
     - RO
     - 0
     - ``[7:0]`` address ``[39:32]``, ``[17:16]`` the response.
   * - ``0x2C``
     - WRITTEN
     - RO
     - 0
     - Records (or traces) whose burst was OKAY.
   * - ``0x30``
     - DROP_FULL
     - RO
     - 0
     - Dropped because the ring was full.
   * - ``0x34``
     - DROP_ERROR
     - RO
     - 0
     - Dropped by an error response or while stopped.
   * - ``0x38``
     - DROP_DISABLED
     - RO
     - 0
     - Discarded while disabled.

``0x02080`` DMA_PROTOCOL_ERRORS (RO) counts write responses that matched no
burst in flight. Counters saturate at ``0xFFFFFFFF``. Accesses to the DMA page
take two wait states, and a read returns the value a register holds before
edge ``c - 1``, for a read that completes at edge ``c``.

Waveform capture registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The capture page runs from ``0x03000`` to ``0x030FF``. The rest of its region
answers PSLVERR, and so does the whole region when ``ENABLE_WAVE = 0``.
Counters saturate at ``0xFFFFFFFF``.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x03000``
     - WAVE_SHAPE
     - RW
     - ``0x00100100``
     - ``[10:0]`` LENGTH, samples in a trace. ``[22:16]`` PRE, samples before
       the trigger sample. Refused when LENGTH is 0 or above 1,024, when PRE
       is above 64, or when PRE is not below LENGTH.
   * - ``0x03004``
     - WAVE_STATUS
     - RO
     - 0
     - ``[1:0]`` engine busy, one bit per engine.
   * - ``0x03008``
     - WAVE_SEQUENCE
     - RO
     - 0
     - ``[15:0]`` sequence number of the next trace taken.
   * - ``0x0300C``
     - WAVE_TAKEN
     - RO
     - 0
     - Traces taken by an engine.
   * - ``0x03010``
     - WAVE_SKIPPED
     - RO
     - 0
     - Candidates skipped because both engines were busy.
   * - ``0x03040 + 4*c``
     - WAVE_PRESCALE
     - RW
     - 0
     - ``[15:0]`` prescale ``N`` of channel ``c``. A write sets the channel's
       count to 0.

Counter registers
~~~~~~~~~~~~~~~~~

Offsets from ``0x04000 + 0x40*c``. The words ``0x00`` to ``0x1C`` hold the
channel's part of the latched set of section Rates and live time. The running
counters at ``0x20`` and ``0x24`` count from reset.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 8 54

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x00``
     - LIVE_LO
     - RO
     - 0
     - Live cycles ``[31:0]`` of the latched interval.
   * - ``0x04``
     - DEAD_LO
     - RO
     - 0
     - Dead cycles ``[31:0]``.
   * - ``0x08``
     - LIVE_DEAD_HI
     - RO
     - 0
     - ``[15:0]`` live ``[47:32]``, ``[31:16]`` dead ``[47:32]``.
   * - ``0x0C``
     - GAMMA
     - RO
     - 0
     - Records of class GAMMA, not vetoed.
   * - ``0x10``
     - NEUTRON
     - RO
     - 0
     - Records of class NEUTRON, not vetoed.
   * - ``0x14``
     - AMBIGUOUS
     - RO
     - 0
     - Records of class AMBIGUOUS, not vetoed.
   * - ``0x18``
     - REJECT
     - RO
     - 0
     - Records of class REJECT, not vetoed.
   * - ``0x1C``
     - VETOED
     - RO
     - 0
     - Vetoed records of any class.
   * - ``0x20``
     - TRIGGERS
     - RO
     - 0
     - Triggers of the channel (events that took a slot).
   * - ``0x24``
     - ROB_DROP
     - RO
     - 0
     - Events of the channel dropped at the reorder buffer.

Rate registers
~~~~~~~~~~~~~~

The rate page runs from ``0x04400`` to ``0x044FF``, and the rest of the region
up to ``0x04FFF`` answers PSLVERR. Reads of the rate page and of the words
``0x00`` to ``0x1C`` of the counter pages take one wait state and return the
value a register holds before edge ``c - 1``, for a read that completes at
edge ``c``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 8 52

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x04400``
     - RATE_LATCHES
     - RO
     - 0
     - Latches since reset, wrapping.
   * - ``0x04404``
     - RATE_SEQUENCE
     - RO
     - 0
     - ``[15:0]`` ``SEQUENCE`` of the first record after the latch, which is
       the number of records handed over before the latch edge, modulo 2^16.
   * - ``0x04408``
     - ELAPSED_LO
     - RO
     - 0
     - Elapsed cycles ``[31:0]`` of the latched interval.
   * - ``0x0440C``
     - ELAPSED_HI
     - RO
     - 0
     - ``[15:0]`` elapsed ``[47:32]``.
   * - ``0x04410``
     - ROB_DROPS
     - RO
     - 0
     - Events dropped at the reorder buffer in the interval, all channels.
   * - ``0x04414``
     - RING_DROPS
     - RO
     - 0
     - Records dropped at the record ring in the interval.
   * - ``0x04420``
     - ALARM_WINDOW
     - RW
     - 0
     - Window length in cycles. 0 turns the alarm off.
   * - ``0x04424``
     - ALARM_THRESHOLD
     - RW
     - 0
     - Neutron records in a window that fire the alarm. 0 turns it off.
   * - ``0x04428``
     - ALARM_STATUS
     - W1C
     - 0
     - ``[0]`` ALARM, set when the alarm fires.
   * - ``0x04440 + 4*r``
     - REASON_r
     - RO
     - 0
     - Records with reject reason ``r`` (0 to 11, section Close-time flags)
       in the interval.
   * - ``0x04480 + 4*c``
     - RECOVERED_c
     - RO
     - 0
     - Records of channel ``c`` (0 to 15) with ``RECOVERED`` set in the
       interval.
   * - ``0x044C0 + 4*c``
     - LED_c
     - RO
     - 0
     - Records of channel ``c`` (0 to 15) with ``LED`` set in the interval.

Coincidence registers
~~~~~~~~~~~~~~~~~~~~~

The coincidence page runs from ``0x05000`` to ``0x050FF``, and the rest of its
region answers PSLVERR, as does the whole region when ``ENABLE_COINC = 0``.
Accesses take one wait state.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 8 52

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x05000``
     - COINC_WINDOW
     - RW
     - 0
     - ``[7:0]`` window ``W`` in samples.

Tree registers
~~~~~~~~~~~~~~

Node ``i`` of tree ``j`` in bank ``b`` has its low word at
``0x10000 + 0x1000*b + 0x100*j + 8*i`` and its high word 4 bytes above. A node
read returns the stored word. Reads of the active bank or a held bank are
refused, because they would take table read cycles from the evaluators.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 8 54

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x12000``
     - TREE_CTRL
     - CMD
     - 0
     - Write ``[1:0]`` command (1 SWAP, 2 VALIDATE, 3 CLEAR), ``[4]`` bank
       (VALIDATE and CLEAR). A write with command 0 completes with OKAY and
       has no effect, whatever its other bits.
   * - ``0x12004``
     - TREE_STATUS
     - RO
     - 0
     - ``[0]`` active bank, ``[2:1]`` bank valid, ``[4:3]`` bank held,
       ``[6:5]`` bank failed, ``[8:7]`` bank CLEARED since reset, ``[9]``
       WALK, a CLEAR walk runs (section Load rules). Bits 7 to 9 read 0
       without the fit.
   * - ``0x12008``
     - TREE_FAULTS
     - RO
     - 0
     - Table faults counted.
   * - ``0x12010``
     - BANK0_TREES
     - RW
     - 0
     - ``[3:0]`` tree count, 1 to 8.
   * - ``0x12014``
     - BANK0_NEUTRON_THR
     - RW
     - 0
     - ``[15:0]`` signed.
   * - ``0x12018``
     - BANK0_GAMMA_THR
     - RW
     - 0
     - ``[15:0]`` signed.
   * - ``0x12020``
     - BANK1_TREES
     - RW
     - 0
     - As bank 0.
   * - ``0x12024``
     - BANK1_NEUTRON_THR
     - RW
     - 0
     - As bank 0.
   * - ``0x12028``
     - BANK1_GAMMA_THR
     - RW
     - 0
     - As bank 0.

Fit registers
~~~~~~~~~~~~~

The fit tables exist only with ``ENABLE_FIT = 1``. Without the fit the whole
region from ``0x20000`` to ``0x3FFFF`` answers PSLVERR, as it always did. The
address of weight word ``i`` of phase ``p`` of channel ``c`` in bank ``b`` is
``0x20000 + 0x8000*b + 0x800*c + 0x200*p + 4*i``, with ``i`` 0 to 127. The
rules of section Load rules decide every write.

.. list-table::
   :header-rows: 1
   :widths: 26 20 8 8 38

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x20000 + 0x8000*b + 0x800*c + 0x200*p + 4*i``
     - FIT_WEIGHT
     - RW
     - none
     - ``[15:0]`` w1, ``[31:16]`` w2, both signed. Not reset (RAM).
   * - ``0x30000 + 0x1000*b + 0x200*p + 4*i``
     - FIT_WEIGHT_ALL
     - WO
     - none
     - Writes the word to entry ``i`` of phase ``p`` of bank ``b`` in every
       channel. Reads 0.
   * - ``0x32000 + 0x100*b + 4*c``
     - FIT_SETTING
     - RW
     - 0
     - ``[11:0]`` FIT_START (12-bit two's complement), ``[23:16]``
       FIT_LEN, ``[31]`` FIT (section Template fit).
   * - ``0x32040 + 0x100*b``
     - FIT_SETTING_ALL
     - WO
     - 0
     - Writes the setting of bank ``b`` of every channel. Reads 0.

Any other address of the region answers PSLVERR and reads 0. For example,
``0x8080_0FF8`` (FIT, FIT_LEN 128, FIT_START -8) is accepted and ends the
window at 119, ``0x8080_0384`` (FIT_START 900, FIT_END 1027) is refused, and
``0x0000_0384`` is accepted, because a fit that is off may hold a window that
would end past 1023.

LED registers
~~~~~~~~~~~~~

The LED page runs from ``0x06000`` to ``0x062FF``: the global registers below
from ``0x06000``, and the page of channel ``c`` at ``0x06100 + 0x20*c``.
Within the page an address that names no register reads 0 and ignores writes,
and ``0x06300`` to ``0x06FFF`` answers PSLVERR. A refused write changes
nothing. The unit may insert wait states.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 12 50

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x06000``
     - LED_CTRL
     - RW
     - 0
     - ``[0]`` ENABLE, ``[1]`` TRACK, ``[2]`` SCALE (section Gain and
       scaling for its refusal).
   * - ``0x06004``
     - LED_FIRE
     - CMD
     - 0
     - Write ``[0] = 1`` to fire. Reads 0.
   * - ``0x06008``
     - LED_PERIOD
     - RW
     - 8192
     - Period in edges, 8,192 to 2^32-1. A smaller value is refused.
   * - ``0x0600C``
     - LED_WIDTH
     - RW
     - 1
     - ``[7:0]`` pulse width, 1 to 255. 0 is refused.
   * - ``0x06010``
     - LED_DELAY
     - RW
     - 0
     - ``[10:0]`` window start after the fire, 0 to 2,047.
   * - ``0x06014``
     - LED_WINDOW
     - RW
     - 1
     - ``[7:0]`` window length, 1 to 255. 0 is refused.
   * - ``0x06018``
     - LED_MASK
     - RW
     - 0
     - ``[15:0]`` channels lit by the LED.
   * - ``0x0601C``
     - LED_AVG
     - RW
     - 0
     - ``[3:0]`` log2 of the block size, 0 to 10. A larger value is refused.
   * - ``0x06020``
     - LED_SMOOTH
     - RW
     - 0
     - ``[2:0]`` log2 of the smoothing divisor.
   * - ``0x06024``
     - LED_LOW
     - RW
     - 0
     - Lowest good TOTAL, signed.
   * - ``0x06028``
     - LED_HIGH
     - RW
     - ``0x7FFFFFFF``
     - Highest good TOTAL, signed.
   * - ``0x0602C``
     - GAIN_MIN
     - RW
     - 0
     - ``[15:0]`` lowest gain an update writes.
   * - ``0x06030``
     - GAIN_MAX
     - RW
     - ``0xFFFF``
     - ``[15:0]`` highest gain an update writes.
   * - ``0x06034``
     - LED_MISS_LIMIT
     - RW
     - 0
     - ``[15:0]`` run length that sets MISS. 0 turns MISS off.
   * - ``0x06038``
     - LED_FIRES
     - RO
     - 0
     - Fires since reset, wrapping.
   * - ``0x0603C``
     - LED_TIME_LO
     - RO
     - 0
     - ``C[31:0]`` of the last fire.
   * - ``0x06040``
     - LED_TIME_HI
     - RO
     - 0
     - ``[15:0]`` ``C[47:32]`` of the last fire.
   * - ``0x06044``
     - LED_ALARM_MISS
     - W1C
     - 0
     - ``[15:0]`` MISS of each channel.
   * - ``0x06048``
     - LED_ALARM_RANGE
     - W1C
     - 0
     - ``[15:0]`` RANGE of each channel.
   * - ``0x0604C``
     - LED_STATUS
     - RO
     - 0
     - ``[15:0]`` pending channels, ``[16]`` an update in flight.
   * - ``0x06100 + 0x20*c``
     - GAIN
     - RW
     - ``0x4000``
     - ``[15:0]`` gain, 14 fraction bits. Refused while TRACK is set.
   * - ``+ 0x04``
     - LED_REF
     - RW
     - 0
     - Reference mean, unsigned. 0 keeps the channel from being updated.
   * - ``+ 0x08``
     - LED_MEAN
     - RO
     - 0
     - ``M`` of the last block.
   * - ``+ 0x0C``
     - LED_MISS
     - RO
     - 0
     - ``[15:0]`` MISS fires, saturating.
   * - ``+ 0x10``
     - LED_BUSY
     - RO
     - 0
     - ``[15:0]`` BUSY fires, saturating.
   * - ``+ 0x14``
     - LED_OUTLIER
     - RO
     - 0
     - ``[15:0]`` LED events out of band, saturating.
   * - ``+ 0x18``
     - LED_RUN
     - RO
     - 0
     - ``[15:0]`` current run, saturating.
   * - ``+ 0x1C``
     - LED_BLOCK
     - RO
     - 0
     - ``[10:0]`` good events in the current block.

Histogram registers
~~~~~~~~~~~~~~~~~~~

The histogram control page ends at ``0x080FF`` and the boundary registers at
``0x0C4FF``. Within them an address that names no register reads 0 and ignores
writes, and the rest of each region answers PSLVERR. The boundary region
answers PSLVERR as a whole when ``ENABLE_PSD_MAP = 0``. A register read
returns the value the register holds before edge ``c - 1``, for a read that
completes at edge ``c``, the edge at which the unit decides it (section
Snapshot and clear).

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 8 52

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x08000``
     - HIST_CTRL
     - CMD
     - 0
     - Write ``[1:0]`` command: 0 none, 1 SNAPSHOT, 2 CLEAR. Command 3 is
       refused. Reads 0.
   * - ``0x08004``
     - HIST_STATUS
     - RO
     - 0
     - ``[0]`` LIVE_BANK, ``[1]`` CLEARING.
   * - ``0x08008``
     - HIST_SNAP_SEQUENCE
     - RO
     - 0
     - ``[15:0]`` sequence number of the first record after the last
       snapshot.
   * - ``0x08040 + 4c``
     - HIST_SHIFT
     - RW
     - 0
     - ``[4:0]`` SHIFT of channel ``c``, 0 to 31.
   * - ``0x0C000 + 0x200*p + 4i``
     - PSD_BOUNDARY
     - RW
     - 0
     - ``[15:0]`` boundary ``P[i]`` of bank ``p``, ``i`` from 0 to 126.
       Offset ``0x1FC`` of a bank (``i = 127``) reads 0 and ignores writes.
   * - ``0x0C400``
     - PSD_CTRL
     - CMD
     - 0
     - Write ``[0] = 1`` to SWAP the boundary banks. Reads 0.
   * - ``0x0C404``
     - PSD_STATUS
     - RO
     - 0
     - ``[0]`` active bank, ``[2:1]`` bank held by records still searching.
   * - ``0x0C408``
     - PSD_SWAP_SEQUENCE
     - RO
     - 0
     - ``[15:0]`` sequence number of the first record after the last swap.

The histogram window at ``0x80000`` to ``0xFFFFF`` reads the frozen bank and
is read-only. Every write to it is refused.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Address
     - Bin
   * - ``0x80000 + 0x2000*(3c + k) + 4b``
     - Spectrum bin ``b`` of channel ``c`` and class ``k`` (0 GAMMA,
       1 NEUTRON, 2 AMBIGUOUS).
   * - ``0xE0000 + 0x200*e + 4r``
     - Map bin of energy ``e`` and ratio ``r``. Refused when
       ``ENABLE_PSD_MAP = 0``.

Error outcomes
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome and counter
   * - Invalid sample
     - Replaced by the baseline, channel dead; GAP reason when in an event's
       span; ``GAP_SEEN``.
   * - Over-range sample in a span
     - OVERRANGE reason.
   * - Total zero or negative, tail negative
     - NONPOS or NEG_TAIL reason.
   * - RATIO node with ``Y <= 0``
     - Reject leaf, FOREST reason.
   * - Sixth test
     - Reject leaf, TABLE and FOREST reasons, ``TREE_FAULTS``, TABLE_FAULT
       interrupt.
   * - Reorder buffer full at close
     - Event dropped, ``ROB_DROP``, ROB_DROP interrupt.
   * - Ring full
     - Record dropped, ``DROP_FULL``, RING_DROP interrupt.
   * - Ring disabled
     - Record discarded, ``DROP_DISABLED``, RING_DROP interrupt.
   * - SLVERR or DECERR
     - Ring stopped, ``ERR_ADDR``, ``DROP_ERROR``, REC_ERROR or TRC_ERROR.
   * - Write response for no burst in flight
     - Ignored, ``DMA_PROTOCOL_ERRORS``.
   * - Both capture engines busy at a candidate trigger
     - Trace skipped, ``CAPTURED`` 0, ``WAVE_SKIPPED``.
   * - Gate or peak window written with an offset outside -64..1023, or
       enabled with ``end < start``
     - PSLVERR, shadow unchanged.
   * - ``CH_RECOVER`` written with ``FIT_LOG2`` above 4
     - PSLVERR, shadow unchanged.
   * - Refused APB write
     - PSLVERR, no change.
   * - Fit setting or weight write to the active or a held bank, or a fit
       setting with a window out of range
     - PSLVERR, no change. The bank's failed flag is set when it is neither
       active nor held.
   * - VALIDATE of a bank with ``FIT`` set in some channel before a CLEAR of
       that bank has completed since reset
     - PSLVERR, the bank stays loading.
   * - Fit region access with ``ENABLE_FIT = 0``
     - PSLVERR, no change. A refused read returns 0.
   * - ``SNAPSHOT``, ``CLEAR`` or window read while a clear runs
     - PSLVERR, no change. A refused read returns 0.
   * - Boundary write to the active bank
     - PSLVERR, no change.
   * - Window write, ``HIST_CTRL`` command 3
     - PSLVERR, no change.
   * - Map window read with ``ENABLE_PSD_MAP = 0``
     - PSLVERR, returns 0.
   * - Count at ``0xFFFFFFFF``
     - The bin stays at ``0xFFFFFFFF``.
   * - Rate or coincidence access outside its page
     - PSLVERR, no change. A refused read returns 0.
   * - Rate count at ``0xFFFFFFFF``
     - The count stays at ``0xFFFFFFFF`` until the next latch restarts it.
       Elapsed, live and dead wrap at 2^48.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - TAIL write in the cycle the head advances
     - Both take effect. The full check uses the new values from the next
       cycle.
   * - SWAP in the cycle a trigger latches the bank
     - The trigger latches the old bank, with its fit settings and weights.
   * - Weight read of a bank while the channel's fit reads that memory
     - Waits for a free cycle, at most 160 cycles.
   * - Fit access, VALIDATE or CLEAR while a CLEAR walk runs
     - Waits until the walk has ended, then decided as usual.
   * - Tree node access, SWAP or any other register while a CLEAR walk runs
     - Not delayed by the walk.
   * - Commit that changes ``CH_CTRL.FIT_RECORD`` around a channel's events
     - Each event's record follows the value latched at its own trigger, and
       bit 237 tells which fields it holds.
   * - Table write in the cycle a trigger latches that bank
     - The bank is not held before the trigger, so the write is decided on
       the bank's state before that edge: a write to the inactive bank is
       accepted and the trigger takes the active bank.
   * - COMMIT in the cycle a channel arms
     - The arm uses the old set; the channel takes the new set at the end of
       the event.
   * - COMMIT in the cycle a channel takes a set
     - A COMMIT completing at edge ``j + 3`` of the take at index ``j`` leaves
       the channel pending, and it takes the shadow again when next idle. One
       completing at edge ``j + 2`` or earlier while the channel is pending is
       served by the take at ``j``.
   * - TIME_CTRL arm write in the PPS load cycle
     - The arm waits for the next PPS edge.
   * - Two channels closing in one cycle
     - Admitted in channel order, lowest first, in successive cycles.
   * - Record retired in the cycle an event is admitted to a full buffer
     - The event is dropped. The freed entry is available from the next cycle.
   * - ``CLASS_LATENCY_MAX`` write in the cycle a class becomes known
     - That latency is discarded.
   * - Completion before admission
     - A slot completes only after its admission is resolved.
   * - Error response while later bursts of the same ring are in flight
     - All their records are error drops, whatever their responses.
   * - ENABLE set while the ring has bursts in flight after an error
     - Refused with PSLVERR.
   * - Ring register write in the cycle of that ring's error response
     - The write takes effect first, then the error. A write that clears
       ``ENABLE`` counts the staged records as ``DROP_DISABLED``, and an
       ``ENABLE`` write leaves the ring stopped.
   * - Write response in the cycle of its own address handshake
     - It matches no burst and is counted in ``DMA_PROTOCOL_ERRORS``.
   * - Write responses of both rings in one order or the other
     - Free. Each ring's head follows its own issue order.
   * - Capture candidates of several channels at one edge
     - They take the free engines in channel order, lowest first, and the
       rest are skipped.
   * - Trace's last beat taken at the edge before a decision
     - The engine is free for that decision.
   * - ``WAVE_PRESCALE`` write at edge ``t + 11`` of a trigger of that channel
     - The trigger is judged with the old count, then the count is 0.
   * - ``WAVE_SHAPE`` write at a decision edge
     - The decision takes the old shape.
   * - Records in one histogram bin at any spacing
     - Each is counted.
   * - Record handed over at the edge a ``SNAPSHOT`` completes
     - Counted in the bank that becomes frozen.
   * - Record handed over at the edge a boundary ``SWAP`` completes
     - Searched with the old boundary bank.
   * - ``HIST_SHIFT`` write at the edge a record of that channel is handed over
     - The record takes the old shift.
   * - Window read or ``CLEAR`` while records from before the snapshot are
       still being counted in the frozen bank
     - Waits until they are counted, then reads or clears them too.
   * - Boundary write to the inactive bank while records still search with it
     - Waits until they are done, at most 40 cycles after the swap.
   * - Records handed over while a clear runs
     - Counted in the live bank. The clear touches only the frozen bank.
   * - Record handed over at the latch edge ``k + 2``
     - Counted in the new interval. Its ``SEQUENCE`` equals the latched
       ``RATE_SEQUENCE``.
   * - Ring drop or reorder-buffer drop at the latch edge
     - Counted in the new interval.
   * - PPS latch while the record ring is full
     - Nothing special. Each record dropped as full is counted in
       ``RING_DROPS`` and in its class count, both in the interval of its
       handover.
   * - Two PPS edges before the host reads the latched set
     - The second set replaces the first. ``RATE_LATCHES`` shows the jump.
   * - Latched register read completing at edge ``k + 3`` or ``k + 4``
     - Returns the previous set. From ``k + 5`` on it returns the new one.
   * - ``ALARM_STATUS`` clear near the firing for a record handed over at
       edge ``d``
     - A clear that completes at edge ``d + 1`` leaves the status set, and one
       that completes at ``d + 2`` or later clears it.
   * - Alarm register write at the handover edge of a neutron record
     - The record counts in the new window.
   * - Neutron record that reaches the threshold on the last edge of a window
     - The alarm fires. The next record starts the next window's count.
   * - ``COINC_WINDOW`` write at edge ``t + 11`` of a trigger
     - The trigger takes the new window.

Use-case settings
-----------------

The use cases of the block's requirements were measured with the channel
settings below, written by the top-level testbench and committed on every
channel. They are a starting point for a real detector, not defaults: every
register still resets as in section Register map. The standard set suits
pulses of 300 to 3,000 LSB with 3 LSB rms noise.

.. list-table:: Standard channel set
   :header-rows: 1
   :widths: 20 16 64

   * - Register
     - Value
     - Meaning
   * - CH_CTRL
     - ``0x0000_0061``
     - ENABLE, ``BL_LOG2`` 6, ``TAIL_SEL`` 0 (tail1).
   * - CH_ARM
     - ``0x0100_0028``
     - ``ARM_THR`` 40 LSB, ``FREEZE_TIMEOUT`` 256.
   * - CH_CFD
     - ``0x0000_0210``
     - Fraction 16/64, delay 3.
   * - CH_TIMING
     - ``0x0040_0020``
     - ``ARM_TIMEOUT`` 32, ``HOLDOFF`` 64.
   * - GATE_TOTAL to GATE_TAIL3
     - enabled
     - Total [-8, 199], short [-8, 12], tail1 [13, 199], tail2 [30, 199],
       tail3 [60, 199].
   * - PEAK_WINDOW
     - enabled
     - [-4, 20].
   * - CH_TOT
     - 40
     - ``TOT_THR`` 40 LSB.
   * - CH_PILEUP
     - ``0x3FFF_0000``
     - ``PU_THR`` at its top, so that clean runs see no pile-up.
   * - CH_BL_REF
     - lane offset
     - The lane's offset in 14.6.
   * - CH_SHIFT
     - ``0xFFFF``
     - SHIFT only for a level far off the baseline.

The use cases differ from it as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Use case
     - Settings
   * - 1, rate
     - The standard set on every channel and the two-band forest of
       ``shape_forest`` in the testbench (eight trees, a peak test, then
       tail1 against total, so ``k`` is at most 2). Record ring of 16 KiB, AXI
       ready low half the time in runs of up to 1,000 cycles. On the full
       build ``COINC_WINDOW`` is 255.
   * - 2, faults
     - The standard set with every detector on: ``CH_ARM`` ``0x03E8_0028``
       (``FREEZE_TIMEOUT`` 1,000), ``HOLDOFF`` 300, tail3 off, ``CH_PILEUP``
       ``0x0028_40FF`` (``PU_THR`` 40 LSB, post-gate window 64, pre-gate
       window 255), ``CH_DRIFT`` ``0x0100_0A00`` (``DRIFT_DIST`` 40 LSB,
       ``DRIFT_SLOPE`` 4 LSB), ``CH_SHIFT`` 640 (10 LSB), ``CH_FAULT``
       ``0x0300_0064`` (``OVR_RUN_LIMIT`` 100, stuck windows off,
       ``NOISE_BITS`` 3). The span's stuck verdict stands in for the stuck
       windows, because a window that ends on a pulse's first samples sees its
       middle bits constant under a changing top bit.
   * - 3, misclassification
     - The standard set with ``BL_LOG2`` 8 and the use-case forest of the
       testbench, whose floating-point twin is the reference classifier.
   * - 3, live time
     - The standard set with ``CH_CTRL`` ``0x0080_0081`` (``BL_LOG2`` 8,
       ``TAIL_GUARD`` 128), ``CH_ARM`` ``0x8400_0028`` (``ARM_THR`` 40,
       ``FREEZE_TIMEOUT`` 1,024, ``STEP_ARM`` set) and ``CH_TIMING``
       ``0x0040_0006`` (``ARM_TIMEOUT`` 6). Live time holds within 0.1% at 2
       Mcps per channel only with ``STEP_ARM`` set. With the level re-arm
       alone it misses (section Arm and the block's known issues).
   * - 4, reconfiguration
     - The standard set, with tree-bank swaps, channel commits, boundary-bank
       swaps and PPS latches while counting.
   * - 5, capture
     - The standard set with ``CAPTURE`` on the selected channels and the
       prescale, length and pre-trigger samples of section Waveform capture
       registers; both rings enabled.
   * - 1 to 3 with pile-up recovery
     - The use case's set with ``PU_THR`` 40 LSB (use case 1 without the
       pre-gate and post-gate windows), ``CH_RECOVER`` ``0x0040_0421``
       (``RECOVER``, ``CUT_BACK`` 2, ``FIT_LOG2`` 4, ``RECOVER_MIN`` 64),
       ``CH_RECOVER_MARGIN`` 12, ``CH_RECOVER_FIT01`` ``0xC9E1_CEFE`` and
       ``CH_RECOVER_FIT23`` ``0xED81_C4E5`` (the fractions of a 40-sample
       decay) and ``CH_RECOVER_CHECK`` ``0x7307_0004`` (``CHECK_MARGIN`` 4
       LSB, ``R32`` 29447).
   * - 1 to 4 with the template fit
     - The use case's set, and in the bank of its forest the fit setting
       ``0x8080_0000`` (``FIT``, ``FIT_LEN`` 128, ``FIT_START`` 0) on every
       channel, with weights made by the recipe of section Template fit from
       the use cases' gamma and neutron shapes, taken through their CFD
       crossing with fraction 16/64 and delay 3. The window opens at the
       trigger sample, which with that CFD lies 2 to 3 samples after the
       start of the use cases' pulses, past their rise and peak. From there a
       clean pulse is a sum of the two exponentials that the templates hold,
       so an error of its timing moves it within the plane, not off it; a
       window that holds the rise leaves up to about 10% of a clean pulse's
       energy off the plane. The forest's last tree is the
       residual tree: a THRESHOLD node ``FIT_RESIDUAL >= 144``, twice the
       noise energy of the window at 3 LSB rms, whose TRUE child is a RATIO
       node ``128*FIT_RESIDUAL >= 1*FIT_ENERGY`` leading to a reject leaf, and
       every other child a leaf of score 0. Use case 2 adds pile-up recovery
       with the settings above.

LED settings of the use cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness lights a channel ``20`` samples after a fire, with an LED pulse of
the use case's shape. With the LED on, the use cases write ``LED_MASK``
``0xFFFF``, ``LED_PERIOD`` 8,192, ``LED_WIDTH`` 4, ``LED_DELAY`` 16,
``LED_WINDOW`` 16, ``LED_LOW`` and ``LED_HIGH`` at half and twice the LED's
nominal TOTAL, ``GAIN_MIN`` ``0x2000`` (0.5), ``GAIN_MAX`` ``0x7FFF`` and
``LED_MISS_LIMIT`` 16, and set ``ENABLE``, ``SCALE`` and ``TRACK``.

The drift run fixes its tracking settings from the arithmetic before it runs
(review LED4). Blocks of 16 fires (``LED_AVG`` 4) average the LED's 2% rms
spread to 0.5% a block. ``LED_SMOOTH`` 1 halves each correction, which leaves
0.5 x 0.58 = 0.29% rms of block noise in the gain and lags a ramp by about 1.5
updates of drift. A 10% ramp over 60 updates drifts 0.17% an update, so the
lag adds about 0.25%, and the expected rms gain error is about 0.4%. A 5% step
that falls inside a block is seen in part by that block's update, then halves
with each update (2.5, 1.25, 0.63%), so it falls below 1% within 4 updates of
the step. The run lasts 72 updates (1,152 fires, 9,437,184 cycles): 10 before
the ramp, the ramp over the next 60, and 2 after it, with the step on one
channel at update 40. The drift run adds use case 2's ``CH_PILEUP`` to use
case 3's set, so that physics pulses in the LED's gates do not bias the
blocks, and writes each channel's nominal LED TOTAL to ``LED_REF``.
