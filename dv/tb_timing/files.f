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
rtl/wp_frame_popcount.v
rtl/wp_frame_ref.v
rtl/wp_frame_score.v
rtl/wp_frame_deliver.v
rtl/wp_frame.v
rtl/wp_timing_loop.v
dv/assert/wp_cond_chk.sv
dv/assert/wp_interp_chk.sv
dv/assert/wp_agc_chk.sv
dv/assert/wp_eq_chk.sv
dv/assert/wp_timing_loop_chk.sv
dv/tb_timing/tb_timing.sv
dv/tb_timing/tb_timing.c
dv/model/wp_channel.c
dv/model/wp_fe.c
