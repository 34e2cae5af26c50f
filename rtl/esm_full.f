+incdir+rtl/include
+incdir+rtl/build/full
rtl/common/esm_rst_sync.v
rtl/common/esm_skid.v
rtl/common/esm_fifo.v
rtl/common/esm_cmul2.v
rtl/common/esm_cmul3.v
rtl/common/esm_ram_sp.v
rtl/common/esm_ram_1r1w.v
rtl/slice/esm_ingest.v
rtl/slice/esm_demap.v
rtl/sched/esm_sched.v
rtl/sched/esm_sched_backlog.v
rtl/sched/esm_sched_bank.v
rtl/sched/esm_sched_issue.v
rtl/sched/esm_sched_launch.v
rtl/sched/esm_sched_link.v
rtl/sched/esm_sched_queue.v
rtl/sched/esm_sched_timeline.v
rtl/tables/esm_twiddle_rom.v
rtl/slice/esm_fft_rotate.v
rtl/slice/esm_fft_stage.v
rtl/slice/esm_fft_path.v
rtl/slice/esm_fft_front.v
rtl/slice/esm_fft_store.v
rtl/slice/esm_fft.v
rtl/regs/esm_regs_write.v
rtl/regs/esm_regs_read.v
rtl/regs/esm_regs_bank.v
rtl/regs/esm_regs.v
rtl/regs/esm_regs_check.v
rtl/regs/esm_regs_compare.v
rtl/regs/esm_regs_desc.v
rtl/regs/esm_regs_events.v
rtl/regs/esm_regs_opt.v
rtl/regs/esm_regs_tables.v
rtl/core/esm_comb_node.v
rtl/core/esm_comb.v
rtl/core/esm_det_regfifo.v
rtl/core/esm_det_stage.v
rtl/core/esm_det_factor.v
rtl/core/esm_det_align.v
rtl/core/esm_det_delay.v
rtl/core/esm_det_solve.v
rtl/core/esm_det_output.v
rtl/core/esm_det_queue.v
rtl/core/esm_det.v
rtl/tables/esm_recip_seed_rom.v
rtl/core/esm_ldl_recip.v
rtl/core/esm_ldl_floor.v
rtl/core/esm_ldl_cmul.v
rtl/core/esm_ldl_mac.v
rtl/core/esm_ldl_engine.v
rtl/core/esm_ldl_merge.v
rtl/core/esm_ldl_norm.v
rtl/core/esm_ldl_fram.v
rtl/core/esm_ldl.v
rtl/core/esm_cal_run.v
rtl/core/esm_cal_common.v
rtl/core/esm_cal_qword.v
rtl/core/esm_cal_pre.v
rtl/core/esm_cal_sweep.v
rtl/core/esm_cal_solve.v
rtl/core/esm_cal_cor.v
rtl/core/esm_cal.v
rtl/tables/esm_sinr_log_rom.v
rtl/core/esm_sinr_log.v
rtl/core/esm_sinr_cmul.v
rtl/core/esm_sinr_engine.v
rtl/core/esm_sinr_group.v
rtl/core/esm_sinr_out.v
rtl/core/esm_sinr.v
rtl/tables/esm_chest_noise_k.v
rtl/slice/esm_chest_fir.v
rtl/slice/esm_chest_noise.v
rtl/slice/esm_chest_out.v
rtl/slice/esm_chest_smooth.v
rtl/slice/esm_chest_pilot.v
rtl/slice/esm_chest_despread.v
rtl/slice/esm_chest_hram.v
rtl/slice/esm_chest.v
rtl/slice/esm_calacc.v
rtl/slice/esm_rbslice.v
rtl/slice/esm_mf.v
rtl/slice/esm_slice_bank.v
rtl/slice/esm_slice.v
rtl/core/esm_rbmux.v
rtl/core/esm_export_occ.v
rtl/core/esm_export_req.v
rtl/core/esm_export_cor.v
rtl/core/esm_export_axi.v
rtl/core/esm_export.v
rtl/top/esm_top.v
