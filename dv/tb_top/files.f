+incdir+dv/tb_top
-f rtl/wp_top.f
dv/assert/wp_cond_chk.sv
dv/assert/wp_interp_chk.sv
dv/assert/wp_timing_loop_chk.sv
dv/assert/wp_agc_chk.sv
dv/assert/wp_eq_chk.sv
dv/assert/wp_frame_chk.sv
dv/assert/wp_sbuf_chk.sv
dv/assert/wp_sbuf_order_chk.sv
dv/assert/wp_sched_chk.sv
dv/assert/wp_det_chk.sv
dv/assert/wp_det_jobs_chk.sv
dv/assert/wp_mtr_bound_chk.sv
dv/assert/wp_det_path.c
dv/assert/wp_sova_chk.sv
dv/assert/wp_ldpc_dec_chk.sv
dv/assert/wp_ldpc_dec_order_chk.sv
dv/assert/wp_ldpc_mask_chk.sv
dv/assert/wp_release_chk.sv
dv/assert/wp_ctrl_chk.sv
dv/assert/wp_wenc_chk.sv
dv/assert/wp_ldpc_enc_chk.sv
dv/assert/wp_wout_chk.sv
dv/model/wp_chain.c
dv/model/wp_channel.c
dv/model/wp_code.c
dv/model/wp_det.c
dv/model/wp_fe.c
dv/model/wp_ldpc.c
dv/model/wp_mtr.c
dv/model/wp_replay.c
dv/model/wp_write.c
dv/tb_top/tb_chain.c
dv/tb_top/tb_regs.c
dv/tb_top/tb_assert.cpp
dv/tb_top/tb_cover.cpp
dv/tb_top/tb_if.sv
dv/tb_top/tb_pkg.sv
dv/tb_top/tb_inv_mon.sv
dv/tb_top/tb_top_mon.sv
dv/tb_top/tb_top.sv
