// RTL of the whole design, shared by every build; add new files here.
// Units include rtl/kp_defs.vh through the include folder.
+incdir+rtl
rtl/kp_ram_sp.v
rtl/kp_ram_1r1w.v
rtl/kp_sync.v
rtl/kp_fifo.v
rtl/kp_mul32x16.v
rtl/kp_fe.v
rtl/kp_trig.v
rtl/kp_gate_peak.v
rtl/kp_gate_stuck_shape.v
rtl/kp_gate_stuck.v
rtl/kp_gate.v
rtl/kp_pu_edge.v
rtl/kp_pu_slot.v
rtl/kp_pu_cut.v
rtl/kp_pu.v
rtl/kp_recover.v
rtl/kp_fit_mac.v
rtl/kp_fit.v
rtl/kp_gain.v
rtl/kp_channel.v
rtl/kp_tree_table.v
rtl/kp_tree_eval.v
rtl/kp_tree_fit.v
rtl/kp_tree.v
rtl/kp_rob_lowest.v
rtl/kp_rob_admit.v
rtl/kp_rob_latency.v
rtl/kp_rob.v
rtl/kp_csr_time.v
rtl/kp_csr_channel.v
rtl/kp_csr_count.v
rtl/kp_csr.v
rtl/kp_dma_counter.v
rtl/kp_dma_accounting.v
rtl/kp_dma_ring.v
rtl/kp_dma.v
rtl/kp_rate_counter.v
rtl/kp_rate.v
rtl/kp_coinc.v
rtl/kp_wave_engine.v
rtl/kp_wave.v
rtl/kp_hist_rmw.v
rtl/kp_hist_search.v
rtl/kp_hist.v
rtl/kp_led_engine.v
rtl/kp_led_track.v
rtl/kp_led.v
rtl/kp_top.v
