kieserite-PSD results
=====================

Every target of the requirements and of pile-up recovery is measured by a make
target, and each figure below names that target and the commit it ran on.
Release 1.0 is the RTL of commit 42f3e41. A release figure that names another
commit was measured where the RTL of that unit was already the same as in the
release. The figures with pile-up recovery are collected in section Pile-up
recovery, and those of the template fit in section Template fit. The channel
settings of each use case are given in the interface specification, section
Use-case settings, and the test plan describes every test named here.

Rate and latency
----------------

Use case 1 offers Poisson pulses at 1 Mcps on each of the 16 channels with a
200-sample gate, and holds AXI ready low half the time. The forest rate run
offers 2 Mcps a channel with a 100-sample gate.

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Use case 1 on the minimal build: 1 Mcps on each of 16 channels,
       200-sample gate, AXI ready low half the time, 2,000,000 cycles
     - 41,400 records checked field by field, 0 reorder-buffer or ring drops
     - 0 drops
     - ``make top-long``
     - 42f3e41
   * - Largest class latency in that run (``CLASS_LATENCY_MAX``)
     - 19 cycles
     - 40 cycles
     - ``make top-long``
     - 42f3e41
   * - Use case 1 on the full build with every unit in and the coincidence
       window at its widest (W = 255), same stimulus
     - 41,401 records checked field by field (multiplicity and veto included),
       0 reorder-buffer or ring drops, ``CLASS_LATENCY_MAX`` 19 cycles
     - 0 drops, 40 cycles
     - ``make top-long``
     - 42f3e41
   * - Class latency after close, event alone, k = 1 to 5 post-close tests
     - 10, 15, 20, 25, 30 cycles (plus 5 from the last gate to close)
     - 7 + 5k from the last gate
     - ``make test-tree_latency``
     - 42f3e41
   * - Class latency after close, seven events closing together, k = 2
     - 37 cycles (plus 5 from the last gate to close)
     - 40 from the last gate
     - ``make test-tree_latency``
     - 42f3e41
   * - Forest rate at the top level: Poisson pulses offered at 2 Mcps on each
       of 16 channels, 100-sample gate, 2,800,000 cycles
     - 103,319 triggers (18.45 Mcps) checked field by field, 0 reorder-buffer
       or ring drops, ``CLASS_LATENCY_MAX`` 20 cycles
     - 16 Mcps
     - ``make top-long``
     - 42f3e41
   * - Forest alone, 17.9 Mcps offered on eight five-test trees
     - one event per 28.2 cycles (17.7 Mcps); class after close: mean 17.4, max
       42 cycles
     - 16 Mcps sustained
     - ``make test-tree_rate``
     - 42f3e41
   * - Sustained retire rate
     - 0.499 records per cycle
     - 0.5
     - ``make test-rob_rate``
     - 42f3e41
   * - Record rate through AXI, always ready / ready half the time
     - 0.500 / 0.248 records per cycle
     - 0.25 at half ready
     - ``make test-dma_rate``
     - 42f3e41

Faults
------

Use case 2 mixes every fault of the requirements into Poisson pulses. The
stuck-bit runs move each bit through both values, between events and under
pulses, and the remaining rows check that clean pulses stay clean.

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Use case 2: muons, stuck bits, valid gaps, +/-200 LSB ramps, undershoot
       and tail-gate pile-up mixed into Poisson pulses at 1 Mcps on 16
       channels, 200,000 cycles
     - all 2,134 events the stimulus harmed are REJECT in their records, none
       NEUTRON, and the rate unit's reason counters read over APB equal the
       model's
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_use_case_faults``
     - 42f3e41
   * - Use case 2, stuck bits between events under small and large pulses at 1
       Mcps
     - all 593 harmed events REJECT, none NEUTRON
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_fault_stuck_rate``
     - 42f3e41
   * - Use case 2, bits 2 to 12 stuck at 0 and at 1 between events at 1 Mcps
     - none of 578 harmed events NEUTRON; 546 carry STUCK, and the 32 without
       it, all REJECT by another reason, lie on bits 11 and 12 under pulses of
       4,000 LSB and more (31) and on bit 9 at 1 (1)
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_fault_stuck_sweep``
     - 42f3e41
   * - Stuck bits 7 to 10 at 0 and 1 under pulses just below and above both
       edges of their block
     - every crossing pulse STUCK (96 of them by the step rules alone), no
       pulse below the lower edge STUCK
     - every affected event flagged
     - ``make test-trig_stuck_edges``
     - 42f3e41
   * - Bit 2 sticking and coming free every 500 to 3,000 samples on one channel
       at 1 Mcps, with NOISE_BITS 3
     - all 171 harmed events STUCK (40 of them by the hold window alone); no
       event flagged by the window among 1,798 on clean lanes at 3 and 2 LSB
       noise, and at 1.5 LSB with NOISE_BITS 2
     - every affected event flagged, no good event flagged
     - ``make test-trig_stuck_loose``
     - 42f3e41
   * - Use case 2, bits 2 to 12 sticking and coming free every 500 to 3,000
       samples at 1 Mcps, wherever the pulses are
     - all 361 harmed events REJECT, none NEUTRON; 313 carry STUCK and the 48
       others are rejected by another reason, SHIFT among them
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_fault_stuck_loose``
     - 42f3e41
   * - Use case 2, pile-up: lone pulses of 300 to 3,000 LSB with 3 LSB noise,
       49 of them saturated for 40 samples, pile-up threshold 40 LSB
     - no pile-up reason on any of 317 events
     - none
     - ``make test-pu_noise``
     - 42f3e41
   * - Use case 2, baseline ramp of 0.1 LSB per sample from 20 samples after
       the trigger
     - all 8 ramp events SHIFT and REJECT
     - none classed NEUTRON
     - ``make test-top_fault_baseline_ramp_after_trigger_min``
     - 42f3e41
   * - Use case 2, a ramp of 0.363 LSB a sample up to +200 LSB and back
       from 5 samples after the trigger of a 2,033 LSB gamma on each of the
       16 channels, band forest, fit off
     - all 16 events REJECT with SHIFT (5 of them also PU_IN) and every
       record equal to the model's, on both builds
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_fault_ramp_after_trigger_case`` (also ``_min``)
     - 839a21e
   * - Use case 2, 112 pulses of 300 to 3,000 LSB, each followed 0 to 40
       samples after its start by a ramp of 0.1 to 1 LSB a sample to +200
       or -200 LSB and back, four seeds, band forest, fit off
     - all 448 ramp events REJECT with SHIFT and none NEUTRON, and the 27
       other events that a ramp harms REJECT with DRIFT and SHIFT. The 475
       records and the reason counters read over APB equal the model's, the
       same on both builds
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_fault_ramp_after_trigger_1`` to ``_4`` (also
       ``_min``)
     - 839a21e
   * - Use case 2, a bit stuck at 1 that comes free inside the span: bit 5
       under a 1,253 LSB gamma on eight channels, and bit 12 on the other
       eight, whose step arms the event before a 2,900 LSB neutron
     - all 16 events REJECT with STUCK (5 of the gammas also PU_IN) and
       every record equal to the model's, on both builds
     - every affected event flagged and counted, none NEUTRON
     - ``make test-top_fault_stuck_inside_span_case`` (also ``_min``)
     - 839a21e
   * - Use case 2, one bit of 5 to 12 stuck at 0 or 1 for 20 to 400 samples
       at every pulse, from 60 samples before it to 150 after, ten seeds,
       band forest, fit off
     - 2 of 2,582 harmed events carry no reason, both GAMMA, and no harmed
       event is NEUTRON. Every record equals the model's, the same on both
       builds (see Known issues, Intermittent stuck bit)
     - every affected event flagged and counted, none NEUTRON (missed)
     - ``make test-top_fault_stuck_inside_span_1`` to ``_10`` (also
       ``_min``)
     - 46f36bd
   * - Use case 2, directed stuck-bit cases: a shelf, a release on the
       leading edge, a sawtooth that rises first, a lifted noise sample, a
       level sunk before the pulse, four lifted tail samples, a lifted first
       fall, and two neutrons whose rise and top alone a bit lifts
     - every harmed event of ``_a`` to ``_g`` REJECT with STUCK; the two
       neutrons of ``_h`` NEUTRON with no reason, on both builds
     - every affected event flagged and counted, none NEUTRON (missed by
       ``_h``)
     - ``make test-top_fault_stuck_span_a`` to ``_h`` (also ``_min``)
     - 46f36bd

Use case 3
----------

The classification run compares the forest with a NumPy floating-point
classifier that uses the same trees. The live-time runs count against the
harness's own live time at 2 Mcps per channel, with Poisson pulses of 300 to
3,000 LSB and 3 LSB noise. The runs with the level re-arm alone
(``STEP_ARM`` clear) miss the target and are known failures (section Known
issues). With ``STEP_ARM`` set every run meets it.

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Use case 3: 104,000 two-exponential pulses with 3 LSB noise, gammas
       classed NEUTRON against a NumPy floating-point classifier with the same
       trees
     - 0.306 % against 0.298 % over 103,999 recorded pulses, the same at
       42f3e41 and after the span's stuck rules that look at flats, which
       ``PU_THR`` at its top keeps off in this set. It was not run again
       after the six later span rules, which that setting keeps off too
     - at most 0.1 point above the reference
     - ``make top-psd``
     - ddac4ff
   * - Use case 3's pulses, forest and ``CH_CTRL`` with use case 2's channel
       set, so that every detector is on and the span's stuck rules judge the
       clean pulses (``PU_THR`` 40 LSB)
     - 50 of 103,999 clean events STUCK (0.048 %), against 49 on the same
       pulses with the RTL before the six later span rules (a28c8d3); 40 of
       the 50 are pulses of 100 to 160 LSB. Gammas classed
       NEUTRON 0.309 % against 0.298 % for the reference, and 2,782 events
       rejected with NEG_TAIL by tail3 on small pulses
     - clean events that the span rules reject measured; at most 0.1 point
       above the reference
     - ``make top-psd-guarded``
     - 46f36bd
   * - Use case 3: live time at 2 Mcps per channel on 16 channels (Poisson, 300
       to 3,000 LSB, 3 LSB noise, whole-LSB lane offsets, ``BL_LOG2`` 8,
       ``TAIL_GUARD`` 128, ``FREEZE_TIMEOUT`` 1024), level re-arm alone
       (``STEP_ARM`` clear), against the harness's own live time
     - worst 0.54% over two intervals of 50,000 cycles, 14 of 32 channel
       intervals over 0.1% (minimal build, seed 22; 1.9% before the tail hold)
     - 0.1% on every channel and interval
     - ``make test-top_live_time_min``
     - 42f3e41
   * - Use case 3 live time as above, full build
     - worst 0.92%, 17 of 32 channel intervals over 0.1% (seed 27)
     - 0.1% on every channel and interval
     - ``make test-top_live_time``
     - 42f3e41
   * - Use case 3 live time as above, long run
     - worst 0.155% over four intervals of 1,000,000 cycles, 21 of 64 channel
       intervals over 0.1% (seed 23; 0.67% before the tail hold)
     - 0.1% on every channel and interval
     - ``make live-time-long``
     - 42f3e41
   * - Use case 3 live time as above, lanes 0.03 to 0.93 LSB above a whole LSB
     - worst 0.34%, 3 of 32 channel intervals over 0.1% (minimal build, seed
       22); worst 0.91%, 5 of 32 (full build, seed 27)
     - 0.1% on every channel and interval
     - ``make test-top_live_time_offset_min``, ``make
       test-top_live_time_offset``
     - 42f3e41
   * - Use case 3 live time as above with ``STEP_ARM`` set, worse of two lane
       seeds
     - worst 0.0042% (minimal build, seed 22) and 0.0042% (full build, seed
       27, 0.0044% at 42f3e41), 0 of 32 channel intervals over 0.1%, no arm
       timeout
     - 0.1% on every channel and interval
     - ``make test-top_live_time_step_min``, ``make test-top_live_time_step``
     - ddac4ff
   * - Use case 3 live time with ``STEP_ARM`` set, lanes 0.03 to 0.93 LSB above
       a whole LSB
     - worst 0.0000% (minimal build, seed 22) and 0.0041% (full build, seed
       27), 0 of 32 channel intervals over 0.1%
     - 0.1% on every channel and interval
     - ``make test-top_live_time_step_offset_min``, ``make
       test-top_live_time_step_offset``
     - 42f3e41
   * - Use case 3 live time with ``STEP_ARM`` set, long run
     - worst 0.0006% over four intervals of 1,000,000 cycles, 0 of 64 channel
       intervals over 0.1% (minimal build, seed 23)
     - 0.1% on every channel and interval
     - ``make live-time-step-long``
     - 42f3e41

