// ACS and emission loop timing harness
`include "wp_defs.vh"

module wp_acs_loop (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_load,
    input  wire [     `WP_STATES-1:0] s_load_valid,
    input  wire                       s_step,
    input  wire [4*`WP_STATES*12-1:0] s_bm,
    input  wire [   2*`WP_STATES-1:0] s_enable,
    input  wire [                6:0] s_pmem,
    input  wire [                4:0] s_flags,
    input  wire [     `WP_STATES-1:0] s_mask,
    input  wire                       s_mask_on,
    input  wire [                3:0] s_join_state,
    input  wire                       s_seam_valid,
    input  wire [                3:0] s_seam_state,
    output wire                       m_out_valid,
    output wire                       m_out_label,
    output wire [                7:0] m_out_rel,
    output wire                       m_out_bit,
    output wire                       m_seam_valid,
    output wire [                3:0] m_seam_state,
    output wire                       m_conflict,
    output wire                       m_end_valid,
    output wire [                3:0] m_end_state
);

  // Register every input
  reg                       load_reg;
  reg [     `WP_STATES-1:0] load_valid_reg;
  reg                       step_reg;
  reg [4*`WP_STATES*12-1:0] bm_reg;
  reg [   2*`WP_STATES-1:0] enable_reg;
  reg [                6:0] pmem_reg;
  reg [                4:0] flags_reg;
  reg [     `WP_STATES-1:0] mask_reg;
  reg                       mask_on_reg;
  reg [                3:0] join_state_reg;
  reg                       seam_valid_reg;
  reg [                3:0] seam_state_reg;

  always @(posedge clk) begin
    load_reg       <= s_load;
    load_valid_reg <= s_load_valid;
    step_reg       <= s_step;
    bm_reg         <= s_bm;
    enable_reg     <= s_enable;
    pmem_reg       <= s_pmem;
    flags_reg      <= s_flags;
    mask_reg       <= s_mask;
    mask_on_reg    <= s_mask_on;
    join_state_reg <= s_join_state;
    seam_valid_reg <= s_seam_valid;
    seam_state_reg <= s_seam_state;
  end

  wire [   `WP_STATES-1:0] keep;
  wire                     acs_step;
  wire [`WP_STATES*16-1:0] acs_metric;
  wire [   `WP_STATES-1:0] acs_valid;
  wire [   `WP_STATES-1:0] acs_decision;
  wire [`WP_STATES*16-1:0] acs_diff;
  wire [   `WP_STATES-1:0] acs_both;

  // Tie the step enable high, because its buffer tree is built in place and route
  wp_acs u_acs (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (1'b1),
      .clear       (1'b0),
      .s_load      (load_reg),
      .s_load_valid(load_valid_reg),
      .s_step      (step_reg),
      .s_bm        (bm_reg),
      .s_enable    (enable_reg),
      .s_keep      (keep),
      .m_step      (acs_step),
      .m_metric    (acs_metric),
      .m_valid     (acs_valid),
      .m_decision  (acs_decision),
      .m_diff      (acs_diff),
      .m_both      (acs_both),
      .m_next_step ()
  );

  wp_sova_pm u_pm (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (1'b1),
      .discard      (1'b0),
      .cfg_pmem     (pmem_reg),
      .cfg_precode  (1'b1),
      .s_load       (load_reg),
      .s_step       (acs_step),
      .s_metric     (acs_metric),
      .s_valid      (acs_valid),
      .s_decision   (acs_decision),
      .s_diff       (acs_diff),
      .s_both       (acs_both),
      .s_emit       (flags_reg[0]),
      .s_out        (flags_reg[1]),
      .s_seam       (flags_reg[2]),
      .s_last       (flags_reg[3]),
      .s_join       (flags_reg[4]),
      .s_mask       (mask_reg),
      .s_mask_on    (mask_on_reg),
      .join_state   (join_state_reg),
      .seam_need    (1'b1),
      .seam_in_valid(seam_valid_reg),
      .seam_in_state(seam_state_reg),
      .m_keep       (keep),
      .m_end_valid  (m_end_valid),
      .m_end_state  (m_end_state),
      .m_seam_valid (m_seam_valid),
      .m_seam_state (m_seam_state),
      .m_out_valid  (m_out_valid),
      .m_out_label  (m_out_label),
      .m_out_rel    (m_out_rel),
      .m_out_bit    (m_out_bit),
      .m_conflict   (m_conflict)
  );

endmodule
