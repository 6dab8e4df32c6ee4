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
dv/assert/wp_sova_chk.sv
dv/assert/wp_det_chk.sv
dv/assert/wp_det_jobs_chk.sv
dv/assert/wp_det_path.c
dv/tb_sova/tb_sova.sv
dv/tb_sova/tb_sova_dpi.c
dv/model/wp_chain.c
dv/model/wp_channel.c
dv/model/wp_code.c
dv/model/wp_det.c
dv/model/wp_fe.c
dv/model/wp_ldpc.c
dv/model/wp_mtr.c
dv/model/wp_replay.c
