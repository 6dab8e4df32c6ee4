// wp_ldpc_dec
`include "wp_defs.vh"

module wp_ldpc_dec (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      tbl_wr_valid,
    input  wire [    `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                      tbl_wr_bank,
    input  wire [   `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [              31:0] tbl_wr_data,
    input  wire                      dec_start_valid,
    output wire                      dec_start_ready,
    input  wire [    `WP_SLOT_W-1:0] dec_slot,
    input  wire [   `WP_STORE_W-1:0] dec_store,
    input  wire [    `WP_BIND_W-1:0] dec_bind,
    input  wire                      dec_stop,
    output wire                      dec_done_valid,
    output wire                      dec_done_conv,
    output wire [  `WP_TU_LOC_W-1:0] dec_done_iters,
    output wire [`WP_TU_UNSAT_W-1:0] dec_done_unsat,
    output wire [              15:0] dec_done_stalls,
    output wire [              15:0] dec_iter_cycles,
    output wire                      dld_valid,
    input  wire                      dld_ready,
    output wire [    `WP_SLOT_W-1:0] dld_slot,
    output wire [     `WP_BLK_W-1:0] dld_block,
    input  wire                      dld_rsp_valid,
    input  wire [ `WP_BLK_LLR_W-1:0] dld_rsp_data,
    output wire                      dext_valid,
    input  wire                      dext_ready,
    output wire [    `WP_SLOT_W-1:0] dext_slot,
    output wire [     `WP_BLK_W-1:0] dext_block,
    output wire [ `WP_BLK_LLR_W-1:0] dext_data,
    output wire                      ddec_valid,
    input  wire                      ddec_ready,
    output wire [   `WP_STORE_W-1:0] ddec_store,
    output wire [     `WP_BLK_W-1:0] ddec_block,
    output wire [         `WP_Z-1:0] ddec_data
);

endmodule
