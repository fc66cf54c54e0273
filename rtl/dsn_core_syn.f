rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_bch_gf_pkg.sv
rtl/dsn_sc_seg_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_regs_pkg.sv
rtl/dsn_clock_gate.sv
rtl/dsn_reset_sync.sv
rtl/dsn_ram_sp.sv
rtl/dsn_regs.sv
rtl/dsn_perf_monitor.sv
rtl/dsn_tx_client_fifo.sv
rtl/dsn_tx_gearbox.sv
rtl/dsn_tx_overhead.sv
rtl/dsn_tx_scrambler.sv
rtl/dsn_tx_out_buffer.sv
rtl/dsn_tx_framer.sv
rtl/dsn_sc_seg_syndrome.sv
rtl/dsn_sc_encoder.sv
rtl/dsn_sc_arrival.sv
rtl/dsn_rx_align_match.sv
rtl/dsn_rx_align_descrambler.sv
rtl/dsn_rx_aligner.sv
rtl/dsn_rx_lane_align.sv
rtl/dsn_rx_lane_fifo.sv
rtl/dsn_rx_lane_reassembly.sv
rtl/dsn_rx_deskew.sv
rtl/dsn_window_departure.sv
rtl/dsn_window_flip_in.sv
rtl/dsn_window_rmw.sv
rtl/dsn_window_memory.sv
rtl/dsn_rx_deframer.sv
rtl/dsn_bch_locator_t2.sv
rtl/dsn_bch_locator_t3.sv
rtl/dsn_bch_decoder.sv
rtl/dsn_store_queue.sv
rtl/dsn_store_merge.sv
rtl/dsn_store_lane.sv
rtl/dsn_syndrome_store.sv
rtl/dsn_sched_period.sv
rtl/dsn_sched_issue.sv
rtl/dsn_sched_veto.sv
rtl/dsn_sched_addr.sv
rtl/dsn_sched_route.sv
rtl/dsn_sched_flags.sv
rtl/dsn_window_scheduler.sv
rtl/dsn_sc_decode_core.sv
