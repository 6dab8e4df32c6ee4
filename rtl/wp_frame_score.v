// Sync-mark fit score
`include "wp_defs.vh"

module wp_frame_score #(
    parameter integer SCORE_W  = 22,
    parameter integer ENERGY_W = 19
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          s_valid,
    input  wire [(`WP_SYNC_W+`WP_LANES-1)*`WP_SMP_W-1:0] s_window,
    input  wire [                      `WP_SYNC_W*9-1:0] ref_resp,
    input  wire [                `WP_LANES*ENERGY_W-1:0] s_energy,
    output wire [                 `WP_LANES*SCORE_W-1:0] m_score
);

  localparam integer LANES = `WP_LANES;
  localparam integer MARK_W = `WP_SYNC_W;
  localparam integer SMP_W = `WP_SMP_W;
  localparam integer REF_W = 9;
  localparam integer PROD_W = REF_W + SMP_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer PART_W = TERM_W + 2;
  localparam integer GROUPS = 4;


  // Stage 1: products with the reference
  reg                     a_valid_reg;
  reg signed [PROD_W-1:0] a_prod_reg  [0:LANES*MARK_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
  end

  genvar gl, gi;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_tap
        wire signed [REF_W-1:0] coef = ref_resp[gi*REF_W+:REF_W];
        wire signed [SMP_W-1:0] sample = s_window[(gl+gi)*SMP_W+:SMP_W];

        always @(posedge clk) begin
          if (s_valid) a_prod_reg[gl*MARK_W+gi] <= coef * sample;
        end
      end
    end
  endgenerate

  // Correlation terms 2*r*y. The window energy, the sum of y*y, is taken off
  // the lane's total once instead of from every term.
  wire signed [TERM_W-1:0] term[0:LANES*MARK_W-1];

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_term_lane
      for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_term
        assign term[gl*MARK_W+gi] = {a_prod_reg[gl*MARK_W+gi], 1'b0};
      end
    end
  endgenerate

  // Stage 2: partial sums of four terms
  reg                     b_valid_reg;
  reg signed [PART_W-1:0] b_part_reg  [0:LANES*GROUPS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  generate
    for (gl = 0; gl < LANES * GROUPS; gl = gl + 1) begin : g_part
      wire signed [PART_W-1:0] t0 = {{2{term[4*gl][TERM_W-1]}}, term[4*gl]};
      wire signed [PART_W-1:0] t1 = {{2{term[4*gl+1][TERM_W-1]}}, term[4*gl+1]};
      wire signed [PART_W-1:0] t2 = {{2{term[4*gl+2][TERM_W-1]}}, term[4*gl+2]};
      wire signed [PART_W-1:0] t3 = {{2{term[4*gl+3][TERM_W-1]}}, term[4*gl+3]};

      always @(posedge clk) begin
        if (a_valid_reg) b_part_reg[gl] <= t0 + t1 + t2 + t3;
      end
    end
  endgenerate

  // Stage 3: score of each lane
  reg [LANES*SCORE_W-1:0] c_score_reg;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_score
      wire signed [SCORE_W-1:0] p0 = {
        {(SCORE_W - PART_W) {b_part_reg[4*gl][PART_W-1]}}, b_part_reg[4*gl]
      };
      wire signed [SCORE_W-1:0] p1 = {
        {(SCORE_W - PART_W) {b_part_reg[4*gl+1][PART_W-1]}}, b_part_reg[4*gl+1]
      };
      wire signed [SCORE_W-1:0] p2 = {
        {(SCORE_W - PART_W) {b_part_reg[4*gl+2][PART_W-1]}}, b_part_reg[4*gl+2]
      };
      wire signed [SCORE_W-1:0] p3 = {
        {(SCORE_W - PART_W) {b_part_reg[4*gl+3][PART_W-1]}}, b_part_reg[4*gl+3]
      };
      wire signed [SCORE_W-1:0] energy = {
        {(SCORE_W - ENERGY_W) {1'b0}}, s_energy[gl*ENERGY_W+:ENERGY_W]
      };

      always @(posedge clk) begin
        if (b_valid_reg) c_score_reg[gl*SCORE_W+:SCORE_W] <= p0 + p1 + p2 + p3 - energy;
      end
    end
  endgenerate

  assign m_score = c_score_reg;

endmodule
