+incdir+dv/tb_backend
-f rtl/wp_top.f
dv/assert/wp_sched_chk.sv
dv/assert/wp_sbuf_chk.sv
dv/assert/wp_det_chk.sv
dv/assert/wp_sova_chk.sv
dv/assert/wp_ldpc_dec_chk.sv
dv/assert/wp_release_chk.sv
dv/assert/wp_ctrl_chk.sv
dv/model/wp_chain.c
dv/model/wp_channel.c
dv/model/wp_code.c
dv/model/wp_det.c
dv/model/wp_fe.c
dv/model/wp_ldpc.c
dv/model/wp_mtr.c
dv/model/wp_replay.c
dv/tb_backend/tb_backend_dpi.c
dv/tb_backend/tb_backend_if.sv
dv/tb_backend/tb_backend_pkg.sv
dv/tb_backend/tb_backend.sv
