Design review
=============

The plan was reviewed by people who had no part in it, working from the
requirements and the plan alone. They worked concrete cases through it and
reported only faults they could show with a failing case. The table keeps each
finding, what was changed and the test or run that covers it. A second review
of the plan added findings R1 to R6.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - DR1
     - high
     - Forest latency. With ratio tests on every level all five tests ran
       after close: 39 cycles for an event alone, 41 for two closes together,
       mid forties for bursts. Parked contexts retrying on every mask change
       cut throughput to about 18 Mcps.
     - Five-stage pass, leaves held in the parent's word, level readiness
       with one failed pass per park, cancelled REJECT work. Latency is a
       table of post-close tests and burst size. The use-case forest keeps
       ratio tests in its last two levels.
     - ``tree_latency`` (k = 1 to 5 exact, bursts of 1 to 16 against the
       bound) and ``tree_rate`` (17.9 Mcps offered, one event per 28.2
       cycles achieved on eight full trees).
       Use case 1 latency maximum: ``top_poisson_min`` and the use-case run
       (``make top-long``) read ``CLASS_LATENCY_MAX``.
   * - DR2
     - high
     - Completion before admission. A forest done before close, with a short
       post-gate window, completed a slot while admission was still working
       through a burst, so the class landed on the previous event's entry.
     - A slot completes only after its admission is resolved. The map is
       written at admission and cleared at release. A checker asserts no
       completion for an unmapped slot.
     - ``rob_burst`` and ``rob_random`` (up to 16 closes in one cycle,
       results before admission, post-gate windows 0 and 2) and the bound
       reorder-buffer checker.
   * - DR3
     - high
     - Admission read the slot one cycle before its final bits were set, so
       records held pre-final integrals.
     - The close is the cycle the final mask becomes complete, and that cycle
       feeds the close-order FIFO.
     - Every top-level record compared with the reference model; ``gate_lag9``
       checks that no final bit rises before its value is exact and that the
       close follows the last final bit.
   * - DR4
     - high
     - One integrator set served two slots. A pulse after holdoff but inside
       the open gate's reach opened a second gate and corrupted one of them.
     - The channel stays dead until a new gate, opening up to 64 samples
       before its trigger, cannot overlap the open gate.
     - ``top_pulse_pairs_min``, ``gate_lag4``, ``gate_lag9``, ``gate_lag12``
       (spacing at the event-end limit) and the gate checker's one-open-gate
       assertion, which ``gate_checker`` shows firing.
   * - DR5
     - high
     - Lost wake-up. A parked context read the old mask in the cycle the final
       bit was written, parked again and was never woken.
     - Readiness is a level on the bits the context keeps.
     - ``tree_wake`` (final bits at every stage offset of parked contexts)
       and the forest checker's bound after close.
   * - DR6
     - high
     - A 0.1 LSB per cycle ramp under a frozen restorer added thousands of
       LSB-samples to a 200-sample tail and turned gammas into neutrons.
     - Drift judged at the trigger from distance to a reference and from
       slope. Shift across the event is a late field. See also R1.
     - ``fe_faults`` (slow and fast ramps of +/-200 LSB against distance and
       slope), ``trig_drift`` (DRIFT reason in the slots) and
       ``top_fault_drift_min``. The ramp that starts after the trigger is R1.
   * - DR7
     - high
     - Block reset with AXI open. Stale write responses after a reset wrapped
       the outstanding count and blocked every later burst.
     - ``rst_n`` resets the interconnect port too. Resetting the block alone
       needs disable and drain first. A response for no burst in flight is
       ignored and counted.
     - ``dma_reset`` and ``dma_error`` (resets in mid-traffic with the slave
       reset too, first-cycle access, disable and drain, left-over and stray
       responses counted) and the top-level reset tests.
   * - DR8
     - high
     - Post-gate pile-up and coincidence veto forced REJECT long after close,
       so the class came too late.
     - The class is fixed from close-time flags and the forest. Later
       verdicts are record fields.
     - Use case 1 latency run. ``pu_windows`` checks PU_POST at both ends of
       the post-gate window and that it never sets a reason;
       ``top_coinc_paddle`` checks the veto as a record field that leaves the
       class alone.
   * - DR9
     - medium
     - After SLVERR on one burst, the records of the following bursts in
       flight were counted by class but neither written nor dropped.
     - Every record of the failed burst and of the ring's later bursts in
       flight is an error drop. Re-enable only with nothing in flight.
     - ``dma_error`` (SLVERR and DECERR with up to eight bursts behind them,
       records plus drops equal records offered) and the top-level error
       test.
   * - DR10
     - medium
     - Live time counted the arm-to-trigger interval as live, a 0.4% error
       at 2 Mcps against a 0.1% limit.
     - Dead from the arm through the end of the event.
     - ``trig_random`` checks live and dead at every index against the
       reference, and ``trig_step_arm`` the live wait of the step arm. The
       use case 3 live-time runs with ``STEP_ARM`` set (``top_live_time_step``
       on both builds, its fractional-offset twin and ``make
       live-time-step-long``) meet 0.1% (``doc/results.rst``). With the level re-arm alone
       (``top_live_time_min``) the figure is missed, a known issue.
   * - DR11
     - medium
     - Long ready-low runs filled the reorder buffer in use case 1.
     - Ready-low runs of at most 1,000 cycles in the use case; 16 staged
       records plus 64 entries cover the 58 needed.
     - ``top_axi_backpressure_min`` and the use-case run (``make
       top-long``), zero drops; ``rob_full`` for drops
       counted under longer stalls; ``dma_rate`` (16 records staged while
       the address channel stalls).
   * - R1
     - high
     - A baseline ramp that starts 20 samples after the trigger adds 1,629 to
       tail and total of a 15% gamma, giving 27%, a neutron. Nothing at the
       trigger sees it and the late shift field cannot change the class.
     - The mean of the first 16 post-gate samples is compared with the
       frozen baseline, and an excess is reason SHIFT, which makes the event
       REJECT before the class is fixed.
     - ``top_fault_baseline_ramp_after_trigger_min`` (all eight ramp events
       SHIFT and REJECT, the eight without a ramp classed as before),
       ``pu_windows`` (mean at the limit and one step past it, both signs),
       and ``top_fault_ramp_after_trigger_case`` and ``_1`` to ``_4`` on both
       builds (ramps of 0.1 to 1 LSB a sample from up to 40 samples after
       the pulse, every ramp event SHIFT and REJECT).
   * - R2
     - high
     - With baseline -70, a stuck bit 12 reads 4,096 high on small positive
       samples. The range test needs 8,192 of range, so pulses below 4,096 LSB
       escape and a gamma's tail fraction rises to 22%.
     - A bit is also stuck when it keeps one value over a lane window while
       any higher-order bit changes. A stuck bit is sticky and rejects every
       later event of the lane.
     - ``fe_faults`` (bit 12 stuck at 1 on a -70 LSB baseline under 900 LSB
       pulses, where the range never exceeds 8,192, so only the new rule can
       flag it) and ``top_fault_stuck_bit_min``. Events that
       trigger before the first window that sees the bit ends are not
       flagged.
   * - R3
     - high
     - Both slots held, a third pulse cannot arm and is averaged into the
       baseline, raising it by about 10 LSB and turning a later neutron into a
       gamma.
     - The restorer also freezes on any sample above the arm threshold, with
       a timeout so a real baseline step recovers.
     - ``fe_freeze`` (the baseline moves at most 0.81 LSB with the freeze,
       1,176 LSB without it) and ``trig_events`` (the same case on the real
       trigger with both slots held, and a 250 LSB step tracked after the
       timeout).
   * - R4
     - medium
     - A noisy channel always has an open slot, so a commit that waits for no
       open slot never applies, and the higher threshold never takes effect.
     - A channel takes the new set at the end of its current event, before it
       can arm again. Open slots keep what they latched.
     - ``trig_events`` (with both slots held the commit is taken at the end of
       the event; on a noisy channel every commit is taken at an event
       end).
   * - R5
     - high
     - A disabled record ring held ready low once staging filled, stopping
       histograms, rates and the alarm. Staged records at disable or error had
       no defined outcome.
     - A disabled ring accepts, discards and counts every record. Staged
       records not yet in a burst are counted at disable or error.
     - ``dma_disable`` and the top-level disabled-ring test.
   * - R6
     - high
     - Writes to a bank that no slot held were accepted, then a trigger
       latched the half-written bank. A refused node left its old word and
       the bank could still be swapped in.
     - The active bank never takes writes. A write invalidates a bank, which
       is validated only after a complete load with no refused node. A swap
       to an invalid bank is refused.
     - ``tree_load`` (every refusal rule, VALIDATE, CLEAR and SWAP, the
       swap hold).
   * - C1
     - high
     - A bit that sticks between two events is judged only when its lane
       window ends, up to ``STUCK_WINDOW`` samples later. The events in
       between carry no STUCK reason and can be classed NEUTRON.
     - Every event is also judged on the raw samples of its own span, with
       the rule of the windows, as a close-time STUCK reason. The raw
       samples ride in the integrators' delay line (14 more bits on its 74
       entries, 1,036 flops a channel, about 1,180 with the verdict).
       That rule missed a bit that folds a pulse instead of clipping it (bit
       9 stuck at 0 under pulses peaking between 512 and 1,023 LSB, three
       events classed NEUTRON at 1 Mcps), and a lane whose level sits at the
       bit's edge. With ``PU_THR`` not 0 the span verdict also marks a bit
       that kept one value while the span falls by more than half its weight
       between two samples, or rises that far from a sample more than half
       the pile-up threshold below the baseline. A bit inside the noise that
       sticks or comes free inside the span is caught by a hold window of 32
       clean samples that may end 31 samples after the span (``NOISE_BITS``).
     - ``trig_stuck_span`` (use-case settings at 1 Mcps with 3 LSB noise:
       every event with a pulse after the fault is STUCK, none before it,
       and every event armed by the stuck bit itself),
       ``trig_stuck_edges`` (bits 7 to 10 at 0 and 1 under pulses just
       below and above both edges of their block: every crossing pulse
       STUCK, 96 of them by a step alone), ``top_fault_stuck_rate`` and
       ``top_fault_stuck_rate_min`` (every harmed event REJECT, none
       NEUTRON), ``gate_lag9`` (the verdict against the rule on random
       spans, and on spans folded by a stuck bit), ``trig_stuck_loose`` (bit
       2 sticking and coming free every 500 to 3,000 samples: every harmed
       event STUCK, no clean event flagged by the window) and
       ``trig_stuck_hold_edges`` (bit 2 sticking or coming free at each end
       of the span and of the window's reach).
   * - C2
     - medium
     - A gate with ``end < start`` meant disabled, while offsets outside
       -64..1023 gave undefined features, so a mistyped gate silently
       changed the event length and the features.
     - Each gate and the peak window have an ENABLE bit. A word with an
       offset outside -64..1023, or enabled with ``end < start``, is refused
       with PSLVERR and the shadow keeps its value.
     - ``csr_full`` (``gate_words``: every offset edge, enabled and not) and
       ``gate_lag9`` (disabled windows with offsets in either order).
   * - C3
     - high
     - With every gate and the peak window off and a short holdoff, an event
       ends before its trigger reaches the integrators. A commit taken then
       reached the integrators first, and the slot latched the new set.
     - A channel takes no set at indices ``t + 2`` to ``t + 8`` of a
       trigger, the indices at which it cannot arm either.
     - ``channel_commit`` (commits behind triggers of events of at most
       eight indices; it fails on the design without the hold).
   * - C4
     - high
     - A lane window that ended on the first samples of a fast rise, or on a
       muon's flat top without its decay, saw the top bits change while a
       middle bit held, and flagged that bit on a clean lane. At 1 Mcps this
       made every later event REJECT.
     - A full window ends only on a sample that is not over the arm
       threshold, so it never cuts a pulse and always holds its decay.
     - ``top_stuck_window_edges`` and ``top_stuck_window_edges_min`` (the
       256th sample on a pulse's first sample and on a muon's flat top), and
       ``fe_faults`` and ``trig_drift`` against the unit reference.
   * - C5
     - medium
     - A pulse that piled up late in an event left its tail near the arm
       threshold when the event ended. Noise then crossed the threshold
       upward, the CFD never fired and the arm timed out, so about 15% of
       arms at 2 Mcps were lost to timeouts and the live time was off by up to
       0.4%.
     - After an event the channel is re-armed only at the first valid index
       with the signal below half the arm threshold. The indices before it
       are dead.
     - ``trig_events`` (slow tails above half the threshold at the event
       end), ``trig_random`` and ``channel_random`` against the unit
       reference, and ``top_poisson_min`` and ``top_pulse_pairs_min``
       against the top-level model.
   * - W1
     - high
     - Pre-trigger samples of a trace. Waveform capture hears of a trigger 11
       cycles after the trigger sample, and a trace may start 64 samples
       before it. The gate delay line holds the conditioned signal, with the
       baseline taken off and gaps replaced, so it cannot give the raw words
       that use case 5 compares bit for bit.
     - A 128-row history of all sixteen raw lanes in one 1R1W memory, read at
       the address it writes, so every row comes out a fixed 131 cycles after
       its samples. Engines copy their lane at a fixed delay and never search.
     - ``wave_shapes`` (``PRE`` of 0, 16, 63 and 64 against the model's copy
       of the port samples) and ``wave_random``.
   * - W2
     - medium
     - Trace right after reset. The history memory is not reset, so a trace
       whose first samples predate reset copied rows of the previous run or
       random contents.
     - Rows read in the first 128 cycles after reset are replaced by zero, and
       the specification says a sample before index 0 is captured as 0.
     - ``wave_reset`` (trigger in the first cycles after reset with
       ``PRE = 64``, after a run that filled the history).
   * - W3
     - medium
     - Interleaved traces. Two engines that finish close together would send
       beats in turn, so the DMA master would pair beats of different traces
       into one slot and size the ring check from the wrong header.
     - The first engine to offer a beat owns the trace stream until its last
       beat. Engines that finish in the same cycle go in sequence order.
     - ``wave_shapes`` (two channels triggering at one edge) and
       ``wave_random`` against the model's order, checker ``a_owner_kept``.
   * - W4
     - medium
     - Captured bit late. Deciding the bit when a capture starts or ends
       would hold an event's completion for up to 1,200 cycles and fill the
       reorder buffer at 16 Mcps.
     - The bit is decided one cycle after the slot trigger, at edge
       ``t + 12``, and held as a level until the slot is released.
     - ``wave_random`` (every slot's bit checked every cycle), checkers
       ``a_decided_after_trigger`` and ``a_valid_held``.
   * - W5
     - medium
     - Cut trace in the trace ring. Clearing ``ENABLE`` or an error response
       after some bursts of a trace were written leaves those slots in the
       ring and moves the head past them, so the host reads the next header
       at the wrong place.
     - The head moves only to the end of the last whole item in an OKAY
       burst, so it never stops inside a trace. A trace cut by a disable after
       some of its slots were in bursts is written over from its first slot,
       and after an error writing restarts at the head. A trace that outgrows
       the space its header reserved is cut the same way.
     - ``dma_disable``, ``dma_error`` and ``dma_full`` (traces cut by a
       disable, by errors and by overlong sources, host memory checked up to
       every head read), ``dma_trace_cut`` and ``dma_trace_toggle`` (disables
       with a split trace staged or still arriving), and
       ``top_capture_ring_cases``, ``top_trace_cut_rewrite``,
       ``top_trace_cut_open`` and ``top_trace_ring_toggle`` at the top level.
   * - P1
     - high
     - A pulse that follows the event inside the 16 shift samples raises their
       mean past ``SHIFT_LIMIT``, so a good event becomes a SHIFT reject. A
       pulse starting just before the last shift sample reaches the threshold
       only a sample or two later.
     - The shift test abstains when the edge detector finds a steep edge in
       the 16 samples or the two after them, and on a gap among the 16. An
       edge is steep when the sample four indices before it stands less than
       half the threshold above the detector's level, so a slow ramp does not
       make the test abstain. An abstained test reads ``0x8000`` and sets no
       reason.
     - ``pu_windows`` (a following pulse at every offset from 95 to 120
       after the trigger, gaps at both ends of the samples and in the guard).
   * - P2
     - high
     - A plain threshold crossing misses pile-up on a tail that is still above
       it, and a plain slope test reads noise on a tail and the clipped fall of
       a saturated pulse as second edges.
     - The edge detector changes from falling to rising only when the sample
       stands ``PU_THR`` above the lowest level since the last peak, and back
       only when it drops ``PU_THR`` below the highest.
     - ``pu_noise`` (317 lone pulses with 3 LSB noise at ``PU_THR`` 40 LSB,
       49 of them saturated for 40 samples, and no pile-up found) and
       ``pu_random``.
   * - P3
     - medium
     - The recovery from an undershoot rose the threshold above the running
       minimum and read as a pulse in the next event's pre-gate window.
     - The detector's minimum is held at or above zero while falling.
     - ``pu_windows`` (a 300 LSB undershoot ending inside the post-gate
       window gives no edge at a threshold of 100 LSB) and ``pu_random``
       (steps of the level).
   * - P4
     - medium
     - The pre-gate window reaches up to 319 samples before the trigger, past
       the integrators' delay line, so the samples are gone when the trigger
       arrives.
     - A count of samples since the last rise runs on the delayed stream and
       is compared with ``PRE_WINDOW`` at the sample before the earliest gate.
     - ``pu_windows`` (edges at -320, -319, -65 and -64 with a 255-sample
       window).
   * - P5
     - medium
     - The pile-up results were held until the slot's next trigger. The
       reorder buffer's checker expects them to fall only after a release,
       and failed in ``top_poisson_min``.
     - Every pile-up result clears the cycle after its slot is released.
     - ``top_poisson_min`` with the reorder-buffer checker, the pile-up
       checker's hold and clear assertions, and ``pu_windows``.
   * - P6
     - medium
     - A commit taken while a slot waits in its post-gate window changes
       ``PU_THR``, and a detector on the delayed stream would apply it 75
       samples early.
     - The detector runs on the live stream with the active set, and only its
       rise and peak marks are delayed. The spec states the index at which a
       new threshold applies.
     - ``pu_windows`` (commit inside an open slot hides a later pulse) and
       ``pu_random`` (commits at random).
   * - H1
     - high
     - Read and write on one port. With the write a fixed distance after the
       read, some record spacing always lands a read on a write of the same
       memory (write three cycles after the read meets a record three cycles
       later), and one of the two accesses is lost.
     - Reads are issued on even cycles only and writes fall on odd ones. A
       record that arrives on an odd cycle waits one cycle, which the retire
       spacing of two cycles always allows.
     - ``hist_random`` (records at every spacing from 2 up, checked against
       the reference), checkers ``a_read_or_write`` and ``a_issue_even``.
   * - H2
     - high
     - Lost count on a repeated bin. A record two cycles behind one in the
       same bin reads the memory before the first write lands and writes the
       same count back.
     - The count is forwarded from the write stage when the keys match, so
       the second record adds to the value being written.
     - ``hist_rate`` (one record every two cycles, half of them in a few hot
       bins, every count exact), checker ``a_forwarded_base``.
   * - H3
     - high
     - Snapshot with records in flight. A record handed over just before the
       snapshot reaches its map bin up to 35 cycles later, so a window read
       or a clear started at once missed it or was overwritten by it.
     - Window reads and the start of a clear wait until 40 cycles after the
       snapshot. The specification states the wait.
     - ``hist_clear`` (reads of the latest records' bins and a clear right
       after each snapshot), checkers ``a_read_drained`` and
       ``a_clear_drained``.
   * - H4
     - high
     - Boundary write under a search. After a swap the old bank becomes
       writable, but records handed over before the swap still search with it
       for up to 22 cycles, so one record could be binned with boundaries of
       two contents.
     - The old bank is held from each record's capture until its search has
       read its last boundary, and a write to it waits. Holding from the
       search's first step was too late for a write right behind the swap.
     - ``hist_swap`` (400 swaps at both phases of the stream, each followed
       at once by a write to the old bank), checker ``a_boundary_free``.
   * - H5
     - medium
     - Window read at the end of a clear. A read is decided two cycles before
       it completes, so a read completing just after the clear ends still
       read the bank while the last rows were being zeroed.
     - Requests are refused by the edge at which they are decided, which the
       specification gives for each kind.
     - ``hist_clear`` (status, window read, snapshot and clear decided at
       every edge around the last edge of a clear).
   * - H6
     - low
     - Reset in mid-clear leaves the frozen bank partly zeroed, and records
       within 40 cycles of a reset may be lost.
     - None. Memories are not reset. The specification states both outcomes,
       and software clears both banks after a reset.
     - ``hist_clear`` (reset 1,000 cycles into a clear, first-cycle access
       after reset, bins either zero or kept), ``hist_random``.
   * - H7
     - medium
     - Memory inputs miss the clock before layout. One address and data bus
       per bank drives 48 macros. The first synthesis margin run on
       ``kp_hist`` gave a worst slack of -3,543 ps, every one of its 200 worst
       endpoints a macro address or data pin, because it timed one small gate
       driving all 48 pins (261 fF) in 4,995 ps after 449 ps of logic.
     - None in the RTL. With the buffer trees that a layout builds
       estimated, the margin run gives 427 ps and no endpoint under 200 ps.
       If more room is wanted, each bank's address can be registered next to
       its macros.
     - ``make margin TOP=kp_hist``.
   * - RC1
     - high
     - Live time one index late. The rate unit registered the channels' live
       flags once more before counting, but a channel already delivers the
       flag of index ``n`` in the cycle after edge ``n + 3``. Every latched
       interval then covered indices shifted by one, and live and dead were
       each off by one against the specification's index rule on most
       channels. The unit testbench shared the wrong assumption, and the
       top-level model caught it.
     - Live flags are counted as they arrive, as of the edge before, like
       the ring's drop count. The live flag's timing is written at the rate
       unit's port.
     - ``top_rate_counters``, ``top_rate_counters_min``,
       ``top_rate_back_to_back_min``, ``top_rate_reset_min``, and the
       ``rate_*`` unit tests against the corrected port timing.
   * - RC2
     - medium
     - A record retired near a PPS edge could be counted in either interval
       as far as the host could tell, because the retire cycle is not seen at
       the ports, so no test could check that each record is counted in
       exactly one interval.
     - Every input is registered into one stage and the latch follows the
       PPS pulse by one cycle, so the events of the latch edge go to the new
       interval. ``RATE_SEQUENCE`` gives the sequence number of the first
       record of the new interval.
     - ``rate_pps_phase`` (record, reorder-buffer drop and ring drop at
       every offset from -3 to +3 of the latch edge), ``top_rate_counters``
       (every set against the model by sequence number).
   * - RC3
     - medium
     - A PPS edge while the host reads a latched set, or two PPS edges before
       it reads, mixes words of two intervals in what the host collects.
     - The latched set changes only at a latch and ``RATE_LATCHES`` counts
       the latches. Software reads it before and after the set and reads
       again when it moved. The read timing around a latch is specified.
     - ``rate_back_to_back`` (latches one to three edges apart, reads started
       at every offset around a latch), ``top_rate_back_to_back_min``.
   * - RC4
     - medium
     - Ring drops come in bulk. An error response drops every record of its
       burst and the staged ones in one cycle, which a one-step counter would
       undercount, and the DMA unit kept its drop counts to itself.
     - The DMA unit gives the record ring's drops of each cycle, registered,
       and the rate unit adds them with one saturating add.
     - ``rate_random`` and ``rate_narrow`` (up to 39 drops in a cycle,
       saturation at 63), ``top_rate_pps_ring_full_min``.

Pile-up recovery
----------------

Pile-up recovery (section Pile-up recovery of the specification) was reviewed
the same way before it was built, by a reviewer who had no part in its plan.
The timing held: the cut is known at least 57 cycles before the integrators
reach it, the recursion closes in three cycles on one product register, and
nothing overflows. Four faults were found (PR1 to PR4). A fifth (PR5) was
found later by the use-case-2 run with recovery on, and is listed with them.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - PR1
     - high
     - A +200 LSB ramp of 0.5 LSB a sample starting 10 samples after the
       trigger of a 300 LSB gamma, with no second pulse. The ramp gives an
       edge after the peak near ``t + 90``, the cut meets every other
       condition, the level is all ramp, the extrapolation adds about 1,400
       LSB-samples to every late gate, SHIFT abstains for a recovered event,
       and the gamma is classed NEUTRON.
     - Recovery only while the tail is still falling at the cut: the level
       may stand at most ``RECOVER_MARGIN`` above the detector's lowest level
       since the qualifying peak.
     - ``top_recover_ramp`` (32 ramp events after the trigger, with and
       without a second pulse, all REJECT), ``top_recover_margin`` (levels
       one LSB inside and outside the margin, six exactly on it),
       ``pu_recover`` (channel test with ramps), and use case 2 with
       recovery on (``top_use_case_faults_recover``).
   * - PR2
     - medium
     - Bit 2 sticks at 1 four samples before the cut. With the whole stuck
       verdict cut at ``c``, every hold window that must end by ``c - 1``
       holds 28 samples from before the fault and gives no verdict. The level
       reads about 2 LSB high and the extrapolation spreads that over the
       later tail gates, with no STUCK.
     - Only the range, higher-order and step rules stop at the cut. The hold
       windows keep their reach past it.
     - ``top_recover_stuck`` (a bit that sticks at each of the 32 indices
       before the cut of a recovered event, every one STUCK), ``pu_recover``.
   * - PR3
     - medium
     - At 2 Mcps per channel about half the classified events are recovered,
       so a bound of 0.5 point on recovered gammas alone would let the whole
       run sit about 0.25 point above the floating-point classifier, against
       the 0.1 point of use case 3.
     - Use case 3 keeps its 0.1-point bound over all classified gammas with
       recovery on. The 0.5-point figure bounds recovered events alone.
     - ``make top-psd-recover`` (use case 3 with recovery on), ``make
       recover-pairs``.
   * - PR4
     - medium
     - A 300 LSB pulse three samples after a 3,000 LSB one gives no edge
       after a peak, so no PU_IN and no cut, and the event is neither REJECT
       nor RECOVERED. A target over pile-up anywhere in the span cannot be
       met.
     - The targets speak of a second pulse that starts inside the tail gate,
       and of every event with a PU_IN edge.
     - ``make recover-pairs`` places second pulses only in the tail gate,
       from ``RECOVER_MIN`` on. ``top_recover_cut`` puts cuts at
       ``RECOVER_MIN - 1``, ``RECOVER_MIN`` and the last span sample.
   * - PR5
     - high
     - A baseline ramp of 0.1 or 0.5 LSB a sample that starts after the
       trigger and falls, or rises more slowly than the tail falls, under an
       event with a second pulse in its tail gate. The tail is still falling
       at the cut, so the falling-tail test passes, the level carries the
       ramp, SHIFT abstains for a recovered event, and the extrapolation
       spreads the error over the later gates. In use case 2 with recovery
       on, 28 such events were classified and some were NEUTRON.
     - The decay test: with ``CHECK_MARGIN`` set, the level must lie within
       the margin of the level 32 samples earlier times the programmed decay
       over 32 samples (``R32``), and that check window must be valid and
       come after the qualifying peak.
     - ``top_recover_check`` (levels just inside and outside the margin on
       both sides, ramps with a second pulse, gaps and the peak at the check
       window), ``top_use_case_faults_recover`` (every ramp event REJECT),
       the ``recover_*`` unit tests.

Template fit
------------

The template-fit second discriminant (section Template fit of the
specification) was reviewed the same way before it was built. The memory
sizes, the feature widths (``C1`` and ``C2`` 43 bits, ``E`` 48), the two spare
bits of the node word and the ways of keeping closes in order held. Five
faults were found and one latency claim was wrong (TF1 to TF6).

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - TF1
     - high
     - The window and enable were channel shadows taken at a commit and the
       weights a bank taken at a swap. Software sets ``FIT_LEN`` 96 and
       commits at edge ``w``, then swaps at ``w + 2`` to a bank with
       96-sample weights. A channel armed at ``w - 1`` keeps its old
       64-sample window but triggers after the swap and latches the new
       bank, so it is fitted over 64 samples with the first 64 entries of
       96-sample weights, and the new trees classify on wrong features.
     - ``FIT``, ``FIT_START`` and ``FIT_LEN`` of every channel live in the
       bank with the weights and trees, are written under the table rules
       and latched with the bank at the trigger. The span and the event's
       end come from the latched bank.
     - ``top_fit_swap_edges`` (swaps in the cycle an event starts and in the
       cycles around its arm), ``top_reconfigure_fit`` (windows, weights and
       trees changed by swaps mid-run, every event's four fit features equal
       to the model's for its latched bank), ``pu_fit`` (bank swaps at edges
       ``t - 2`` to ``t + 4``).
   * - TF2
     - medium
     - RAM is not reset and weights have no written mask. Software loads new
       trees into a bank whose weights were never written and swaps, and
       every event is fitted with power-up contents. Events before the first
       swap read bank 0, which was never written.
     - CLEAR of a bank also zeroes its fit settings and, by a 256-cycle walk,
       its weights in every channel. VALIDATE of a bank with ``FIT`` set in
       some channel is refused until a CLEAR of that bank has completed since
       reset. A bank whose settings all have ``FIT`` clear validates as
       before, so that a table without the fit loads as it always did. An
       event whose latched bank is not valid has its fit features 0.
     - ``top_fit_load_rules`` (VALIDATE refused before a CLEAR since reset,
       writes to the active and a held bank refused), ``top_fit_first_swap``
       (events before the first swap), ``top_fit_clear_walk`` (accesses
       during the walk), ``tree_fit`` (the walk's edges, WALK and CLEARED).
   * - TF3
     - medium
     - The residual formed from 16-bit operands drops 27 bits. A clean
       100 LSB gamma then reads a residual of 18% of its energy, up to 56%
       near some amplitudes, so the residual reject would reject clean pulses.
     - ``C1`` and ``C2`` are shortened by one shift per event to 26 bits, and
       each square takes two passes of the 32 x 16 product.
     - ``fit_residual`` (the design equal to the formula over 640 template
       pulses from 40 to 8,191 LSB; the shortening error at most 0.108 of a
       quarter of the noise energy up to 6,000 LSB and 0.0084 of 2^-16 of
       ``E``), the clean-pulse reject rate of
       ``top_use_case_psd_fit_short`` and of its full run, ``make
       top-psd-fit``.
   * - TF4
     - medium
     - The trigger with its bank and fine time reaches the integrators in the
       same cycle as sample ``t - 64``. The fit must already have read
       ``w[phase][0]`` from a synchronous memory a cycle or two earlier, so
       with ``FIT_START = -64`` the first products use a stale word.
     - ``kp_fit`` reads the integrators' stream three cycles after
       ``kp_gate`` and reads each weight two cycles ahead of its sample.
     - ``top_fit_start_edges`` (``FIT_START`` -64, -63, -62 and a window
       ending at 1023, each phase), ``fit_edges``.
   * - TF5
     - low
     - The record select was a shadow bit taken at each channel's own idle
       cycle. Around a commit, records carry SHORT and TAIL or the fit's
       values with nothing to tell them apart.
     - The select is latched at the trigger, and record bit 237 is set when
       SHORT and TAIL carry ``FIT_A`` and ``FIT_B``.
     - ``top_fit_record_select`` (the select changed by a commit mid-run,
       every record's bit 237 and fields equal to the model's).
   * - TF6
     - low
     - The plan said a residual final within the SHIFT wait costs no class
       latency. Two residual tests after a residual final about 12 cycles
       after the window put an event alone at about 26 cycles, not 17.
     - The residual tests sit in a tree of their own with at most two tests
       after the residual. A window that ends at least 24 samples before the
       last gate costs no latency, and one that ends last is classed within
       ``29 + 5r`` cycles of its last sample.
     - ``top_fit_latency`` (the window ending last with the residual tree),
       ``top_use_case_rate_fit_short`` and ``make top-long-fit`` (use case 1
       with the fit and the residual tree, ``CLASS_LATENCY_MAX`` read).

LED pulser and gain tracking
----------------------------

LED pulser and gain tracking (section LED pulser and gain tracking of the
specification) was reviewed the same way before it was built. The reorder
buffer under a burst of 16 LED events (at most 70 records against 80 of
buffering), the admission of 16 closes in one cycle, the forest's throughput
with the LED events' work cancelled and the class latency of an event alone
with the scaler held. Four serious faults and one minor one were found (LED1
to LED5).

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - LED1
     - high
     - Only the five charges were scaled. With the detector gain up 10% and
       the gain converged to about 1/1.1, TOTAL is back at its old value
       while PEAK, FIT_A and FIT_B read 10% high. The forest's bands on PEAK
       move by the full drift, a RATIO node that pairs PEAK or a fit
       coordinate with a charge moves by 1/G, and the PSD map bins a raw
       FIT_B against a scaled TOTAL when the record select is set.
     - ``kp_gain`` scales every feature that is linear in the amplitude: the
       five charges, PEAK, FIT_A and FIT_B. RISE, TOT, FIT_ENERGY and
       FIT_RESIDUAL stay raw.
     - ``top_led_scale_features`` (every feature at gains 0.5, 1.0 and the
       largest, with saturation, and the fit's record select),
       ``gain_random`` and ``gain_worst`` (unit), ``top_led_drift_short`` and
       ``make top-led-drift``.
   * - LED2
     - high
     - A dark fibre on a channel live at 2 Mcps with a 32-sample window. A
       physics trigger lands in about 12% of the windows, counts as the
       fire's LED event and, when in band, enters the sum. After about 1,300
       fires the mean is of physics pulses, the target lies inside the gain
       limits, no alarm fires and the gain moves without notice.
     - A run of fires without a good LED event (a BUSY fire leaves it as it
       is) sets MISS at ``LED_MISS_LIMIT``. While MISS is set the partial
       sum is discarded and the channel is not updated.
     - ``top_led_miss_busy`` (a valid gap over the window, a lane stuck at a
       constant, a channel inside a long event, a dark fibre with physics at
       2 Mcps reaching MISS with no update after it), ``led_misses`` and
       ``led_verdicts`` (unit).
   * - LED3
     - high
     - TRACK is cleared while 16 updates are queued and the host writes GAIN
       of channel 12, which is accepted and then overwritten by the engine
       about 850 cycles later. ``LED_AVG`` lowered from 4 to 2 after nine
       good events closes a block of ten divided by 4, and ``LED_REF``
       written between bisection steps gives a target that matches neither
       value.
     - ``LED_AVG`` is latched when a block starts, and ``LED_REF``,
       ``LED_SMOOTH``, ``GAIN_MIN`` and ``GAIN_MAX`` when an update starts.
       Clearing TRACK empties the queue and cancels the update in flight at
       the edge of the write.
     - ``top_led_track_control``, ``led_queue``, ``led_track_clear`` and
       ``led_blocks`` (unit), and use case 4 with the LED,
       ``top_led_reconfigure``.
   * - LED4
     - high
     - The drift target read "within 1% after each channel's second update"
       with blocks of 16 and ``LED_SMOOTH`` 2. A 5% step needs six updates to
       fall below 1%, and a 10% ramp over a use-case-3 run is 0.84% an
       update, which the filter lags by about four updates, plus 0.5% rms of
       block noise.
     - The 1% stays. The specification fixes the block size, ``LED_SMOOTH``
       and the run length from the tracking arithmetic before the run, with
       60 updates across the ramp, and the targets are the line's peak in
       the accumulated spectrum, the rms gain error after the first ten
       updates and the step settled within 4 updates.
     - ``make top-led-drift`` and its short twin ``top_led_drift_short``.
   * - LED5
     - low
     - With ENABLE set and a periodic fire at ``f``, a FIRE command at
       ``f + 100`` opens a window that overlaps the first, so one trigger is
       the first LED event of both fires. FIRE written every 300 cycles with
       ``LED_AVG`` 0 completes 16 blocks a fire, faster than the engine
       serves them.
     - Every fire restarts the period, and a FIRE command within 8,192 edges
       of the previous fire is refused with PSLVERR.
     - ``top_led_fire_period`` (FIRE 8,191 and 8,192 edges after a fire and
       during a window), ``led_command`` and ``led_periodic`` (unit).

The scaler's fixed lag also moves the burst budget. With ``SCALE`` set every
event closes 14 cycles later, so an event alone with two tests after close is
classed within 31 cycles and two closes together within 36, and the known
issue on burst latency gives the new figures. Scaling is a setting of its own
(``LED_CTRL.SCALE``, clear after reset and changed only while no event is
open), so that with the feature off every event closes as before.
