// Write output
`include "wp_defs.vh"

module wp_wout (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         wgate,
    input  wire                         wphy_pull,
    output wire                         wphy_valid,
    output wire [      `WP_GROUP_W-1:0] wphy_nrz,
    output wire [`WP_GROUP_PCOMP_W-1:0] wphy_precomp,
    input  wire                         out_start,
    input  wire [      `WP_WBIND_W-1:0] out_bind,
    input  wire [  `WP_WSEQ_W-1:0] out_seq,
    output wire                         out_busy,
    output wire                         out_release,
    output wire                         out_rd_en,
    output wire [        `WP_BLK_W-1:0] out_rd_addr,
    input  wire [            `WP_Z-1:0] out_rd_data,
    input  wire [  `WP_WSEQS-1:0] killed,
    input  wire [  `WP_WSEQ_W-1:0] next_seq,
    input  wire                         dp_flush,
    output wire                         drain_valid,
    output wire [  `WP_WSEQ_W-1:0] drain_seq,
    output wire [  `WP_WSEQ_W-1:0] phy_seq,
    output wire [                 15:0] wdone,
    output wire                         fault_early,
    output wire                         fault_underrun,
    output wire                         fault_drop
);

  wire                         grp_valid;
  wire [      `WP_GROUP_W-1:0] grp_nrz;
  wire [`WP_GROUP_PCOMP_W-1:0] grp_pcomp;
  wire [`WP_WSEQ_W-1:0] grp_tag;
  wire                         grp_first;
  wire                         grp_last;
  wire [                  5:0] fifo_count;

  // Sector bits and precompensation codes
  wp_wout_emit u_emit (
      .clk        (clk),
      .rst_n      (rst_n),
      .out_start  (out_start),
      .out_bind   (out_bind),
      .out_seq    (out_seq),
      .out_busy   (out_busy),
      .out_release(out_release),
      .killed     (killed),
      .rd_en      (out_rd_en),
      .rd_addr    (out_rd_addr),
      .rd_data    (out_rd_data),
      .fifo_count (fifo_count),
      .grp_valid  (grp_valid),
      .grp_nrz    (grp_nrz),
      .grp_pcomp  (grp_pcomp),
      .grp_tag    (grp_tag),
      .grp_first  (grp_first),
      .grp_last   (grp_last)
  );

  // Rate FIFO and gate handling
  wp_wout_phy u_phy (
      .clk           (clk),
      .rst_n         (rst_n),
      .wgate         (wgate),
      .wphy_pull     (wphy_pull),
      .wphy_valid    (wphy_valid),
      .wphy_nrz      (wphy_nrz),
      .wphy_precomp  (wphy_precomp),
      .grp_valid     (grp_valid),
      .grp_nrz       (grp_nrz),
      .grp_pcomp     (grp_pcomp),
      .grp_tag       (grp_tag),
      .grp_first     (grp_first),
      .grp_last      (grp_last),
      .fifo_count    (fifo_count),
      .killed        (killed),
      .next_seq      (next_seq),
      .dp_flush      (dp_flush),
      .drain_valid   (drain_valid),
      .drain_seq     (drain_seq),
      .phy_seq       (phy_seq),
      .wdone         (wdone),
      .fault_early   (fault_early),
      .fault_underrun(fault_underrun),
      .fault_drop    (fault_drop)
  );

endmodule