Trigger and baseline
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Step arm: steep pulses on a tail before the re-arm, the same with
       ``STEP_ARM`` clear, slow pulses and noise in the wait, 2 Mcps from ``B``
       = 0 on a 100 LSB lane
     - 47 of 47 steep pulses arm and trigger on the tail (none arms with the
       field clear), no arm in the wait under slow pulses or noise (12,868
       waiting indices), baseline 100.02 LSB at the end
     - every steep pulse arms and triggers, nothing else arms in the wait,
       restorer reaches the lane
     - ``make test-trig_step_arm``
     - 42f3e41
   * - Restorer's tail hold at 2 Mcps, slow tails of 30 to 50 samples,
       ``TAIL_GUARD`` 256
     - baseline 0.164 LSB from the lane offset on average (0.841 LSB with
       ``TAIL_GUARD`` 0)
     - under 0.5 LSB and half the distance without the hold
     - ``make test-trig_tail_hold``
     - 42f3e41
   * - Fine time and timestamp, all 32 delays x 5 fractions
     - exact on 2,284 triggers
     - exact
     - ``make test-trig_cfd_sweep``
     - 42f3e41
   * - Baseline shift from pulses that cannot arm (both slots held)
     - 0.81 LSB (1,176 LSB without the level freeze)
     - no pulse in the average
     - ``make test-fe_freeze``
     - 42f3e41
   * - Baseline under pulses that peak between half the arm threshold and the
       threshold (30 to 45 LSB against ``ARM_THR`` 50, one per 250 to 350
       samples), ``FREEZE_HALF`` set
     - 0.360 LSB from the lane on average (6.123 LSB with the bit clear)
     - no pulse in the average
     - ``make test-fe_freeze_half``
     - 42f3e41

Waveform capture
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Use case 5: traces under Poisson traffic on all 16 channels, prescales 0
       to 16, six trace shapes, AXI ready low in runs of up to 200 cycles on
       both rings
     - 436 traces compared bit for bit with the port samples, 2,490 records
       with CAPTURED checked
     - every sample matches
     - ``make test-top_capture_poisson``
     - 42f3e41
   * - Waveform capture alone (``kp_wave``, two engines and the history), slow
       corner, synthesis estimate
     - met with 201 ps to spare, 12,793 cells, 8 of them memory macros
     - 0 ps or better
     - ``make synth-full TOP=kp_wave``
     - 323b7a8
   * - Traces cut by clearing the trace ring's ``ENABLE``: a trace split
       between an answered burst and staging, and the same followed by a
       trace whose header and first beats are staged
     - the cut traces counted once in DROP_DISABLED, HEAD left at the end of
       the last whole trace, the next trace written from the first cut
       slot, and every trace the host reads equal to the port samples
     - every sample matches
     - ``make test-top_trace_cut_rewrite``, ``make test-top_trace_cut_open``
     - 839a21e
   * - Use case 5 with the trace ring disabled every 300 to 2,800 cycles and
       enabled 0 to 800 cycles later, Poisson pulses on eight channels,
       traces of 1 to 700 samples, AXI ready low half the time, 125,000
       cycles
     - 158 traces compared bit for bit with the port samples, and the 81
       traces taken but not read equal to DROP_DISABLED, each of them met by
       a disable. Of the 62 disables, 30 met trace bursts in flight and 24
       staged slots, and 12 re-enables met bursts still in flight
     - every sample matches
     - ``make test-top_trace_ring_toggle``
     - 839a21e
   * - DMA unit alone: the trace ring disabled 300 times with the bus
       stalling and enabled again after 0 to 300 cycles, 126,265 cycles
     - 859 traces read whole and equal to those sent, and HEAD never inside
       a trace. Of the 1,152 traces dropped while disabled, 279 were cut
       after a burst took some of their slots, and each of the four disable
       states was hit 67 to 84 times
     - every trace read is whole
     - ``make test-dma_trace_toggle`` (directed cases in ``make
       test-dma_trace_cut``)
     - 839a21e

Synthesis and timing
--------------------

Synthesis keeps each unit apart and runs at the ASAP7 slow corner with a
2,000 ps clock. A margin run builds one unit for speed and lists every endpoint
with less than 200 ps of slack. These figures rest on estimated wires, before
layout (section Known issues, Timing margins before layout).

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Full build, setup slack at 2,000 ps, slow corner, synthesis estimate,
       units kept apart
     - met with 109 ps to spare (786,053 cells), each unit built for 1,800 ps
     - 0 ps or better
     - ``make synth-full``
     - 42f3e41
   * - Minimal build, the same
     - met with 118 ps to spare (729,412 cells)
     - 0 ps or better
     - ``make synth-minimal``
     - 42f3e41
   * - Full build with the LED unit, the same, the whole block aimed at 0.9
       of the period
     - met with 86 ps to spare (1,135,814 cells), worst path in the trigger
       unit of channel 4. With the DMA counters' all-ones flags in registers
       of their own (f43361e, ``SYNTH_AIM=0.9``) it met with 33 ps (1,155,476
       cells), on the period count of ``kp_led``
     - 0 ps or better
     - ``make synth-full``
     - 3eb2955
   * - Minimal build with the LED unit, the same
     - met with 131 ps to spare (891,319 cells), worst path from the address
       register of ``kp_csr`` to PRDATA. At f43361e it met with 68 ps (883,662
       cells), on the period count of ``kp_led``
     - 0 ps or better
     - ``make synth-minimal``
     - 3eb2955
   * - Both builds with the unit port budgets and the span's stuck rules
       that look at flats
     - full met with 49 ps to spare (1,232,907 cells), minimal with 40 ps
       (989,727 cells), the latest path in the period count of ``kp_led`` in
       both, whose RTL did not change. At 5477078 they met with 105 and 119
       ps, and at 43537f7, a few registers of ``kp_gate_stuck`` earlier, with
       65 ps (on a table read of ``kp_tree``) and 132 ps
     - 0 ps or better
     - ``make synth-full``, ``make synth-minimal``
     - ddac4ff
   * - Both builds with the six later span rules
     - full met with 88 ps to spare (1,274,225 cells), minimal with 63 ps
       (1,021,339 cells). At af21d28, with the kink's limit at 4*T alone,
       the same runs missed by 73 and 162 ps on the period count of
       ``kp_led``, whose RTL did not change, the swing described in section
       Known issues, Synthesis effort and aim. ec32f48 drops only an unused
       wire. Plain ``make synth`` from a clean clone gave the same figures
       for both builds at 22db7e4 (305 s) and d8df2f5 (345 s)
     - 0 ps or better
     - ``make synth-full``, ``make synth-minimal``, ``make synth``
     - 46f36bd, 22db7e4, d8df2f5
   * - Timing margin of ``kp_channel`` at 2,000 ps, slow corner, built for
       speed
     - worst slack 702 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_channel``
     - 529f626
   * - Timing margin of ``kp_tree`` at 2,000 ps, slow corner, built for speed
     - worst slack 434 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_tree``
     - 7c9100f
   * - Timing margin of ``kp_rob`` at 2,000 ps, slow corner, built for speed
     - worst slack 935 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_rob``
     - 7c9100f
   * - Timing margin of ``kp_dma`` at 2,000 ps, slow corner, built for speed
     - worst slack 875 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_dma``
     - 323b7a8
   * - Timing margin of ``kp_csr`` at 2,000 ps, slow corner, built for speed
     - worst slack 531 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_csr``
     - 7c9100f
   * - Timing margin of ``kp_wave`` at 2,000 ps, slow corner, built for speed
     - worst slack 857 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_wave``
     - 323b7a8
   * - Timing margin of ``kp_hist`` at 2,000 ps, slow corner, built for speed
     - worst slack 427 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_hist``
     - 7c9100f
   * - Timing margin of ``kp_rate`` at 2,000 ps, slow corner, built for speed
     - worst slack 776 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_rate``
     - 7c9100f
   * - Timing margin of ``kp_coinc`` at 2,000 ps, slow corner, built for speed
     - worst slack 952 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_coinc``
     - 7c9100f

The whole block is now synthesized at 0.9 of the period, as a unit alone is.
Two kinds of endpoint had to be shortened in the RTL before both builds met
the clock there. The full build first missed by 34 ps and the minimal build by
84 ps on the single-step counts of ``kp_rate``, which now run in segments of
at most 12 bits, each with a registered all-ones flag (8a16923). The minimal
build then missed by 98 ps on the 33-bit saturating add of the record ring's
drop-full counter in ``kp_dma``. In every saturating counter of ``kp_dma`` and
``kp_wave`` only the low 12 bits now take the add, and the upper 20 bits step
on its carry in two 10-bit segments (f43361e, 3eb2955). Neither change moves a
count at any edge. A miter of the old and the new DMA counter, run outside the
repository, proved them equal after reset at every increment width in use, and
the ring's drop-total proof (``make formal-kp_dma``), the DMA unit tests and
the ring tests of both builds pass. The runs at f43361e and 3eb2955 differ
only in how the DMA counters find their all-ones segments, so the 53 ps and 63
ps between them are the swing described in section Known issues.

