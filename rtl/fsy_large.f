+incdir+rtl
rtl/fsy_pkg.sv
rtl/fsy_drift_pkg.sv
rtl/fsy_secded_pkg.sv
rtl/fsy_share_pkg.sv
rtl/fsy_reset_sync.sv
rtl/fsy_crc32_64.sv
rtl/fsy_secded_enc.sv
rtl/fsy_secded_dec.sv
rtl/fsy_sp_ram.sv
rtl/fsy_shift_table.sv
rtl/fsy_seg_finder.sv
rtl/fsy_suppressor.sv
rtl/fsy_region_pairer.sv
rtl/fsy_compactor.sv
rtl/fsy_share_tx.sv
rtl/fsy_share_rx.sv
rtl/fsy_table_store.sv
rtl/fsy_road_store.sv
rtl/fsy_coef_store.sv
rtl/fsy_drift_refine.sv
rtl/fsy_link_marks.sv
rtl/fsy_road_linker.sv
rtl/fsy_track_fitter.sv
rtl/fsy_lane_rx.sv
rtl/fsy_lane_buffers.sv
rtl/fsy_align_decide.sv
rtl/fsy_aligner.sv
rtl/fsy_hit_window.sv
rtl/fsy_wire_mask.sv
rtl/fsy_noise_filter.sv
rtl/fsy_reg_pkg.sv
rtl/fsy_err_log.sv
rtl/fsy_axil_slave.sv
rtl/fsy_counters.sv
rtl/fsy_bank_swap.sv
rtl/fsy_regs.sv
rtl/fsy_scrubber.sv
rtl/fsy_spy.sv
rtl/fsy_polar_store.sv
rtl/fsy_polar_refine.sv
rtl/fsy_predict_table.sv
rtl/fsy_calo_match.sv
rtl/fsy_record_fmt.sv
rtl/fsy_gap_queue.sv
rtl/fsy_fifo_store.sv
rtl/fsy_out_fifo.sv
rtl/fsy_calo_rx.sv
rtl/fsy_top.sv
