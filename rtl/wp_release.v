// wp_release
`include "wp_defs.vh"

module wp_release (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      tbl_wr_valid,
    input  wire [    `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                      tbl_wr_bank,
    input  wire [   `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [              31:0] tbl_wr_data,
    input  wire                      tbl_open,
    input  wire [    `WP_TSEL_W-1:0] tbl_open_sel,
    input  wire                      tbl_open_bank,
    output wire                      tbl_dup_err,
    input  wire                      rel_valid,
    output wire                      rel_ready,
    input  wire [   `WP_STORE_W-1:0] rel_store,
    input  wire                      rel_zero,
    input  wire [    `WP_BIND_W-1:0] rel_bind,
    input  wire [   `WP_TUSER_W-1:0] rel_status,
    output wire                      rel_done,
    output wire                      rrd_valid,
    input  wire                      rrd_ready,
    output wire [   `WP_STORE_W-1:0] rrd_store,
    output wire [`WP_REL_ADDR_W-1:0] rrd_addr,
    input  wire                      rrd_rsp_valid,
    input  wire [              63:0] rrd_rsp_data,
    output wire [              63:0] m_axis_tdata,
    output wire                      m_axis_tlast,
    output wire [   `WP_TUSER_W-1:0] m_axis_tuser,
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready
);

endmodule