Netlist tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Top-level tests on the synthesized netlist of the minimal build (729,412
       cells) in the second simulator, from random state
     - 72 of 74 pass and the 2 known failures (``live_time_min``,
       ``live_time_offset_min``) fail as on the RTL, every run log the same as
       the RTL run's; model built in 51 s with 4.0 GB, runs 1,025 s in all, at
       most 69 MB each
     - one top-level test passes
     - ``make gate-test-minimal TEST=all``
     - 42f3e41
   * - Top-level tests on the synthesized netlist of the full build (786,053
       cells), the same way
     - 72 of 74 pass and the 2 known failures (``live_time``,
       ``live_time_offset``) fail as on the RTL, every run log the same as the
       RTL run's; model built in 57 s with 4.5 GB, runs 2,090 s in all, at most
       61 MB each
     - one top-level test passes
     - ``make gate-test-full TEST=all``
     - 42f3e41
   * - The first top-level test of each build on its synthesized netlist
       (1,274,225 and 1,021,339 cells), and reset from X on both, as steps
       of ``make pnr``
     - ``top_single_pulse`` passes (model built in 52 s with 6.9 GB, run
       7.3 s) and ``top_single_pulse_min`` passes (37 s with 5.6 GB, run
       5.0 s); both netlists leave reset with all 18 control outputs known,
       and the AXI write data and WLAST held by their qualifier
     - one top-level test passes, every control output known after reset
     - ``make pnr`` (its ``block`` steps)
     - d8df2f5

The second simulator reads the synthesized netlist with the kit's cell models
and our macro models, and the C++ testbench is built against it unchanged,
starting from random state with the seeds of ``make test``. On the release RTL
all 74 top-level tests of each build ran, and every log compared with an RTL
run of the same test was the same, so the two known failures of each build
fail there in the same way. An earlier run on d7cfe9c did the same with 67
tests and three known failures per build. The test plan gives every run in
section Tests on the netlist.

Both synthesized builds of the whole block also leave reset with every
control output known (``make reset-x-full NETLIST=synth`` and
``make reset-x-minimal NETLIST=synth``, release RTL). The AXI write data and
WLAST stay unknown until the first burst, which AXI allows while WVALID is
low.

Layout
------

Synthesized whole, the block has 1,274,225 cells in the full build and
1,021,339 in the minimal one, far past what one layout run takes, so it is
laid out unit by unit, every unit from the same flow settings
(``syn/config.mk``) and constraints (``syn/constraints.sdc``). Plain ``make
pnr`` runs the whole of it for both builds, each whatever the other gives.
For a build it synthesizes the block whole, then takes every unit of
``LAYOUT_UNITS.BUILD`` (``syn/units.mk``): the unit is synthesized alone with
the parameters that the build gives it in ``kp_top``, placed and routed on
ASAP7 at 2,000 ps and timed on extracted wires at the slow (WC) and fast (BC)
corners; its routed netlist is proved equal to the RTL (``make equiv-BUILD
TOP=unit``) and started from unknown state in the simulator (``make
reset-x-BUILD TOP=unit``), which holds reset for 16 cycles and checks for 16
cycles after it that every control output is known. Last, the build's first
top-level test runs on the whole block's synthesized netlist (``make
gate-test-BUILD``), and that netlist is started from X too (``make
reset-x-BUILD NETLIST=synth``). The minimal build sets other parameters on
``kp_csr``, ``kp_channel``, ``kp_tree`` and ``kp_hist``, so these four are
laid out in both builds. ``kp_rob``, ``kp_dma``, ``kp_rate`` and ``kp_led``
take the same parameters in both and are laid out in the full build, and
``kp_coinc`` and ``kp_wave`` are only in the full build. A layout passes when
every net is routed, a check of the wiring finds no open, dead end or ring,
the router's DRC report and a fresh DRC check of the finished layout with
its fill are both empty, no setup or hold slack is negative at either
corner, the clock is 2,000 ps and every port has both delays. ``make pnr`` fails if any layout, proof, reset or test of either
build fails or leaves no exit code.

Laying the block out unit by unit leaves three things outside every layout.
The logic of ``kp_top`` itself, a few gates between the units (the ORs of the
trigger, busy and lane-fault bits, the pack of the late fields and the
live-time AND), is budgeted in the 150 ps that every chain between units
allows for wire and top-level glue (Port budgets, below), but it has not been
placed or timed with wires. The wires between units and the block's clock
tree have not been built either, so "every net routed" and "no negative
slack" hold inside each unit, and a path between units rests on its two
budgets. The glue is in the whole-block netlist that the test and the reset
run on, but no equivalence check covers it, since the block has no routed
netlist of its own and the whole synthesized netlist was not given to the
checker.

At 002fdf0 ``make pnr`` laid the whole full build out flat instead. After 27
minutes that run stopped at the extraction of the finished layout, which
found four nets touching metal of another net and kept no parasitics, so it
gave no timing. ``make pnr`` no longer lays the block out flat, and ``make
layout-BUILD`` refuses ``TOP=kp_top``.

Port budgets
~~~~~~~~~~~~

A path between two units is timed in two halves, each in its own unit's
layout, so the two port delays must add up to the period. The constraints
sort every port of a unit into a class by its name, and each class has a
time by which an output must have settled at its port or at which an input
arrives. A registered output must settle by 550 ps, 150 ps are allowed for
the wire and top-level glue to the next unit, and the receiving input
arrives at 700 ps. The minimum delays mirror each other in the same way: an
output may change no earlier than 25 ps after the edge, and an input is
assumed to change no earlier than that. Every input is driven by a BUFx2
cell and every output carries 3 fF. The pins of the block itself face the
SoC and keep 400 ps both ways. Ports on a path through a unit, and registered
outputs with deep logic behind them in the receiver, have classes of their
own, so that every chain between units adds up to the period:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Chain
     - Budget, ps
   * - Registered output to a register of another unit
     - 550 + 150 wire + 1,300 = 2,000
   * - ``kp_csr`` address, write and data to the registers of a unit
     - 600 + 150 + 1,250 = 2,000
   * - A unit's read data through ``kp_csr`` to ``s_apb_prdata`` and the SoC
     - 1,050 + 150 + 400 + 400 = 2,000
   * - ``ch_status`` and the other sources that ``kp_csr`` reads through to
       ``s_apb_prdata``
     - 550 + 150 + 900 + 400 = 2,000
   * - ``slot_busy`` through ``kp_led`` to its error and through ``kp_csr``
       to ``s_apb_pslverr``
     - 550 + 150 + 350 + 150 + 400 + 400 = 2,000
   * - ``fit_host_valid`` of ``kp_tree`` and ``ch_cfg_pending`` of ``kp_csr``
       through ``kp_channel`` to their answers
     - 650 + 150 + 250 + 150 + 800 = 2,000
   * - ``kp_csr`` register valid to ``kp_led``, ``slot_release`` and
       ``slot_close`` to the leaf sums of ``kp_tree``
     - 400 + 150 + 1,450 = 2,000
   * - ``cleared`` of ``kp_hist`` to ``kp_csr``, trace data of ``kp_wave`` to
       ``kp_dma``, status clears of ``kp_csr`` to ``kp_channel``
     - 850 + 150 + 1,000 = 2,000

Three kinds of path are exceptions. A register access holds its address,
write and data from its first cycle until the unit answers, and no unit
answers in the first cycle, so the paths from the request to the answer
through a unit are timed over two cycles. The bound checker
``kp_reg_timing_checker`` asserts both conditions on every unit with a
register port in every test. The reset gates the valid and ready outputs of
several units, and since the receiving unit is reset in the same cycle and
the registers behind the gate hold their reset values, no path from
``rst_n`` through such a gate to another unit is timed. Paths from ``rst_n``
to the pins of the block stay timed. Finally, the LED unit's ``scale``
changes only while no slot is held (checker ``kp_gain_checker``), so its
paths through ``kp_channel`` are not timed. Before layout,
``make port-paths-BUILD TOP=unit`` lists every port-to-port path of the
synthesized unit and fails if a port on one is not in a class for such paths,
so a new path through a unit cannot go without a budget.

Every port delay counts from the clock edge at a register of the unit, not
from the edge at its clock port. The budgets assume that in the block every
unit hangs off one balanced clock tree, so that the register in the next unit
that drives an input port, or takes an output, sees the clock edge when the
registers of this unit do. No clock tree of the whole block has been built. A unit laid out alone builds its own tree, and on a large die that tree is
slow: the 128 macros of ``kp_hist`` spread its registers over a 1.2 mm die,
and the clock reaches them about 900 ps after the clock port at WC. Timed
from the clock port, its inputs needed chains of about 30 hold buffers. Each
corner times the reference register with its own tree, and before the tree
is built the clock is ideal.

Results
~~~~~~~

Every row below comes from one run of plain ``make synth`` and then plain
``make pnr`` in a clean clone of d8df2f5, on an 8-core machine with nothing
else running, each layout in turn on all 8 cores (``PNR_CORES`` defaults to
the core count). The layout time is the wall-clock time of the layout alone,
and the equivalence time that of the checker. A unit grows by half or more in
layout, nearly all of it hold buffers. The 50 ps clock uncertainty counts
against hold, and so does the 25 ps that each input may change after the
edge, so at the fast corner a register fed from a port or from another
register through little logic needs one or two buffers.

.. list-table::
   :header-rows: 1
   :widths: 12 11 8 9 9 9 7 7 9 8 11

   * - Unit, build
     - Cells, synthesis / layout
     - Cell area, um^2
     - Setup WNS / TNS at WC, ps
     - Hold WNS / TNS at BC, ps
     - Setup at BC / hold at WC, ps
     - Die, um
     - Layout time
     - Equivalence, routed
     - Reset from X, routed
     - Step of ``make pnr``
   * - ``kp_channel``, full
     - 60,291 / 93,412
     - 12,723
     - 2.8 / 0
     - 6.8 / 0
     - 105.0 / 39.2
     - 183.6
     - 2.5 min
     - pass, 41 s
     - pass
     - pass
   * - ``kp_channel``, minimal
     - 50,517 / 80,375
     - 9,791
     - 28.3 / 0
     - 6.8 / 0
     - 110.7 / 46.7
     - 157.5
     - 2.2 min
     - pass, 26 s
     - pass
     - pass
   * - ``kp_tree``, full
     - 104,826 / 174,051
     - 19,714
     - 77.9 / 0
     - 6.7 / 0
     - 311.6 / 49.8
     - 217.2
     - 5.2 min
     - pass, 90 s
     - pass
     - pass
   * - ``kp_tree``, minimal
     - 101,790 / 150,801
     - 17,426
     - 176.3 / 0
     - 6.2 / 0
     - 351.0 / 37.2
     - 214.3
     - 3.5 min
     - pass, 62 s
     - pass
     - pass
   * - ``kp_rob``
     - 21,964 / 45,360
     - 5,597
     - 101.7 / 0
     - 3.5 / 0
     - 232.8 / 57.3
     - 113.5
     - 2.4 min
     - pass, 12 s
     - pass
     - pass
   * - ``kp_dma``
     - 28,155 / 48,001
     - 5,916
     - 131.4 / 0
     - 7.2 / 0
     - 320.2 / 42.1
     - 122.6
     - 1.7 min
     - pass, 11 s
     - pass
     - pass
   * - ``kp_csr``, full
     - 42,186 / 89,891
     - 9,013
     - 43.5 / 0
     - 8.4 / 0
     - 201.9 / 24.1
     - 132.6
     - 3.9 min
     - pass, 20 s
     - pass
     - pass
   * - ``kp_csr``, minimal
     - 42,408 / 94,193
     - 9,329
     - 33.6 / 0
     - 8.3 / 0
     - 204.6 / 23.1
     - 132.5
     - 4.5 min
     - pass, 19 s
     - pass
     - pass
   * - ``kp_rate``
     - 41,015 / 62,334
     - 7,568
     - 268.3 / 0
     - 7.2 / 0
     - 391.7 / 61.4
     - 141.1
     - 1.9 min
     - pass, 15 s
     - pass
     - pass
   * - ``kp_hist``, full
     - 39,225 / 66,929
     - 441,524
     - 313.8 / 0
     - 1.7 / 0
     - 586.8 / 46.2
     - 895.4
     - 5.3 min
     - pass, 20 s
     - pass
     - pass
   * - ``kp_hist``, minimal
     - 4,359 / 14,096
     - 326,484
     - 306.9 / 0
     - 4.3 / 0
     - 597.6 / 64.5
     - 771.4
     - 3.7 min
     - pass, 3 s
     - pass
     - pass
   * - ``kp_coinc``
     - 5,885 / 9,295
     - 1,031
     - 244.0 / 0
     - 5.9 / 0
     - 380.3 / 43.8
     - 52.3
     - 1.6 min
     - pass, 4 s
     - pass
     - pass
   * - ``kp_wave``
     - 13,028 / 21,728
     - 4,908
     - 208.9 / 0
     - 4.5 / 0
     - 364.5 / 20.5
     - 120.6
     - 2.3 min
     - pass, 7 s
     - pass
     - pass
   * - ``kp_led``
     - 18,952 / 28,257
     - 3,294
     - 106.6 / 0
     - 2.5 / 0
     - 208.5 / 46.6
     - 93.9
     - 1.6 min
     - pass, 10 s
     - pass
     - pass

