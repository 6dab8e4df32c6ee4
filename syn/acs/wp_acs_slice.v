// ACS slice timing harness
`include "wp_defs.vh"

module wp_acs_slice (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       advance,
    input  wire                       s_load,
    input  wire [     `WP_STATES-1:0] s_load_valid,
    input  wire                       s_step,
    input  wire [4*`WP_STATES*12-1:0] s_bm,
    input  wire [   2*`WP_STATES-1:0] s_enable,
    input  wire [     `WP_STATES-1:0] s_keep,
    output wire                       m_step,
    output wire [  `WP_STATES*16-1:0] m_metric,
    output wire [     `WP_STATES-1:0] m_valid,
    output wire [     `WP_STATES-1:0] m_decision,
    output wire [  `WP_STATES*16-1:0] m_diff,
    output wire [     `WP_STATES-1:0] m_both
);

  // Register every input except the late keep mask
  reg                       advance_reg;
  reg                       load_reg;
  reg [     `WP_STATES-1:0] load_valid_reg;
  reg                       step_reg;
  reg [4*`WP_STATES*12-1:0] bm_reg;
  reg [   2*`WP_STATES-1:0] enable_reg;

  always @(posedge clk) begin
    load_reg       <= s_load;
    load_valid_reg <= s_load_valid;
    step_reg       <= s_step;
    bm_reg         <= s_bm;
    enable_reg     <= s_enable;
  end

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
      .s_keep      (s_keep),
      .m_step      (m_step),
      .m_metric    (m_metric),
      .m_valid     (m_valid),
      .m_decision  (m_decision),
      .m_diff      (m_diff),
      .m_both      (m_both),
      .m_next_step ()
  );

endmodule
