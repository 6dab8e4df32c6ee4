rtl/wp_ram_sp.v
rtl/wp_ram_1r1w.v
rtl/wp_ctrl_zone.v
rtl/wp_ctrl_tables.v
rtl/wp_ctrl.v
rtl/wp_metrics_count.v
rtl/wp_metrics.v
rtl/wp_cond.v
rtl/wp_interp_coef.v
rtl/wp_interp_lane.v
rtl/wp_interp_pack.v
rtl/wp_interp_path.v
rtl/wp_interp_cordic.v
rtl/wp_interp_zps.v
rtl/wp_interp.v
rtl/wp_agc.v
rtl/wp_quiet.v
rtl/wp_eq_const.v
rtl/wp_eq_fdts.v
rtl/wp_eq.v
rtl/wp_timing_loop.v
rtl/wp_frame_popcount.v
rtl/wp_frame_ref.v
rtl/wp_frame_score.v
rtl/wp_frame_deliver.v
rtl/wp_frame.v
rtl/wp_sched_slot.v
rtl/wp_sched_queue.v
rtl/wp_sched_front.v
rtl/wp_sched_reserve.v
rtl/wp_sched_report.v
rtl/wp_sched_pick.v
rtl/wp_sched_store.v
rtl/wp_sched.v
rtl/wp_sbuf_arb.v
rtl/wp_sbuf.v
rtl/wp_branch_table.v
rtl/wp_ddnp.v
rtl/wp_acs.v
rtl/wp_sova_mask.v
rtl/wp_sova_pm.v
rtl/wp_sova_walk.v
rtl/wp_sova_in.v
rtl/wp_sova_out.v
rtl/wp_sova.v
rtl/wp_det_jobs.v
rtl/wp_det.v
rtl/wp_ldpc_rotate_stage.v
rtl/wp_ldpc_rotate.v
rtl/wp_ldpc_edges.v
rtl/wp_ldpc_pattern.v
rtl/wp_ldpc_mask.v
rtl/wp_ldpc_layout.v
rtl/wp_ldpc_read.v
rtl/wp_ldpc_write.v
rtl/wp_ldpc_popcount.v
rtl/wp_ldpc_final.v
rtl/wp_ldpc_dec.v
rtl/wp_release_fetch.v
rtl/wp_release_inverse.v
rtl/wp_release.v
rtl/wp_wenc_intake.v
rtl/wp_wenc.v
rtl/wp_ldpc_enc.v
rtl/wp_wout_emit.v
rtl/wp_wout_phy.v
rtl/wp_wout.v
rtl/wp_top.v