Every row is clean. Each routed netlist is equivalent to its RTL and leaves
reset with every control output known, and the whole-block netlists pass
their steps too (section Netlist tests). The cell counts and areas after
layout include the memory macros of ``kp_rob`` (4), ``kp_tree`` (4),
``kp_wave`` (8), ``kp_hist`` (128 in the full build, 96 in the minimal one)
and ``kp_channel`` with the fit (4). ``make pnr`` took 67 minutes for
both builds, after ``make synth`` in 345 s. A run at 22db7e4, before the
fresh DRC check and the wiring check were added to the judge, gave the same
figures but for the times. After the run at d8df2f5 the hook that writes the figures
(``syn/signoff.tcl``) was changed to read the router's DRC report in one
pass rather than two, with the same figures written. Only the full
``kp_coinc`` was laid out again after that, with the same figures; the other
13 layouts were not run again. But for ``kp_hist``, every row
gives the same figures, to the tenth of a picosecond, as the layouts of the
same units at c95efc6, 5477078 and 46f36bd, which were run one at a time with
their settings on the command line: the RTL of these units has not changed
since but for comments in ``kp_csr`` and ``kp_tree_table`` and one unused
wire of ``kp_channel`` (ec32f48), and ``syn/config.mk`` now sets for each
unit what those command lines gave.

Some units need settings of the flow of their own, all in ``syn/config.mk``.
The hold repair works on the global routes, and the detailed routes then take
up to about 14 ps from a few short paths into macro pins and between
neighbouring registers, so ``kp_csr``, ``kp_rob`` and ``kp_channel`` repair
hold to a margin of 10 ps (``HOLD_SLACK_MARGIN``) and the full ``kp_tree`` to
25 ps. With 10 ps the full ``kp_tree`` missed hold at BC by 4.4 ps on two
table macro write-data pins, and with the flow's default by 6.7 ps.
``kp_tree`` and ``kp_wave`` are routed with the detailed router's seed set to
2 (``OR_SEED``). The full ``kp_channel`` is placed at a density of 0.70
(``PLACE_DENSITY``). Its paths from ``host_valid``, ``host_write`` and
``host_clear`` to ``host_ready`` pass through the unit from port to port, and
their budget leaves a window of a few picoseconds between hold at BC and
setup at WC, less the gap between the early and late clock at the reference
register. A denser placement shortens the clock tree and narrows that gap.
At the flow's density the path from ``host_valid`` missed hold by 4.6 ps,
with a smaller die (``CORE_UTILIZATION`` 40 and 50) by 5.4 and 6.0 ps, and
one more hold buffer, which adds about 16 ps at BC and 36 ps at WC, breaks
setup. At 0.70 it met hold by 0.67 ps at 16d0dfe, and the whole unit meets
hold at BC by 6.8 ps, a margin that a change of the unit can take away again.

``kp_hist`` is nearly all memory macros, and its die is sized for a
utilization of 55% (``CORE_UTILIZATION``) rather than the flow's 30%. At 30%
the minimal build's 96 macros spread over a 1,043.8 um die, and the paths
from a bank's select register through the 48-to-1 read mux to
``side_rdata_reg`` and ``stored_reg`` of the read-modify-write stage crossed
so much wire that they missed setup at WC by 113.1 ps (TNS -799.5 ps at
5477078 with either router seed, -799.9 ps at 002fdf0), and the register
port's ``s_reg_rdata[18]`` settled 13.9 ps after its budget of 1,050 ps. With
the die sized for 45% the minimal unit met setup at WC by 224.0 ps and hold
at BC by 5.2 ps, and the full one by 184.1 and 4.7 ps. At 55% the minimal
die is 771.4 um and the full one 895.4 um, against 1,043.8 and 1,211.7 um
at 30%, and both meet by the figures of the table. The runs at 45% and the
second run at 30% were made at 002fdf0 with ``make pnr-BUILD TOP=kp_hist``
and the setting on the command line; the RTL of ``kp_hist`` is the same there
as at d8df2f5.

Not run again after this change: the layouts of earlier sections (pile-up
recovery, the fit and the LED unit), which were made under the earlier
budgets of 400 ps and 50 ps on every port that did not add up between units
and which the table above replaces; every top-level test but the first of
each build on the synthesized netlists (``make gate-test-BUILD TEST=all``,
last run at 42f3e41, section Netlist tests). Equivalence was run on the
routed netlists of the units alone, not on any synthesized netlist under
these constraints, nor on the whole block, which has no routed netlist.

Unit sizes
----------

Synthesis keeps each unit apart (``make synth-full``, ``make synth-minimal``,
ASAP7 slow corner, 2,000 ps), so the cells of each unit can be counted. The
figures below are cells and registers of one instance, counted on the release
RTL (42f3e41).

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 12 12 40

   * - Unit
     - Instances
     - Cells, full
     - Registers, full
     - Cells, minimal
     - Memory macros
   * - ``kp_channel``
     - 16
     - 32,290
     - 9,387
     - 32,867
     - none
   * - ``kp_tree``
     - 1
     - 84,816
     - 13,274
     - 86,389
     - 4 x fakeregfile_128x64 (tree tables)
   * - ``kp_rob``
     - 1
     - 20,781
     - 4,473
     - 19,136
     - 4 x fakeregfile_64x64 (payload)
   * - ``kp_dma``
     - 1
     - 28,858
     - 9,340
     - 20,539
     - none
   * - ``kp_csr``
     - 1
     - 38,426
     - 10,030
     - 38,683
     - none
   * - ``kp_rate``
     - 1
     - 35,183
     - 9,759
     - 33,810
     - none
   * - ``kp_hist``
     - 1
     - 41,138
     - 9,014
     - 4,609
     - 128 x fakeram7_2048x39 full, 96 minimal
   * - ``kp_coinc``
     - 1
     - 6,816
     - 1,219
     - left out
     - none
   * - ``kp_wave``
     - 1
     - 12,964
     - 2,966
     - left out
     - 4 x fakeregfile_128x64 (history), 4 x fakeram7_256x32 (buffers)
   * - whole block
     -
     - 786,053
     - 210,267
     - 729,412
     - 144 full, 104 minimal

Each histogram bank holds 48 spectra (16 channels x 3 classes) and 16 pieces of
the PSD map, each 2,048 x 32 bits on one fakeram7_2048x39, so a bank is 64
macros and the live and frozen banks are 128. The minimal build has no map, so
its banks are 48 macros each.

With pile-up recovery and its decay test (RTL of d824bc9) the same runs give
38,378 cells for ``kp_channel`` (38,497 minimal), 47,207 for ``kp_csr``
(47,498) and 39,499 for ``kp_rate`` (37,462), which hold the new registers and
counts, and 896,576 cells for the whole full build and 832,090 for the minimal
one. The other units are within 3% of the table.

Recovery costs about 5,700 cells and 1,850 registers a channel. Most of them
are the engine's 43-sample history of the live stream and a 9-deep level line,
which let the cut search run nine cycles behind the live stream, where the
trigger is already known. The decay test adds about 460 cells and 160
registers of them. It stays that small because it reads its check window from
the integrators' delay line, one flop after the integrators do, rather than
from a longer history.

Verification runs
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - CI from a clean clone with an empty HOME (lint, elaboration, 241 tests
       with coverage of which four are known failures, 38 mutant rows, six
       proofs with their cover tasks and their simulator twins on ten tests) on
       8 cores shared with layout and netlist runs
     - 2,726 s
     - about 30 minutes
     - ``bash .ci/run``
     - 42f3e41
   * - Line coverage of the RTL, every test merged, 4 exclusions with reasons
     - 100.0% (2,848 of 2,848 lines)
     - 90%
     - ``make coverage``
     - 42f3e41
   * - Branch coverage of the RTL (arms of ``if`` and ``?:`` in procedural
       code), the same run
     - 99.9% (1,067 of 1,068 arms, the missing one the saturation of
       TREE_FAULTS)
     - 90%
     - ``make coverage``
     - 42f3e41
   * - Cover points of the test plan (requirements corners, use-case outcomes,
       drops)
     - 35 of 35 reached
     - every point
     - ``make coverage``
     - 42f3e41
   * - Mutant rows (deliberate test bugs on copies of the RTL), 38 rows over
       every unit
     - 33 killed, 2 waived, 3 proved equivalent
     - every row killed, at most 2 waived
     - ``make mutants``
     - 42f3e41
   * - Surviving mutant rows M027 and M036 against the design, Yosys
       equivalence passes with the changed register unmatched, and M032 and
       M045 on a miter with reset in the first cycle, k-induction at depth 3
     - all four equivalent, M032 in 5 to 11 minutes, M045 in about 1 minute
     - proved equivalent or killed
     - ``make mutant-proofs``
     - 42f3e41, M045 on 837e09f
   * - Formal proofs at small sizes: forest traversal of two trees of depth 3
       (bounded, 16 cycles), reorder-buffer order and exactly-once retire
       (bounded, 20 cycles), live plus dead equals elapsed (unbounded),
       histogram bin counts (unbounded), the record ring's head and burst order
       and the drop total handed to the rate unit (unbounded, k-induction at
       depth 4, 8 to 20 minutes under load), each with its cover task
     - all pass
     - every proof passes
     - ``make formal``
     - 42f3e41
   * - The same properties as concurrent SVA in the second simulator, on ten
       unit tests
     - all pass
     - every test passes
     - ``make formal-sva``
     - 42f3e41

