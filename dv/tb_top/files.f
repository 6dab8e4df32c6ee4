+incdir+dv/tb_top
-f rtl/wp_top.f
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
dv/tb_top/tb_if.sv
dv/tb_top/tb_pkg.sv
dv/tb_top/tb_top_mon.sv
dv/tb_top/tb_top.sv
