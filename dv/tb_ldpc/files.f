rtl/wp_ram_1r1w.v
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
dv/assert/wp_ldpc_dec_chk.sv
dv/assert/wp_ldpc_dec_order_chk.sv
dv/assert/wp_ldpc_mask_chk.sv
dv/tb_ldpc/tb_ldpc.sv
dv/tb_ldpc/tb_ldpc_dpi.c
dv/model/wp_code.c
dv/model/wp_ldpc.c