Pile-up recovery
----------------

Pile-up recovery by tail extrapolation, the first feature of the later work,
was built after the release (interface specification, section Pile-up
recovery, and design description, section Pile-up recovery). With
``CH_RECOVER.RECOVER`` clear, as after reset, every event is judged as in
release 1.0, and every test of the release passes unchanged. Its decay test
(``CH_RECOVER_CHECK``) is off while ``CHECK_MARGIN`` is 0, as after reset. The
figures below were measured on the RTL of commit d824bc9, the first with the
whole feature and its decay test, except ``make top-psd-recover``, which ran
on caa5251. That commit read the decay test's check window from 32 more
history entries instead of the delay line, and gives the same records and
substitutes in every unit and top-level test. The figures in the other
sections are those of the release and were not run again, apart from the unit
sizes with recovery given in section Unit sizes.

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Use case 1 with pile-up recovery and its decay test on (pile-up
       threshold 40 LSB), both builds, same stimulus
     - 41,400 (minimal) and 41,401 (full) records checked field by field,
       18.72 % and 18.77 % of them recovered (18.7 % at d824bc9), 0
       reorder-buffer or ring drops, ``CLASS_LATENCY_MAX`` 19 cycles
     - 0 drops, 40 cycles
     - ``make top-long-recover``
     - ddac4ff
   * - Use case 2 with pile-up recovery and its decay test on, plus ramps of
       0.1 and 0.5 LSB a sample, rising and falling, after the trigger on four
       channels
     - every event with a PU_IN edge REJECT or RECOVERED, none cutting before
       ``RECOVER_MIN`` classified, every harmed event among the 119 with a ramp
       after the trigger REJECT; but 3 of 1,606 harmed events are classified
       and 1 of them NEUTRON, each with two pulses 3.4 to 6.5 samples apart
       that give no edge before a later recovered pulse, as in the model
     - every affected event flagged, none NEUTRON
     - ``make test-top_use_case_faults_recover`` (failing, section Known
       issues)
     - d824bc9
   * - Pile-up recovery on use case 3: 54,400 first pulses, each with a second
       pulse of 300 to 3,000 LSB from ``RECOVER_MIN`` to the end of the tail
       gate, against the NumPy classifier on the first pulses alone
     - recovered gammas classed NEUTRON 0.187 % against 0.290 % (26,252
       gammas), recovered neutrons classed NEUTRON 96.56 % against 96.64 %
       (26,283 neutrons); 96.59 % at d824bc9, before the span's stuck rules
       that look at flats, which run here with recovery's ``PU_THR``
     - gammas at most 0.5 point above, neutrons at most 5 points below, 20,000
       of each
     - ``make recover-pairs``
     - ddac4ff
   * - Use case 3 with pile-up recovery and a second pulse on half the pulses
     - classified gammas classed NEUTRON 0.275 % against 0.328 % (58,573
       gammas; 58,603 at caa5251 with the same figure, 30,028 of them
       recovered)
     - at most 0.1 point above the reference
     - ``make top-psd-recover``
     - ddac4ff
   * - Directed recovery tests on both builds: the cut at ``RECOVER_MIN`` - 1,
       ``RECOVER_MIN`` and the last span sample, ``CUT_BACK`` 0 and 15,
       ``FIT_LOG2`` 0 and 4, gaps and over-range in the level window and after
       the cut, saturated and third pulses, a stuck bit at each of the 32
       indices before the cut, the falling-tail margin on both sides, ramps
       after the trigger with and without a second pulse, negative levels,
       commits, bank swaps and resets in mid-recovery, the new registers; the
       decay test's margin on both sides, gaps and the qualifying peak at the
       check window, ramps with a second pulse, ``CHECK_MARGIN`` 0 and commits
       while a recovered event is open
     - all 16 runs pass, every record equal to the model's and to the test's
       own replay of the rules; every ramp event of ``top_recover_ramp``, and
       of ``top_recover_check`` with the decay test on, REJECT; every stuck bit
       STUCK
     - every event as the specification predicts
     - ``make test-top_recover_cut``, ``make test-top_recover_check`` and the
       other ``top_recover_*`` tests
     - d824bc9
   * - Random recovery and decay-test settings and gates under Poisson pulses,
       with commits, gaps and over-range
     - 388 of 1,560 events recovered on each build, 178 of them with the decay
       test on and 37 refused by it, every record equal to the model's
     - every record as the model predicts
     - ``make test-top_recover_random``
     - d824bc9
   * - The engine alone against the testbench's own reference, at the channel's
       lags and at the shortest ones
     - 8 runs pass; in the directed run 117 events recovered (33 with the decay
       test) and 35 refused (25 by the decay test alone)
     - every substitute as the reference predicts
     - ``make test-recover_directed`` and the other ``recover_*`` tests
     - d824bc9
   * - Synthesis of ``kp_channel`` with recovery, slow corner
     - met with 198 ps to spare, 37,600 cells, 11,227 registers (31,931 and
       9,379 in the release)
     - 0 ps or better
     - ``make pnr-full TOP=kp_channel`` (its synthesis step)
     - d824bc9
   * - Layout of ``kp_channel`` with recovery
     - 60,191 cells, 7,304 um^2, setup WNS 230 ps and hold WNS 5.7 ps with no
       negative TNS, no router DRC, no unrouted net, 3.4 min
     - clean at WC and BC
     - ``make pnr-full TOP=kp_channel``
     - d824bc9
   * - Routed ``kp_channel`` with recovery against its RTL, and reset from X
     - equivalent with x free, 39 s; reset from X passes on the synthesized and
       the routed netlist
     - pass
     - ``make equiv-full TOP=kp_channel``, ``make reset-x-full TOP=kp_channel``
       (also ``NETLIST=synth``)
     - d824bc9
   * - Timing margin of ``kp_channel`` with recovery, built for speed
     - worst slack 629 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_channel``
     - d824bc9
   * - Timing margins of ``kp_csr`` and ``kp_rate`` with the new registers and
       counts
     - worst slack 470 ps and 808 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=kp_csr``, ``make margin TOP=kp_rate``
     - d824bc9
   * - Minimal build with recovery, synthesis estimate
     - met with 71 ps to spare (832,090 cells)
     - 0 ps or better
     - ``make synth-minimal``
     - d824bc9
   * - Full build with recovery, synthesis estimate
     - met with 123 ps to spare (896,576 cells)
     - 0 ps or better
     - ``make synth-full``
     - d824bc9
   * - Mutant rows on the new lines (M043 to M050)
     - 6 killed, M045 and M049 proved equivalent on a reset miter (M049 at
       induction depth 8)
     - every row killed or proved
     - ``make mutants``, ``make mutant-proofs``
     - d824bc9
   * - CI from a clean clone with an empty HOME on commit 0011072 (the RTL of
       d824bc9): lint, elaboration, 274 tests with coverage (six known
       failures, the four level-only live-time runs and use case 2 with
       recovery on both builds), 46 mutant rows, the proofs and their twins, on
       8 cores shared with long runs
     - 1,951 s; lines 100.0% (3,013 of 3,013), branches 99.9% (1,139 of 1,140),
       36 of 36 cover points; 39 rows killed, 2 waived, 5 proved equivalent
     - about 30 minutes; 90% of lines and branches; every row killed or proved,
       at most 2 waived
     - ``bash .ci/run``
     - 0011072

Template fit
------------

The template-fit second discriminant, the second feature of the later work,
was built after pile-up recovery (interface specification, section Template
fit, and design description, section Template fit). It is in the full build
only. With ``FIT`` clear in every fit setting, as after reset, every event is
judged as before, and every earlier test passes unchanged. The RTL of the
figures below is that of commit 4c8773a, apart from ``kp_csr``, whose refused
reads return 0 from 8e4f9f9 on. The tests ran on main at 5963809 and later,
with that RTL. The use-case runs take the fit window and residual tree of the
use-case table (interface specification, section Use-case settings), which
opens the window at the trigger sample from 60c88f0 on and at -8 before it.

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Directed top-level fit tests on the full build: window edges and
       lengths, phase boundaries, faults in the window past the gates, FIT
       clear, swaps around events, load rules, events before the first swap,
       CLEAR walks, held-bank reads, the record select, closes together, reset
       in mid-window, the latency with the window ending last, a recovered
       event's fit, use case 4 with fit swaps; the build without the fit
     - 18 tests on the full build and ``fit_minimal`` on the minimal build
       pass, every event's four fit features, reasons, class and record equal
       to the model's
     - every event equal to the model
     - ``make test-top_fit_*``, ``make test-top_reconfigure_fit``, ``make
       test-top_recover_fit``, ``make test-top_fit_minimal_min``
     - 600b5d9
   * - ``kp_fit`` alone against the testbench's own reference: random and
       extreme windows, weights and samples, edges, back-to-back events, FIT
       clear, timing, host port and walks, reset
     - 10 runs pass; ``FIT_A``, ``FIT_B`` and ``FIT_ENERGY`` final 6 cycles and
       ``FIT_RESIDUAL`` 18 cycles after the window's last sample, a held-bank
       read waits at most 130 cycles
     - exact; 8 and 24 cycles; 160 cycles
     - ``make test-fit_random`` and the other ``fit_*`` tests
     - 5963809
   * - Residual against an exact wide reference, 640 template pulses of 40 to
       8,191 LSB with 3 LSB noise, windows of 64 and 128 samples (review TF3)
     - equal to the specification's formula; the shortening error at most
       0.108 of a quarter of the window's noise energy up to 6,000 LSB and
       0.0084 of 2^-16 of ``E``
     - below 1 of each
     - ``make test-fit_residual``
     - 5963809
   * - Use case 1 with the fit and the residual tree on the full build (the
       window and residual tree of the use-case table, same stimulus as
       ``make top-long``)
     - 41,405 records checked field by field with their fit features, 0
       reorder-buffer or ring drops, ``CLASS_LATENCY_MAX`` 19 cycles, 9,471
       events rejected by the residual tree
     - 0 drops, 40 cycles
     - ``make top-long-fit``
     - 60c88f0
   * - Use case 3 with the fit, short run of 960 clean pulses
     - none rejected by the residual tree, and none with a residual above
       the floor
     - at most 1% rejected
     - ``make test-top_use_case_psd_fit_short``
     - 60c88f0
   * - Use case 3 with the fit, 104,000 clean pulses, half on the forest on
       the fit features and half on the forest on both discriminants,
       against the floating-point fit of ``dv/uc3/fit_reference.py``
     - gammas classed NEUTRON 0.003% by the forest on the fit features
       against 0.003% by the reference (52,020 pulses), and 0.000% by the
       forest on both discriminants against 0.000% (51,980 pulses); the
       residual tree rejects 2 of the 104,000 pulses (0.002%), the only two
       with a residual above the floor. With the earlier window from -8 it
       rejected 6 (0.006%), and 25.07% of the pulses left 1% of
       ``FIT_ENERGY`` or more in a residual above the floor (9e202d1). The
       same figures at ddac4ff, after the span's stuck rules that look at
       flats
     - at most 0.1 point above the reference; at most 1% rejected
     - ``make top-psd-fit``
     - 60c88f0, ddac4ff
   * - Use case 2 with the residual tree in the use-case table and pile-up
       recovery on, same pulses as ``top_use_case_faults_recover``
     - 4,213 records equal to the model's; all 1,609 harmed events REJECT,
       none NEUTRON; the residual tree rejects 1,305 events, 1,287 of them
       harmed, among them the three close pairs of
       ``top_use_case_faults_recover`` and a ramp after the trigger that no
       other reason rejected on that RTL. With the earlier window
       from -8 and a ratio of an eighth, 3 harmed events were classified and
       1 of them NEUTRON (9e202d1)
     - every harmed event REJECT, none NEUTRON
     - ``make top-long-fit``
     - f537a50
   * - Synthesis of the full build with the fit, slow corner
     - met with 113 ps to spare (1,061,506 cells, 208 macros) at effort 3;
       at effort 2 it missed by 44 ps on a 26-bit increment of the fit engine
     - 0 ps or better
     - ``make synth-full``
     - 54ac600
   * - Synthesis of the minimal build, the same
     - met with 117 ps to spare (821,176 cells, 104 macros)
     - 0 ps or better
     - ``make synth-minimal``
     - 54ac600
   * - Synthesis of both builds after the register block's refused reads
       return 0, the whole block aimed at 0.85 of the period
     - full build met with 143 ps to spare (1,062,956 cells), minimal build
       with 124 ps (831,120 cells); at aim 0.9 the same RTL missed by 34 ps
       and 84 ps (section Known issues)
     - 0 ps or better
     - ``make synth-full``, ``make synth-minimal``
     - f95bb2b
   * - Timing margins built for speed: ``kp_channel`` with the fit,
       ``kp_tree``, ``kp_csr``, ``kp_fit`` alone
     - worst slack 530 ps, 420 ps, 480 ps and 879 ps, no endpoint under 200 ps
     - 200 ps on every endpoint
     - ``make margin TOP=unit``
     - 4c8773a
   * - CI from a clean clone with an empty HOME on commit f4922e1: lint,
       elaboration, 310 tests with coverage (six known failures, the four
       level-only live-time runs and use case 2 with recovery on both builds),
       52 mutant rows, the proofs and their twins, on 8 cores
     - 1,365 s; 304 passed, 0 failed; lines 100.0% (3,272 of 3,272), branches
       99.9% (1,247 of 1,248), 40 of 40 cover points; 44 rows killed, 2 waived,
       6 proved equivalent
     - about 30 minutes; 90% of lines and branches; every row killed or proved,
       at most 2 waived
     - ``bash .ci/run``
     - f4922e1
   * - Mutant rows on the new lines (M051 to M056)
     - 5 killed; M053 proved equivalent on a miter of ``kp_fit`` under the
       engine's input contract (``|y| < 2^20``, a legal window, an event only
       when the engine is idle), assumed as the specification gives it and
       asserted by ``kp_fit_checker`` in simulation, not proved upstream;
       k-induction at depth 5, about 1.5 minutes with its cover task
     - every row killed or proved
     - ``make mutants``, ``make mutant-proofs``
     - affcaab, M053 on 91e3d48

