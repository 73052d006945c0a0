rtl/engine/hld_rpow_table.v
rtl/engine/hld_fd_table.v
rtl/engine/hld_log_table.v
rtl/engine/hld_eng_regs_window.v
rtl/engine/hld_eng_regs_job.v
rtl/engine/hld_eng_regs.v
rtl/engine/hld_eng_sched_release.v
rtl/engine/hld_eng_sched_store.v
rtl/engine/hld_eng_sched_path.v
rtl/engine/hld_eng_sched.v
rtl/engine/hld_eng_capture_seg.v
rtl/engine/hld_eng_capture.v
rtl/engine/hld_eng_align_mul.v
rtl/engine/hld_eng_align_lag.v
rtl/engine/hld_eng_align_peak.v
rtl/engine/hld_eng_align_hold.v
rtl/engine/hld_eng_align_filter.v
rtl/engine/hld_eng_align_gain.v
rtl/engine/hld_eng_align_error.v
rtl/engine/hld_eng_align_log.v
rtl/engine/hld_eng_align_seq.v
rtl/engine/hld_eng_align_buffer.v
rtl/engine/hld_eng_align.v
rtl/engine/hld_eng_corr_gen.v
rtl/engine/hld_eng_corr_mac.v
rtl/engine/hld_eng_corr_stream.v
rtl/engine/hld_eng_corr_target.v
rtl/engine/hld_eng_corr_ne.v
rtl/engine/hld_eng_corr_control.v
rtl/engine/hld_eng_corr.v
rtl/engine/hld_eng_solver_mul.v
rtl/engine/hld_eng_solver_isqrt.v
rtl/engine/hld_eng_solver_front.v
rtl/engine/hld_eng_solver_conv.v
rtl/engine/hld_eng_solver_datapath.v
rtl/engine/hld_eng_solver_reader.v
rtl/engine/hld_eng_solver_control.v
rtl/engine/hld_eng_solver_select.v
rtl/engine/hld_eng_solver.v
rtl/engine/hld_engine_control.v
rtl/engine/hld_engine.v
