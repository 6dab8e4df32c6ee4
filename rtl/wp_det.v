// wp_det
`include "wp_defs.vh"

module wp_det (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    dp_flush,
    input  wire                                    tbl_wr_valid,
    input  wire [                  `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                                    tbl_wr_bank,
    input  wire [                 `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [                            31:0] tbl_wr_data,
    input  wire                                    job_valid,
    output wire                                    job_ready,
    input  wire [                  `WP_SLOT_W-1:0] job_slot,
    input  wire [                `WP_TU_SEQ_W-1:0] job_seq,
    input  wire                                    job_first,
    input  wire [                  `WP_BIND_W-1:0] job_bind,
    input  wire [`WP_SLOTS*(`WP_WORD_IDX_W+1)-1:0] slot_words,
    input  wire                                    res_active,
    input  wire [                  `WP_SLOT_W-1:0] res_slot,
    input  wire [                            15:0] res_cycles,
    input  wire                                    det_cancel,
    input  wire [                  `WP_SLOT_W-1:0] det_cancel_slot,
    output wire                                    det_cancel_done,
    output wire                                    job_done_valid,
    output wire [                  `WP_SLOT_W-1:0] job_done_slot,
    output wire [                             3:0] det_lowrel_inc,
    output wire [                 `WP_ENGINES-1:0] drd_valid,
    input  wire [                 `WP_ENGINES-1:0] drd_ready,
    output wire [      `WP_ENGINES*`WP_SLOT_W-1:0] drd_slot,
    output wire [  `WP_ENGINES*`WP_WORD_IDX_W-1:0] drd_word,
    input  wire [                 `WP_ENGINES-1:0] drd_rsp_valid,
    input  wire [     `WP_ENGINES*`WP_DWORD_W-1:0] drd_rsp_data,
    output wire [                 `WP_ENGINES-1:0] dwr_valid,
    input  wire [                 `WP_ENGINES-1:0] dwr_ready,
    output wire [      `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot,
    output wire [  `WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word,
    output wire [     `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data
);

endmodule