The fit costs about 9,800 cells a channel (``kp_channel`` grows from 38,020 to
47,826 cells in the full build's synthesis) and 16,000 in ``kp_tree`` (85,279 to
101,297), most of them the three multiply-accumulate lanes and the twelve-way
feature select. The 64 weight memories add 64 fakeram7_256x32 macros.

LED pulser and gain tracking
----------------------------

LED pulser and gain tracking, the third feature of the later work, was built
after the template fit (interface specification, section LED pulser and gain
tracking, and design description, section LED pulser and gains). It is in both
builds and off after reset (LED disabled, TRACK and SCALE clear, every gain
1.0), and with it off every earlier test passes unchanged. The figures below
were measured on branch commits between 6802d79 and 3eb2955, whose RTL of
``kp_led``, ``kp_gain`` and the channel is that of 728c171 apart from the
counters of the rate and DMA units, and the tests were run again by the CI run
given in the last row.

.. list-table::
   :header-rows: 1
   :widths: 30 32 14 16 8

   * - Figure
     - Result
     - Target
     - Make target
     - Commit
   * - Directed top-level LED tests on both builds: fires and the FIRE
       refusals, window edges, LED events with each reason, bursts of 16 LED
       closes, every scaled feature at three gains, TRACK, ``LED_AVG`` and
       ``LED_REF`` changed in mid-queue and mid-block, misses, busy fires and
       the dark fibre, resets in mid-window and mid-update, live and dead
       over windows
     - 10 tests on each build pass, every record, gain update, ``LED_MEAN``,
       LED count and alarm equal to the model's
     - every event equal to the model
     - ``make test-top_led_smoke`` and the other ``top_led_*`` tests
     - 6802d79
   * - ``kp_led`` alone against the testbench's own reference, and its
       engine's target against the exact quotient over 3,513 corner pairs and
       300,000 log-uniform pairs of ``M`` and ``LED_REF``
     - 20 runs pass; the target equal to ``min(floor(R * 2^14 / M), 65535)``
       in every pair, every ``LED_SMOOTH`` and clamp as specified, 16 updates
       of one fire 97 edges apart
     - exact
     - ``make test-led_engine_random`` and the other ``led_*`` unit tests
     - ec6dab2
   * - ``kp_gain`` alone against a reference of the scaling, with the worst
       case of two events back to back
     - 3 runs pass; the last scaled feature final 13 cycles after the raw
       close at worst
     - 14 cycles (``KP_SCALE_LAG``)
     - ``make test-gain_worst``
     - fb65c98
   * - Use case 1 with the LED on every channel at ``LED_PERIOD`` 8,192,
       SCALE and TRACK set (same stimulus as ``make top-long``)
     - 42,981 records on the full build and 42,971 on the minimal build, 0
       reorder-buffer or ring drops, ``CLASS_LATENCY_MAX`` 35 and 34 cycles,
       440 and 437 gain updates
     - 0 drops, 40 cycles
     - ``make top-long``
     - 0ebb621
   * - Use case 2 with the LED on
     - 4,450 records equal to the model's on each build, every harmed event
       REJECT, none NEUTRON, 96 physics events with LED light in their gates
       and none NEUTRON
     - every harmed event REJECT, none NEUTRON
     - ``make test-top_led_use_case_faults``
     - 0ebb621
   * - Use case 3's live time at 2 Mcps with the LED on, ``STEP_ARM`` set
     - worst 0.0044% (full build, 0.0043% at 0ebb621 and at 68eff8f) and
       0.0041% (minimal build), 0 of 32 channel intervals over 0.1%, the
       window indices of masked channels left out of the true live time
     - 0.1%
     - ``make test-top_led_live_time_step``
     - ddac4ff
   * - Use case 4 with GAIN writes, LED settings and TRACK changed mid-run
     - every record equal to the model's; 12 GAIN writes accepted and 7
       refused, TRACK cleared over queued updates 6 times, ``LED_AVG``
       changed mid-block 12 times, 53 gain updates (full build)
     - every event equal to the model
     - ``make test-top_led_reconfigure``
     - 0ebb621
   * - Short drift run in CI: blocks of two fires, a 2% ramp and a step, on
       the minimal build
     - every record, gain and count equal to the model's; line peak worst
       4.29% from nominal, rms gain error 1.33%, the step within 3.0% from
       the third update, no gamma classed NEUTRON with or without drift
     - the run's own looser limits (5%, 2%, 3 updates), stated in the test
     - ``make test-top_led_drift_short_min``
     - 0ebb621
   * - Drift run: use case 3's pulses and a line at 1,500 LSB (a quarter of
       the pulses, about 50 kcps a channel) on 16 channels, detector gains
       ramping +10% (channels 0 to 7) and -10% (8 to 15) over 60 updates
       after the first 10, a +5% step on channel 3 at
       update 40, the LED's light with 2% rms spread, ``LED_PERIOD`` 8,192,
       ``LED_AVG`` 4, ``LED_SMOOTH`` 1, 1,152 fires (9,446,537 cycles), beside
       the same run without drift, minimal build. ``LED_REF`` is each
       channel's nominal LED TOTAL, which the harness computes from the
       stimulus. Unlike use case 3's own set the run turns the pile-up
       inspector on (use case 2's ``CH_PILEUP``), so that physics pulses in
       the LED's gates do not bias the blocks
     - every record equal to the model's (32,542); the line's peak after the
       first ten updates within 0.52% of nominal on every channel, where the
       unscaled line spreads over about ±10%; rms gain error 0.432% over 934
       updates (worst channel 0.606%, 0.349% without drift); the step below
       1% from the third update (+2.23, +1.36, +0.77%); gammas classed
       NEUTRON 0.366% against 0.412% without drift (6,549 gammas in both
       runs); 52 minutes for each run
     - 1%; 0.5%; 4 updates; 0.1 point
     - ``make top-led-drift``
     - a505925 (7929697 and ddac4ff gave the same figures)
   * - Synthesis of both builds with the LED unit, the whole block aimed at
       0.9 of the period
     - full build met by 86 ps (1,135,814 cells), minimal build by 131 ps
       (891,319 cells)
     - 0 ps or better
     - ``make synth-full``, ``make synth-minimal``
     - 3eb2955
   * - Layout of ``kp_led`` and of ``kp_channel`` with the gain scaler
     - both clean at both corners, equivalent to their RTL and known after
       reset from X (section Unit layouts)
     - clean, equivalent, known
     - ``make pnr-full TOP=kp_led``, ``make pnr-full TOP=kp_channel``
     - 24cecc5, 7929697
   * - CI from a clean clone with an empty HOME on commit f0fcc22: lint,
       elaboration, 364 tests with coverage (six known failures, the four
       level-only live-time runs and use case 2 with recovery on both
       builds). The coverage report stopped on ``led_model``, a model test
       that runs no design model, which was then left out of the coverage
       data (f24f776), and the report, 60 mutant rows, the proofs and their
       twins ran on the same clone's test data at f24f776, on 8 cores shared
       with other runs
     - 358 passed, 0 failed; lines 99.9% (3,699 of 3,701), branches 99.7%
       (1,397 of 1,400), 40 of 40 cover points; 51 rows killed, 2 waived, 7
       proved equivalent; every proof and twin passed; about 53 minutes
     - about 30 minutes; 90% of lines and branches; every row killed or proved,
       at most 2 waived
     - ``bash .ci/run``
     - f0fcc22, f24f776
   * - Mutant rows on the new lines (M057 to M064)
     - 7 killed; M061 proved equivalent on a miter of ``kp_led`` (the reset
       value of the dead level's opening edge, which is compared only with the
       age of the last fire, and that age rests above every opening edge until
       a fire loads it)
     - every row killed or proved
     - ``make mutants``, ``make mutant-proofs``
     - 41955a8, M061 on f2390f4

The LED unit costs 18,479 cells in synthesis (4,438 flops, one multiplier),
and the gain scaler about 4,600 cells a channel (``kp_channel`` grows from
47,214 to 51,846 cells).

Runs repeated after the six later span rules
--------------------------------------------

At 46f36bd, with the six later span rules and the kink scaled by the height,
these runs gave the same figures as at ddac4ff: use case 1 (``make top-long``,
0 drops, 19 cycles on both builds, 35 and 34 with the LED), use case 1 with
recovery (``make top-long-recover``, 19 cycles, 18.77% and 18.72% recovered,
the 18.8% and 18.7% above), the recovered pairs (``make recover-pairs``,
0.187% against 0.290% and 96.56% against 96.64%), use case 3 with a second
pulse (``make top-psd-recover``, 0.275% against 0.328%), and the use-case-2
fault mix and its run with recovery in CI. ``make top-psd``, ``make
top-psd-fit``, ``make top-long-fit``, ``make top-led-drift`` and the long
live-time runs were not run again: ``make top-psd`` keeps ``PU_THR`` at its
top, where no span rule can fire, and the others were left for lack of time,
so their rows keep their earlier commits.

``bash .ci/run`` on a clean clone at ec32f48 passed lint and elaboration and
ran every test: 406 passed and the 12 known failures failed as listed. It ran
beside the long runs above on the same 8 cores, and three tests
(``top_reconfigure``, ``top_hist_poisson`` and ``top_hist_poisson_min``) hit
their wall-clock limit of 300 s; each passed when run again alone in that
clone. ``make coverage-report`` on that run then gave 99.9% of lines, 99.8%
of branches and 40 of 40 cover points, ``make mutants-ci`` 51 killed, 2
waived, 7 equivalent and none left, and ``make formal`` and ``make
formal-sva`` passed.

Known issues
------------

A test that fails for one of these reasons stays in the suite and is listed
in ``dv/known_issues.txt`` as ``TEST | CHECK | REASON``. The summary of
``make test`` counts such a test as known only when it fails, its only
failing check is the one named and that check's error count equals the
run's. Any other outcome (another check, a time-out, a model that did not
build or a missing result) fails the run, and a listed test that passes is
reported so that its line can be removed.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Reason
   * - Synthesis effort and aim
     - The full build with the fit meets 2,000 ps at the synthesis effort of 3
       (113 ps to spare) and misses by 44 ps at effort 2, on a 26-bit
       increment of the fit engine that the area-saving goal left slow. Built
       for speed the channel keeps 530 ps, so effort 3 is now the default,
       and the figures of the earlier sections were measured at effort 2.
       The estimate of the whole block also swings by 50 to 100 ps between
       small changes of the RTL. Before the LED unit both builds missed at the
       aim of 0.9 (full by 34 ps, minimal by 84 ps) on counters of
       ``kp_rate``, so the whole block was aimed at 0.85. The rate unit's
       counts and then the DMA unit's drop counters were shortened, and with
       the LED unit both builds meet at 0.9 (86 ps and 131 ps, ``make
       synth-full`` and ``make synth-minimal`` at 3eb2955), so the whole block
       is aimed at 0.9 like a unit alone. Two versions of the DMA counters
       that differ only in how they find all ones moved the two builds by 53
       and 63 ps, and the period count of ``kp_led`` was the worst path of
       one of them, so the next change of the RTL can still move a build out
       of the clock. The margin of each unit built for speed (``make margin
       TOP=unit``) is the steadier figure. The six later span rules moved the
       builds out of the clock by 73 and 162 ps at af21d28 and back in by 88
       and 63 ps at 46f36bd, on the same path of ``kp_led`` each time.
   * - Residual of clean pulses
     - A fit window that opens before the trigger sample holds the pulse's
       rise, where the templates, placed by the CFD crossing and the phase,
       stand off the pulse by a fraction of a sample, so a clean pulse leaves
       up to about 10% of its energy off the plane. With the window from -8,
       99.9% of the 37,979 residuals above the floor in ``make top-psd-fit``
       left up to 9.77% of ``FIT_ENERGY`` and the largest 48.66% (9e202d1). A
       residual tree on such a window can reject from an eighth of
       ``FIT_ENERGY`` on at best, which a small close pile-up or a ramp after
       the trigger does not reach. The use cases open the window at the
       trigger sample, where 2 of the 104,000 clean pulses have a residual
       above the floor (60c88f0).
   * - Use case 2 with pile-up recovery
     - With recovery and its decay test on, 1 of 1,606 harmed events of the
       use-case-2 mix is classified, NEUTRON (``make
       test-top_use_case_faults_recover`` and ``make
       test-top_use_case_faults_recover_min``, known failures, at ddac4ff).
       The span's new stuck rules reject the two others that were
       classified at d824bc9, two GAMMA. Each holds two
       pulses 3.4 to 6.5 samples apart, too close for the second to stand
       ``PU_THR`` above the first's fall, so it gives no edge, and a later
       pulse in the tail gate that is recovered. Only that later edge counts,
       so the early pulse stays in the samples before the cut. No edge rule
       sees such a pair (review finding PR4), and without the later pulse the
       rules give the event no reason with recovery on or off. The model
       predicts the same records. With the fit, the use-case residual tree
       rejects all three (``make top-long-fit`` at f537a50): they leave 1.89%,
       1.19% and 15.87% of ``FIT_ENERGY`` in their residuals, over its ratio
       of 1/128. Every ramp after the trigger that harms an
       event is now REJECT: before the decay test, 28 such events and a slow
       ramp under ``DRIFT_SLOPE`` were classified, 15 of the 32 then NEUTRON.
   * - Live time of use case 3 with ``STEP_ARM`` clear
     - With the level re-arm alone live time misses 0.1% at 2 Mcps per channel:
       up to 0.54% and 0.92% on the whole-LSB lanes of the harness over
       50,000-cycle intervals and 0.155% over 1,000,000-cycle intervals, and up
       to 0.34% and 0.91% on lanes with fractional offsets (section Use case
       3). The noise of the 256-sample average (0.19 LSB rms at 3 LSB noise)
       carries the re-arm across a code edge, and at 2 Mcps a moved re-arm now
       and then decides whether the next pulse arms, which costs a whole event,
       about 0.5% of an interval's live time. With ``STEP_ARM`` set a steep
       pulse arms by its raw step without waiting for the re-arm, and the wait
       counts as live, which takes the baseline out of that decision, and a
       step arm searches its trigger on the CFD of the signal measured from the
       sample before the arm, where the baseline cancels (design description,
       section Baseline and live time at high rate). What is left is one cycle
       now and then, where the level rule arms one index ahead of the step rule
       on a first sample at the threshold. The four runs with the level re-arm
       alone (``top_live_time``, ``top_live_time_min``,
       ``top_live_time_offset`` and ``top_live_time_offset_min``) stay in the
       suite as known failures.
   * - Shift test and slow tails
     - The shift mean includes the event's own tail after the last gate, so
       ``SHIFT_LIMIT`` must clear the tail of the largest clean pulse (about 10
       LSB for a 3000 LSB neutron and a 200-sample gate). A ramp that adds less
       than that by the end of the gate passes unflagged. Measuring later would
       move the class past the 40-cycle budget.
   * - Pulses under the arm threshold
     - The level freeze starts at ``ARM_THR``, or at half of it with
       ``FREEZE_HALF``, so a pulse that never reaches that level, and cannot
       arm, is averaged into the baseline with its whole area. Pulses of 30 to
       45 LSB against ``ARM_THR`` 50, one per 300 samples, move the baseline by
       6.1 LSB with the bit clear and 0.36 LSB with it set (``make
       test-fe_freeze_half``). Pulses under half the threshold are not caught
       by either.
   * - Small pile-up
     - A pulse that never stands ``PU_THR`` above the tail it rides on gives no
       edge, so it sets no pile-up reason and can still move the SHIFT mean, by
       up to about half the threshold for the use-case shapes. An event whose
       own pulse stays below ``PU_THR`` has no peak, so a later pulse in its
       gate does not set PU_IN.
   * - Capture outcomes under back-pressure
     - The cycle an engine becomes free is not fixed by the specification, so
       the top-level checker lets the design settle a candidate whose engine
       may or may not be free. Under AXI back-pressure that is about half the
       candidates (``make test-top_capture_poisson``), with the bus always
       ready 2 % (``make test-top_capture_poisson_ready``).
   * - Slot free edge in the model
     - The specification frees a slot at edge ``F = max(A + 4, K + 5)``,
       which the arm sees from ``F - 2``, and frees at most one slot an edge
       in round-robin order. It gives the edge of the coincidence result, but
       times PU_POST, SHIFT and the class from the close or from the
       integration of the span's last sample, and places admission only
       within 40 edges of the close. The reference model therefore knows
       ``F`` exactly only when the coincidence result comes last and no
       other slot is due with it. Otherwise the model bounds ``F`` between
       an edge where the slot is surely held and one where it is surely
       free, and two figures of that bound are the model's own, not derived
       from the specification: the close at most 81 edges after index
       ``t + Eclose`` and the class at most 104 edges after the close. A
       pulse that would arm only on a slot inside the bound is
       counted as ambiguous, and a test fails on any unless it expects them.
       ``make test-top_slot_free_late`` and ``make
       test-top_slot_free_late_min`` put pulses across the bound on purpose
       and pass (839a21e).
   * - Class latency for large bursts
     - A burst of seven events closing together with k = 2 takes 37 cycles
       after close, which with the 5-cycle close lag can reach 42 cycles from
       the last gate, over the 40-cycle target. Sixteen simultaneous closes
       measured 41 cycles (``make test-top_close_all_min``). The use-case run
       stays at 19. With the LED unit's ``SCALE`` set every close comes 14
       cycles later, so three events closing together with k = 2 can take 43
       cycles from the last gate. Use case 1 with the LED and scaling on
       measured 35 cycles (``make top-long``).
   * - Gain scaling with the fit's residual tests
     - With ``SCALE`` set an event whose fit window ends last is classed up
       to ``29 + 14 + 5r`` cycles after the window's last sample, 53 cycles
       for the use-case residual tree with ``r = 2``, over the 40 cycles of
       use case 1. Use case 1 with the fit and with the LED were each
       measured within 40, but not the two together.
   * - Drift run on the full build
     - The drift run ran on the minimal build only, so the fit's record select
       under drifting gains (review LED1) is covered by
       ``top_led_scale_features`` at fixed gains, not by a drifting run.
   * - LED page in a wider build
     - ``kp_led`` follows ``NUM_CHANNELS`` inside, but ``LED_MASK``, the
       alarm registers and ``LED_STATUS`` hold one bit a channel in a 16-bit
       field, so a 32-channel build needs a wider layout of the LED page.
   * - Saturation of the LED counts
     - ``LED_MISS``, ``LED_BUSY``, ``LED_OUTLIER`` and ``LED_RUN`` saturate at
       65,535 and ``LED_FIRES`` wraps at 2^32, but no test reaches them, which
       takes more than 500 million cycles.
   * - Coverage of continuous assignments
     - Verilator's line and branch coverage has points in procedural code only,
       so logic written as continuous assignments (including their ``?:``) is
       not measured by these figures. Toggle and expression coverage were not
       run.
   * - Bounded formal proofs
     - The forest proof holds to 16 cycles after reset and the reorder-buffer
       proof to 20, not beyond. On the reorder buffer the unbounded engines did
       not close (ABC's pdr was still working after ten minutes, and
       k-induction failed from an unreachable state), and the forest proof is
       sized so that every result falls inside its depth. Each proof runs at
       small sizes with narrow values (see the test plan, section Formal
       proofs).
   * - Scope of the DMA proof
     - The DMA proof runs with the ring at base 0, rings of 8 or 16 slots,
       register writes only, the trace ring unused and reset in the first cycle
       only. Its order proof closes only with helper invariants that name
       registers of the ring, so a change of the ring's RTL may need them
       updated. The record balance (once a ring is idle, the records taken
       equal ``WRITTEN`` plus the three drop counts) did not close by
       k-induction in the time available, because the induction also needs the
       write sequencer's queues tied to the staging pointers. It is checked in
       every test by a bound checker, not proved. Its cover task does not reach
       a wrap of the ring, which needs about 30 cycles from reset. The order
       task took 8 to 20 minutes on the loaded 8-core machine, over the few
       minutes aimed at for each proof, so it has a wall of 1,800 s (see the
       test plan, section Formal proofs).
   * - Unit references share an author with the RTL
     - The unit testbenches of the DMA, integrators, trigger, restorer, pile-up
       inspector, histograms, rate unit, coincidence, waveform capture and
       gain scaler were written by their designers. The top-level model, written from the
       specification alone, checks the same units end to end.
   * - Stuck bit folding a large pulse
     - The span verdict sees a fold by a rise from below the baseline or by a
       fall of half the bit's weight. Under a pulse far above the bit's weight
       (bits 11 and 12 under 4,000 to 12,000 LSB) the folded top can stay above
       the baseline and the falls stay under half the weight, so such an event
       carries no STUCK. It still gives a peak and a second edge, and the
       pile-up inspector rejects it with PU_IN (``make
       test-top_fault_stuck_sweep``: 31 such events, none NEUTRON). A pulse
       that barely crosses the edge of a bit, on a lane whose level lies within
       about a quarter of the bit's weight above the floor of its block, can
       fold without either step and pass.
   * - Stuck bit outside the span
     - A pulse that arrives in the last samples of the gate can fold after the
       span ends, which changes the event's tail without leaving a step inside
       the span. Such a pulse is pile-up as well, so PU_IN usually rejects the
       event, and in the sweep's one case (bit 9 at 1) DRIFT and PU_IN did
       (``make test-top_fault_stuck_sweep``).
   * - Intermittent stuck bit
     - The span rules see nearly every bit of 5 to 12 that sticks or comes
       free inside a span, but not one whose stuck value differs from the
       true one only on samples of the pulse's rise and top, or of a fall
       that bends more than the bit's weight. A clean pulse of slightly other
       height, start or decay gives the same samples within the noise
       (specification, section Input faults), so no rule over one span can
       flag such an event without flagging clean pulses. In the random runs
       that stick one bit of 5 to 12 at every pulse (``make
       test-top_fault_stuck_inside_span_1`` to ``_10``, also ``_min``), 2 of
       2,582 harmed events carry no reason, both GAMMA, and no harmed event
       is NEUTRON (46f36bd). Seeds 1 and 6 fail their harm check with one
       event each and are listed in ``dv/known_issues.txt``, and the other
       eight pass. ``make test-top_fault_stuck_span_h`` (also ``_min``) holds
       two true neutrons whose rise and top a bit 5 or a bit 6 lifts, and
       both are NEUTRON with no reason, so it fails its harm check and is
       listed too. The hold window sees a bit inside the noise, and it is
       only sound for such bits, so ``NOISE_BITS`` must follow the lane's
       noise (``make test-trig_stuck_loose``).
   * - Pile-up threshold of the next event at a span's end
     - Found by reasoning and shown on the unit alone, not by a top-level
       test. When the walk of an event starts in the cycle after the last
       sample of the event before, and a commit between their triggers
       changed ``PU_THR``, the older rules of ``kp_gate_stuck`` judge that
       last sample with the new event's ``PU_THR`` at stage 1 and at the
       step stage (the step rules, the per-bit limits, the sudden fall and
       the flat levels). The earlier event can then be STUCK when its own
       ``PU_THR`` is 0, or lose the span rules on its last sample. Carrying
       the threshold with the sample to those stages (about 30 flops) would
       mend it.
   * - Sawtooth on noise
     - The sawtooth rule takes a fall and a later rise of more than half a
       bit's weight while the bit keeps its value. For bit 5 that is 16 LSB,
       about five times the rms noise of the use cases, and a single noise
       sample that stands about 18 LSB below both neighbours without moving
       bit 5 meets it, so a clean event can get STUCK and be rejected. In
       ``make test-top_use_case_faults_recover`` one event that no fault
       touched is flagged this way (channel 7, trigger at 93,808, the lane at
       149 LSB reading 159, 140 and 158), which brought the flagged good
       events of that run to 289 of 1,696 at 7ff99c4 from 288 at 839a21e, and
       the rules that look at flats bring them to 290 at ddac4ff and the six
       later span rules to 295 at 46f36bd. The suite does
       not measure the rate of such flags on clean noise, and
       ``make test-top_clean_use_case`` flags none of its 662 clean events.
   * - STUCK on pile-up
     - The span verdict assumes that the event's own pulse decays inside the
       span. A second pulse that starts in the last one to four samples of the
       span can jump over a whole block of a middle bit, so that this bit keeps
       one value while a higher bit changes, and an event on a clean lane gets
       STUCK. The rule of a bit stuck to the end reaches further back, one
       that rises on a steep tail can meet the sawtooth or the sudden fall, a
       pulse on the first fall the concave fall or the kink, and the tail of an
       earlier pulse or a small pulse just before the trigger the offset start
       or the offset before the pulse. Such
       an event almost always has PU_IN or PU_PRE as well, or a second pulse
       in its span, so it is REJECT either way, but it is counted under the
       wrong reason. The top-level stuck sweeps therefore accept STUCK beside
       PU_IN or PU_PRE and where another pulse starts in the span, on a clean
       lane or before the fault. The undershoot fault of the use-case runs
       starts with a step of 40 to 200 LSB, which can meet the fall between
       flats, so an undershoot event can be STUCK beside NEG_TAIL. In
       ``make test-top_use_case_faults`` 136 of 1,904 good events carry a
       reason (46f36bd), against 131 before the six later span rules
       (ddac4ff).
   * - Step rules and pulse shape
     - The fall rule and the sudden-fall rule of the span verdict assume that
       a pulse falls by less than half its height between two samples, and
       the spike rule that no pulse comes back to the baseline one sample
       after it rises. A detector with a faster decay at 500 MS/s would see
       its own large pulses flagged STUCK, by the fall rule when they stay
       inside one block of a bit and by the sudden-fall rule when the fall
       is also larger than ``PU_THR``. The flat-top rule assumes that a pulse
       more than sixteen times ``PU_THR`` high loses more than a quarter of
       ``PU_THR`` over seven samples, so a detector with a far slower decay
       would see its own large pulses flagged. The shelf assumes that a
       pulse falls fast after its rise, and the offset start that the
       restorer keeps the tails of earlier pulses out of the baseline. On the
       clean lanes of ``make test-trig_stuck_loose``, whose pulses have a
       single decay of 20 to 120 samples at 1 Mcps with a ``HOLDOFF`` of 64,
       the offset start flags 1,382 of 9,107 clean events (15.2%) and the
       shelf 45 over seeds 1 to 5, while the use-case shapes and settings give
       none (``make test-trig_stuck_inside``, seeds 1 to 30, and ``make
       test-top_clean_use_case``). Every step rule of the span is off with
       ``PU_THR`` at 0.
   * - Gate-level model of the whole block
     - The second simulator's own check of its build gave no verdict on either
       whole-block netlist, so the gate-level model is checked only by the
       tests themselves, and a planted fault on an AXI data bit was caught.
       Verilator, which would give an independent model, was not run on the
       whole block: on ``kp_rob`` alone (20,600 cells) it took 32 s and 690 MB
       to verilate and 51 s to compile, and the builds are 62 and 50 times
       larger. The bound checkers do not run on a netlist, since it has none of
       the signals they watch. No test has run on a routed netlist of the whole
       block, which has no layout.
   * - Layout of ``kp_tree``
     - The full ``kp_tree`` routes clean only with the detailed router's seed
       set to 2 and the hold repair's margin at 25 ps, both set for it in
       ``syn/config.mk`` (``make pnr``, or ``make pnr-full TOP=kp_tree``).
       With a margin of 10 ps the detailed routes left two table macro
       write-data pins 4.4 ps short of hold at BC, and with the flow's default
       twelve pins 6.7 ps short. The default seed once left 12 violations at
       the pin edge of one table macro. No other seed has been tried.
   * - Parameters of the unit layouts
     - ``SHIPPED_PARAMS`` in ``syn/units.mk``, the parameters that each build
       gives a unit in ``kp_top``, is kept by hand. ``make pnr`` refuses a
       ``kp_top`` that instantiates a unit outside its list, but nothing
       compares the parameters with ``rtl/kp_top.v``, so a parameter added
       there and not to the table would lay that unit out at its default,
       and the minimal build would not lay out a unit whose parameters came
       to differ between the builds (found by reasoning).
   * - Timing margins before layout
     - Both builds meet 2,000 ps in the synthesis estimate, the full build by
       88 ps and the minimal build by 63 ps (``make synth``, d8df2f5). When
       each unit was built for 1,800 ps they met by 109 and 118 ps. Built for
       2,000 ps, the balanced synthesis trades spare time for
       area until each unit's slack is near zero, and the whole block's slack
       then moved between -271 ps and +8 ps from one small change of the RTL or
       of the synthesis settings to the next, so that figure is not a margin
       (see ``tools/README.rst``). The paths those runs ended on were shortened
       in the RTL: the trace ring's issue sums in ``kp_dma`` and the alarm
       window count in ``kp_rate``. Built for speed under the synthesis
       constraints, each unit in section Synthesis and timing leaves at least
       427 ps with no endpoint under 200 ps. The worst path of ``kp_hist`` ends
       in one gate that drives the address of 16 memory macros with a slew far
       over the library's limit, which layout repairs, so its figure is low
       rather than high. Built whole (``make margin TOP=kp_top``, run before
       the margin build took the synthesis constraints), the block's worst
       slack read -1,302 ps with 3,627 endpoints under 200 ps, because that
       build leaves wide nets to layout unbuffered (thousands of nets over the
       library's slew limit, such as one gate driving the addresses of 48
       histogram macros) while the report still times them. Its own estimate
       with those buffers put the block's period at 1,517 ps. The unit figures
       stand in for the block, with the paths between units budgeted by the
       port classes of the constraints (section Layout). These figures rest on
       estimated wires, before layout.

